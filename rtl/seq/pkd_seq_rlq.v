// Run-length window record queue

module pkd_seq_rlq (
    clk,
    rst_n,
    seq_clr,
    rlq_push,
    rlq_push_data,
    rlq_head_valid,
    rlq_head_data,
    rlq_take,
    rlq_entries,
    rlq_ovf,
    rlq_busy
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 1024;
  parameter integer RUN_W = 10;

  localparam integer AW = $clog2(DEPTH);
  localparam [RUN_W-1:0] RUN_LAST = {RUN_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire rlq_push;
  input wire [WIDTH-1:0] rlq_push_data;

  output wire rlq_head_valid;
  output wire [WIDTH-1:0] rlq_head_data;
  input wire rlq_take;

  output wire [AW:0] rlq_entries;
  output reg rlq_ovf;
  output wire rlq_busy;

  // Entries hold a record and the windows after the first that repeat it
  reg [AW:0] rlq_wr;
  reg [AW:0] rlq_rd;
  reg [WIDTH-1:0] rlq_last_data;
  reg [RUN_W-1:0] rlq_last_run;
  reg rlq_out_valid;
  reg [RUN_W-1:0] rlq_out_used;
  wire [WIDTH+RUN_W-1:0] rlq_rdata;
  wire [RUN_W-1:0] rlq_out_run = rlq_rdata[RUN_W-1:0];
  wire rlq_out_last = (rlq_out_used == rlq_out_run);

  assign rlq_entries = rlq_wr - rlq_rd;

  // Read the next entry as the head's last window is taken
  wire rlq_rd_en = (rlq_entries != {(AW + 1) {1'b0}}) && (!rlq_out_valid || (rlq_take && rlq_out_last));

  // Extend the newest entry while it is unread. An entry read in this clock is not extended, because
  // the read would return its old run.
  wire [AW-1:0] rlq_last_addr = rlq_wr[AW-1:0] - 1'b1;
  wire rlq_last_unread = (rlq_entries > {{AW{1'b0}}, rlq_rd_en});
  wire rlq_merge = rlq_push && rlq_last_unread && (rlq_push_data == rlq_last_data) &&
      (rlq_last_run != RUN_LAST);
  wire [AW-1:0] rlq_wr_addr = rlq_merge ? rlq_last_addr : rlq_wr[AW-1:0];
  wire [RUN_W-1:0] rlq_wr_run = rlq_merge ? rlq_last_run + 1'b1 : {RUN_W{1'b0}};

  pkd_ram_1r1w #(
      .WIDTH (WIDTH + RUN_W),
      .DEPTH (DEPTH),
      .ADDR_W(AW)
  ) u_entry (
      .clk        (clk),
      .ram_wr_en  (rlq_push),
      .ram_wr_addr(rlq_wr_addr),
      .ram_wr_data({rlq_push_data, rlq_wr_run}),
      .ram_rd_en  (rlq_rd_en),
      .ram_rd_addr(rlq_rd[AW-1:0]),
      .ram_rd_data(rlq_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlq_wr <= {(AW + 1) {1'b0}};
      rlq_rd <= {(AW + 1) {1'b0}};
      rlq_last_data <= {WIDTH{1'b0}};
      rlq_last_run <= {RUN_W{1'b0}};
      rlq_out_valid <= 1'b0;
      rlq_out_used <= {RUN_W{1'b0}};
      rlq_ovf <= 1'b0;
    end else if (seq_clr) begin
      rlq_wr <= {(AW + 1) {1'b0}};
      rlq_rd <= {(AW + 1) {1'b0}};
      rlq_last_run <= {RUN_W{1'b0}};
      rlq_out_valid <= 1'b0;
      rlq_out_used <= {RUN_W{1'b0}};
      rlq_ovf <= 1'b0;
    end else begin
      // Count a new entry into a full queue as an overflow
      rlq_ovf <= rlq_push && !rlq_merge && (rlq_entries == DEPTH[AW:0]);
      if (rlq_push) begin
        rlq_last_data <= rlq_push_data;
        rlq_last_run  <= rlq_wr_run;
        if (!rlq_merge) begin
          rlq_wr <= rlq_wr + 1'b1;
        end
      end

      // Walk the windows of the head entry
      if (rlq_rd_en) begin
        rlq_rd <= rlq_rd + 1'b1;
        rlq_out_valid <= 1'b1;
        rlq_out_used <= {RUN_W{1'b0}};
      end else if (rlq_take && rlq_out_last) begin
        rlq_out_valid <= 1'b0;
      end else if (rlq_take) begin
        rlq_out_used <= rlq_out_used + 1'b1;
      end
    end
  end

  assign rlq_head_valid = rlq_out_valid;
  assign rlq_head_data = rlq_rdata[WIDTH+RUN_W-1:RUN_W];
  assign rlq_busy = rlq_out_valid || (rlq_entries != {(AW + 1) {1'b0}});

endmodule
