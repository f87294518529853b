// Memory-sourced run control

module pkd_spad_run (
    clk,
    rst_n,
    spad_src_req,
    spad_src_mode,
    spad_src_count,
    seq_idle,
    seq_src_free,
    spad_eq_win_end,
    spad_cap_busy,
    spad_src_active,
    spad_src_rd_err,
    spad_src_go,
    spad_src_hold,
    spad_src_run,
    spad_src_result,
    spad_irq_src_done,
    spad_irq_src_err
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_spad_regs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // Start request and run settings
  input wire spad_src_req;
  input wire [PKD_SPAD_CAP_MODE_W-1:0] spad_src_mode;
  input wire [PKD_SPAD_SRC_COUNT_W-1:0] spad_src_count;

  // Sequencer, output-buffer stream, capture and reader state
  input wire seq_idle;
  input wire seq_src_free;
  input wire spad_eq_win_end;
  input wire spad_cap_busy;
  input wire spad_src_active;
  input wire spad_src_rd_err;

  // Run state
  output wire spad_src_go;
  output reg spad_src_hold;
  output reg spad_src_run;
  output reg [PKD_SPAD_SRC_RESULT_W-1:0] spad_src_result;
  output reg spad_irq_src_done;
  output reg spad_irq_src_err;

  reg [PKD_SPAD_SRC_COUNT_W-1:0] spad_src_left;
  reg spad_src_empty;

  // Accept a start only while the sequencer is idle and output capture is active
  wire spad_src_ok = spad_src_hold && !spad_src_run && seq_idle && seq_src_free;
  wire spad_src_refuse = (spad_src_req && (spad_src_run || spad_src_hold
                                           || (spad_src_mode != PKD_SPAD_CAP_OUTPUT)))
                       || (spad_src_hold && !spad_src_ok);

  // Count the windows whose last beat has left the output buffer. A window dropped at its first
  // beat leaves no capture state, and only its last beat shows that none of it can reach the
  // demapper.
  wire spad_src_last_win = spad_src_left == spad_src_count;
  wire spad_src_end = spad_src_run && spad_src_last_win && !spad_cap_busy && !spad_src_active;
  assign spad_src_go = spad_src_ok && (spad_src_count != {PKD_SPAD_SRC_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_src_hold     <= 1'b0;
      spad_src_run      <= 1'b0;
      spad_src_result   <= PKD_SPAD_SRC_NONE;
      spad_src_left     <= {PKD_SPAD_SRC_COUNT_W{1'b0}};
      spad_src_empty    <= 1'b0;
      spad_irq_src_err  <= 1'b0;
      spad_irq_src_done <= 1'b0;
    end else begin
      spad_src_hold <= spad_src_req && !spad_src_run && !spad_src_hold
                     && (spad_src_mode == PKD_SPAD_CAP_OUTPUT);
      spad_irq_src_err <= spad_src_refuse;
      spad_src_empty <= spad_src_ok && (spad_src_count == {PKD_SPAD_SRC_COUNT_W{1'b0}});
      spad_irq_src_done <= spad_src_end || spad_src_empty;
      if (spad_src_go) begin
        spad_src_run  <= 1'b1;
        spad_src_left <= {PKD_SPAD_SRC_COUNT_W{1'b0}};
      end else if (spad_src_end) begin
        spad_src_run <= 1'b0;
      end else if (spad_src_run && spad_eq_win_end) begin
        spad_src_left <= spad_src_left + {{(PKD_SPAD_SRC_COUNT_W - 1) {1'b0}}, 1'b1};
      end
      if (spad_src_end) begin
        spad_src_result <= spad_src_rd_err ? PKD_SPAD_SRC_DONE_ERR : PKD_SPAD_SRC_DONE;
      end else if (spad_src_empty) begin
        spad_src_result <= PKD_SPAD_SRC_DONE;
      end else if (spad_src_ok) begin
        spad_src_result <= PKD_SPAD_SRC_NONE;
      end else if (spad_src_refuse) begin
        spad_src_result <= PKD_SPAD_SRC_REFUSED;
      end
    end
  end

endmodule
