// Register-block response FIFO

module pkd_regs_fifo #(
    parameter integer WIDTH = 34,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2,
    parameter integer CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_push,
    input  wire [WIDTH-1:0] fifo_push_data,
    input  wire             fifo_pop,
    output wire             fifo_valid,
    output wire [WIDTH-1:0] fifo_head
);

  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  reg [WIDTH-1:0] fifo_entry[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [CNT_W-1:0] fifo_count;

  wire fifo_pop_take = fifo_pop && fifo_valid;

  // Store entries, reset because the head drives the response codes
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        fifo_entry[entry] <= {WIDTH{1'b0}};
      end
    end else if (fifo_push) begin
      fifo_entry[fifo_wr_ptr] <= fifo_push_data;
    end
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {CNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr + PTR_ONE;
      end
      if (fifo_pop_take) begin
        fifo_rd_ptr <= (fifo_rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr + PTR_ONE;
      end
      if (fifo_push && !fifo_pop_take) begin
        fifo_count <= fifo_count + CNT_ONE;
      end else if (!fifo_push && fifo_pop_take) begin
        fifo_count <= fifo_count - CNT_ONE;
      end
    end
  end

  assign fifo_valid = (fifo_count != {CNT_W{1'b0}});
  assign fifo_head  = fifo_entry[fifo_rd_ptr];

endmodule
