// Bank loader control and ownership

module pkd_spad_load #(
    parameter integer ROWS = 32
) (
    clk,
    rst_n,
    spad_req,
    spad_req_bank,
    spad_req_addr,
    reg_seq_primary,
    reg_seq_k1,
    reg_seq_step,
    seq_bank_free,
    spad_net_layers,
    spad_net_desc,
    spad_bank_magic_ok,
    spad_rd_err,
    spad_rd_done,
    spad_rd_start,
    spad_base,
    spad_own,
    spad_target,
    spad_result,
    spad_load_req_bank,
    spad_load_busy,
    spad_bank_valid,
    spad_evt_load_done,
    spad_evt_load_err,
    spad_evt_load_refused,
    spad_irq_load_done,
    spad_irq_load_err,
    spad_irq_load_refused
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_bank.vh"
  `include "pkd_spad_regs.vh"
  `include "pkd_seq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // Loader states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;

  input wire clk;
  input wire rst_n;

  // Load request from the control word
  input wire spad_req;
  input wire spad_req_bank;
  input wire [PKD_MAXI_ADDR_W-1:0] spad_req_addr;

  // Sequencer settings and bank use
  input wire reg_seq_primary;
  input wire [PKD_SEQ_K1_W-1:0] reg_seq_k1;
  input wire [PKD_SEQ_STEP_W-1:0] reg_seq_step;
  input wire [1:0] seq_bank_free;

  // Image of the banks and the read engine
  input wire [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  input wire [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;
  input wire [1:0] spad_bank_magic_ok;
  input wire spad_rd_err;
  input wire spad_rd_done;
  output reg spad_rd_start;
  output reg [PKD_MAXI_ADDR_W-1:0] spad_base;

  // Ownership and state seen by software
  output wire [1:0] spad_own;
  output reg spad_target;
  output reg [3:0] spad_result;
  output wire [1:0] spad_load_req_bank;
  output wire spad_load_busy;
  output wire [1:0] spad_bank_valid;

  // Events and interrupts
  output wire [PKD_EVT_W-1:0] spad_evt_load_done;
  output wire [PKD_EVT_W-1:0] spad_evt_load_err;
  output wire [PKD_EVT_W-1:0] spad_evt_load_refused;
  output reg spad_irq_load_done;
  output reg spad_irq_load_err;
  output reg spad_irq_load_refused;

  reg [1:0] spad_state;
  reg spad_armed;
  reg [1:0] spad_valid;
  reg spad_done_pulse;
  reg spad_err_pulse;
  reg spad_refused_pulse;

  // Refuse a load while busy or of the valid primary bank
  wire spad_primary_live = (spad_req_bank == reg_seq_primary) && spad_valid[spad_req_bank];
  wire spad_refuse_busy = spad_req && (spad_state != ST_IDLE);
  wire spad_refuse_primary = spad_req && (spad_state == ST_IDLE) && spad_primary_live;
  wire spad_accept = spad_req && (spad_state == ST_IDLE) && !spad_primary_live;

  // Ownership
  wire spad_owning = (spad_state == ST_RUN) || (spad_state == ST_CHECK);
  wire spad_pending = spad_state != ST_IDLE;
  assign spad_own = {spad_owning && spad_target, spad_owning && !spad_target};
  assign spad_load_req_bank = {spad_pending && spad_target, spad_pending && !spad_target};
  assign spad_load_busy = spad_pending;
  assign spad_bank_valid = spad_valid;
  wire spad_go = (spad_state == ST_WAIT) && spad_armed && seq_bank_free[spad_target];

  // Image checks of the target bank
  wire [PKD_BANK_LAYERS_W-1:0] spad_chk_count =
      spad_net_layers[PKD_BANK_LAYERS_W*spad_target+:PKD_BANK_LAYERS_W];
  wire [PKD_BANK_DESCS_W-1:0] spad_chk_desc =
      spad_net_desc[PKD_BANK_DESCS_W*spad_target+:PKD_BANK_DESCS_W];
  wire spad_chk_layers;

  pkd_spad_chkimg #(
      .ROWS(ROWS)
  ) u_chkimg (
      .spad_chk_count (spad_chk_count),
      .spad_chk_desc  (spad_chk_desc),
      .spad_chk_k1    (reg_seq_k1),
      .spad_chk_step  (reg_seq_step),
      .spad_chk_layers(spad_chk_layers)
  );

  wire spad_chk_magic = spad_target ? spad_bank_magic_ok[1] : spad_bank_magic_ok[0];

  wire [3:0] spad_end_code = spad_rd_err ? PKD_SPAD_LOAD_ERR_READ
                           : !spad_chk_magic ? PKD_SPAD_LOAD_ERR_MAGIC
                           : !spad_chk_layers ? PKD_SPAD_LOAD_ERR_LAYERS : PKD_SPAD_LOAD_OK;

  // Loader state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_state    <= ST_IDLE;
      spad_target   <= 1'b0;
      spad_armed    <= 1'b0;
      spad_base     <= {PKD_MAXI_ADDR_W{1'b0}};
      spad_valid    <= 2'b00;
      spad_rd_start <= 1'b0;
    end else begin
      spad_rd_start <= 1'b0;
      case (spad_state)
        ST_IDLE: begin
          if (spad_accept) begin
            spad_state  <= ST_WAIT;
            spad_target <= spad_req_bank;
            spad_base   <= spad_req_addr;
            spad_armed  <= 1'b0;
          end
        end
        ST_WAIT: begin
          spad_armed <= 1'b1;
          if (spad_go) begin
            spad_state              <= ST_RUN;
            spad_rd_start           <= 1'b1;
            spad_valid[spad_target] <= 1'b0;
          end
        end
        ST_RUN: begin
          if (spad_rd_done) begin
            spad_state <= ST_CHECK;
          end
        end
        default: begin
          spad_state              <= ST_IDLE;
          spad_valid[spad_target] <= spad_end_code == PKD_SPAD_LOAD_OK;
        end
      endcase
    end
  end

  // Result, events and interrupts, a refusal in the clock a load ends wins the result field
  wire spad_ending = spad_state == ST_CHECK;
  wire spad_end_ok = spad_ending && (spad_end_code == PKD_SPAD_LOAD_OK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_result           <= PKD_SPAD_LOAD_NONE;
      spad_done_pulse       <= 1'b0;
      spad_err_pulse        <= 1'b0;
      spad_refused_pulse    <= 1'b0;
      spad_irq_load_done    <= 1'b0;
      spad_irq_load_err     <= 1'b0;
      spad_irq_load_refused <= 1'b0;
    end else begin
      if (spad_refuse_busy) begin
        spad_result <= PKD_SPAD_LOAD_REF_BUSY;
      end else if (spad_refuse_primary) begin
        spad_result <= PKD_SPAD_LOAD_REF_PRIMARY;
      end else if (spad_accept) begin
        spad_result <= PKD_SPAD_LOAD_NONE;
      end else if (spad_ending) begin
        spad_result <= spad_end_code;
      end
      spad_done_pulse       <= spad_end_ok;
      spad_err_pulse        <= spad_ending && !spad_end_ok;
      spad_refused_pulse    <= spad_refuse_busy || spad_refuse_primary;
      spad_irq_load_done    <= spad_end_ok;
      spad_irq_load_err     <= spad_ending && !spad_end_ok;
      spad_irq_load_refused <= spad_refuse_busy || spad_refuse_primary;
    end
  end

  assign spad_evt_load_done = {{(PKD_EVT_W - 1) {1'b0}}, spad_done_pulse};
  assign spad_evt_load_err = {{(PKD_EVT_W - 1) {1'b0}}, spad_err_pulse};
  assign spad_evt_load_refused = {{(PKD_EVT_W - 1) {1'b0}}, spad_refused_pulse};

endmodule
