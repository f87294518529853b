// Global register block

module pkd_regs_global #(
    parameter integer LANES = 4,
    parameter integer ROWS  = 32,
    parameter integer COLS  = 4 * LANES,
    parameter integer IRQ_N = 17
) (
    input wire clk,
    input wire rst_n,

    // Block copy of the write and read
    input  wire        global_wr_en,
    input  wire [ 6:0] global_wr_word,
    input  wire [31:0] global_wr_data,
    input  wire [ 3:0] global_wr_strb,
    input  wire        global_rd_en,
    input  wire [ 6:0] global_rd_word,
    output reg  [31:0] global_rd_data,

    // Commit requests and state
    output wire [2:0] cmt_req,
    output wire [2:0] cmt_err_clr,
    input  wire [2:0] cmt_hold,
    input  wire       cmt_busy,
    input  wire [3:0] cmt_err_front,
    input  wire [3:0] cmt_err_frame,
    input  wire [3:0] cmt_err_seq,
    input  wire       cmt_refused,
    input  wire       cmt_busy_clear,

    // Interrupts
    input  wire [IRQ_N-1:0] irq_src,
    output wire             irq,

    // Levels of STATUS
    input wire       str_lock,
    input wire       fsc_lock,
    input wire       seq_idle,
    input wire [1:0] spad_bank_valid,
    input wire       spad_load_busy,
    input wire       reg_frame_page
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [6:0] WORD_ID = PKD_GLB_ID[6:0];
  localparam [6:0] WORD_VERSION = PKD_GLB_VERSION[6:0];
  localparam [6:0] WORD_BUILD = PKD_GLB_BUILD[6:0];
  localparam [6:0] WORD_COMMIT = PKD_GLB_COMMIT[6:0];
  localparam [6:0] WORD_COMMIT_STATUS = PKD_GLB_COMMIT_STATUS[6:0];
  localparam [6:0] WORD_IRQ_STATUS = PKD_GLB_IRQ_STATUS[6:0];
  localparam [6:0] WORD_IRQ_ENABLE = PKD_GLB_IRQ_ENABLE[6:0];
  localparam [6:0] WORD_STATUS = PKD_GLB_STATUS[6:0];

  // Decode the writes
  wire [31:0] global_bytes = {
    {8{global_wr_strb[3]}}, {8{global_wr_strb[2]}}, {8{global_wr_strb[1]}}, {8{global_wr_strb[0]}}
  };
  wire [31:0] global_set = global_wr_data & global_bytes;

  assign cmt_req = (global_wr_en && (global_wr_word == WORD_COMMIT))
                 ? global_set[PKD_GLB_COMMIT_REQ_LSB+:PKD_GLB_COMMIT_REQ_W] : 3'b000;

  // Clear an error field written with a one
  wire global_commit_status_wr = global_wr_en && (global_wr_word == WORD_COMMIT_STATUS);
  assign cmt_err_clr[PKD_GRP_FRONT] = global_commit_status_wr
      && (global_set[PKD_GLB_CST_ERR_FRONT_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);
  assign cmt_err_clr[PKD_GRP_FRAME] = global_commit_status_wr
      && (global_set[PKD_GLB_CST_ERR_FRAME_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);
  assign cmt_err_clr[PKD_GRP_SEQ] = global_commit_status_wr
      && (global_set[PKD_GLB_CST_ERR_SEQ_LSB+:PKD_GLB_CST_ERR_W] != 4'd0);

  wire [IRQ_N-1:0] global_irq_clear = (global_wr_en && (global_wr_word == WORD_IRQ_STATUS))
                                    ? global_set[IRQ_N-1:0] : {IRQ_N{1'b0}};
  wire [IRQ_N-1:0] global_irq_enable_wr = (global_wr_en && (global_wr_word == WORD_IRQ_ENABLE))
                                        ? global_bytes[IRQ_N-1:0] : {IRQ_N{1'b0}};

  // Join the commit events to the unit sources
  wire [IRQ_N-1:0] global_irq_set = irq_src
      | ({{(IRQ_N-1){1'b0}}, cmt_refused} << PKD_IRQ_CMT_ERR)
      | ({{(IRQ_N-1){1'b0}}, cmt_busy_clear} << PKD_IRQ_BUSY_CLEAR);
  wire [IRQ_N-1:0] global_irq_status;
  wire [IRQ_N-1:0] global_irq_enable;

  pkd_regs_irq #(
      .IRQ_N(IRQ_N)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq_set        (global_irq_set),
      .irq_clear      (global_irq_clear),
      .irq_enable_wr  (global_irq_enable_wr),
      .irq_enable_data(global_wr_data[IRQ_N-1:0]),
      .irq_status     (global_irq_status),
      .irq_enable     (global_irq_enable),
      .irq            (irq)
  );

  // Read the addressed word
  localparam [7:0] BUILD_LANES = LANES[7:0];
  localparam [7:0] BUILD_ROWS = ROWS[7:0];
  localparam [7:0] BUILD_COLS = COLS[7:0];
  wire [31:0] global_build = {8'd0, BUILD_COLS, BUILD_ROWS, BUILD_LANES};
  wire [31:0] global_commit = {29'd0, cmt_hold};
  wire [31:0] global_commit_status = {
    12'd0, cmt_err_seq, cmt_err_frame, cmt_err_front, 4'd0, cmt_busy, cmt_hold
  };
  wire [31:0] global_status = {
    25'd0, reg_frame_page, spad_load_busy, spad_bank_valid, seq_idle, fsc_lock, str_lock
  };

  reg [31:0] global_rd_sel;
  always @(*) begin
    case (global_rd_word)
      WORD_ID: global_rd_sel = PKD_REG_ID_VALUE;
      WORD_VERSION: global_rd_sel = PKD_REG_VERSION_VALUE;
      WORD_BUILD: global_rd_sel = global_build;
      WORD_COMMIT: global_rd_sel = global_commit;
      WORD_COMMIT_STATUS: global_rd_sel = global_commit_status;
      WORD_IRQ_STATUS: global_rd_sel = {{(32 - IRQ_N) {1'b0}}, global_irq_status};
      WORD_IRQ_ENABLE: global_rd_sel = {{(32 - IRQ_N) {1'b0}}, global_irq_enable};
      WORD_STATUS: global_rd_sel = global_status;
      default: global_rd_sel = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_rd_data <= 32'd0;
    end else begin
      global_rd_data <= global_rd_en ? global_rd_sel : 32'd0;
    end
  end

  // Bits that no register takes
  wire global_unused = ^global_set[31:20];

endmodule
