// Segment delay buffer of the demapper input

module pkd_dmap_segbuf #(
    parameter integer WIDTH  = 28,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = 10
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             segbuf_in_valid,
    output reg              segbuf_in_ready,
    input  wire [WIDTH-1:0] segbuf_in_data,
    output wire             segbuf_out_valid,
    input  wire             segbuf_out_ready,
    output wire [WIDTH-1:0] segbuf_out_data,
    output wire             segbuf_full
);

  localparam integer CNT_W = ADDR_W + 1;
  localparam [CNT_W-1:0] CAP = DEPTH[CNT_W-1:0];

  // Beats in the RAM, the read in flight and the two head registers
  reg [ADDR_W-1:0] segbuf_wr_ptr;
  reg [ADDR_W-1:0] segbuf_rd_ptr;
  reg [CNT_W-1:0] segbuf_ram_cnt;
  reg [CNT_W-1:0] segbuf_total;
  reg segbuf_rd_valid;
  reg [1:0] segbuf_head_cnt;
  reg [WIDTH-1:0] segbuf_head0;
  reg [WIDTH-1:0] segbuf_head1;
  wire [WIDTH-1:0] segbuf_rd_data;

  wire segbuf_push = segbuf_in_valid && segbuf_in_ready;
  wire segbuf_pop = segbuf_out_valid && segbuf_out_ready;

  // Read ahead while the head registers can take the beat in the next clock
  wire [2:0] segbuf_head_after = {1'b0, segbuf_head_cnt} + {2'b00, segbuf_rd_valid}
      - {2'b00, segbuf_pop};
  wire segbuf_rd_en = (segbuf_ram_cnt != {CNT_W{1'b0}}) && (segbuf_head_after <= 3'd1);

  // Bypass the RAM while it is empty and a head register is free behind the arriving read
  wire segbuf_bypass = segbuf_push && (segbuf_ram_cnt == {CNT_W{1'b0}})
      && (segbuf_head_after <= 3'd1);
  wire segbuf_wr_en = segbuf_push && !segbuf_bypass;

  wire [CNT_W-1:0] segbuf_total_next = segbuf_total + {{(CNT_W - 1) {1'b0}}, segbuf_push}
      - {{(CNT_W - 1) {1'b0}}, segbuf_pop};

  // Shift the head registers, the oldest beat in head 0, then append the read and the bypass
  reg [WIDTH-1:0] segbuf_head0_next;
  reg [WIDTH-1:0] segbuf_head1_next;
  reg [1:0] segbuf_head_cnt_next;

  always @(*) begin
    segbuf_head0_next = segbuf_head0;
    segbuf_head1_next = segbuf_head1;
    segbuf_head_cnt_next = segbuf_head_cnt;
    if (segbuf_pop) begin
      segbuf_head0_next = segbuf_head1;
      segbuf_head_cnt_next = segbuf_head_cnt_next - 2'd1;
    end
    if (segbuf_rd_valid) begin
      if (segbuf_head_cnt_next == 2'd0) begin
        segbuf_head0_next = segbuf_rd_data;
      end else begin
        segbuf_head1_next = segbuf_rd_data;
      end
      segbuf_head_cnt_next = segbuf_head_cnt_next + 2'd1;
    end
    if (segbuf_bypass) begin
      if (segbuf_head_cnt_next == 2'd0) begin
        segbuf_head0_next = segbuf_in_data;
      end else begin
        segbuf_head1_next = segbuf_in_data;
      end
      segbuf_head_cnt_next = segbuf_head_cnt_next + 2'd1;
    end
  end

  pkd_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (segbuf_wr_en),
      .ram_wr_addr(segbuf_wr_ptr),
      .ram_wr_data(segbuf_in_data),
      .ram_rd_en  (segbuf_rd_en),
      .ram_rd_addr(segbuf_rd_ptr),
      .ram_rd_data(segbuf_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segbuf_wr_ptr   <= {ADDR_W{1'b0}};
      segbuf_rd_ptr   <= {ADDR_W{1'b0}};
      segbuf_ram_cnt  <= {CNT_W{1'b0}};
      segbuf_total    <= {CNT_W{1'b0}};
      segbuf_rd_valid <= 1'b0;
      segbuf_head_cnt <= 2'd0;
      segbuf_in_ready <= 1'b1;
    end else begin
      // Take a beat only when the total after this clock leaves room for it
      segbuf_in_ready <= (segbuf_total_next < CAP);
      segbuf_total <= segbuf_total_next;
      segbuf_rd_valid <= segbuf_rd_en;
      if (segbuf_wr_en) begin
        segbuf_wr_ptr <= segbuf_wr_ptr + 1'b1;
      end
      if (segbuf_rd_en) begin
        segbuf_rd_ptr <= segbuf_rd_ptr + 1'b1;
      end
      segbuf_ram_cnt <= segbuf_ram_cnt + {{(CNT_W - 1) {1'b0}}, segbuf_wr_en}
          - {{(CNT_W - 1) {1'b0}}, segbuf_rd_en};
      segbuf_head_cnt <= segbuf_head_cnt_next;
    end
  end

  // Register the head beats
  always @(posedge clk) begin
    segbuf_head0 <= segbuf_head0_next;
    segbuf_head1 <= segbuf_head1_next;
  end

  assign segbuf_out_valid = (segbuf_head_cnt != 2'd0);
  assign segbuf_out_data = segbuf_head0;
  assign segbuf_full = !segbuf_in_ready;

endmodule
