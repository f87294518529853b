// Pipelined remainder test for the commit rules

module pkd_regs_rem #(
    parameter integer DIVIDEND_W = 16,
    parameter integer DIVISOR_W = 6,
    parameter integer STAGES = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [DIVIDEND_W-1:0] rem_dividend,
    input  wire [ DIVISOR_W-1:0] rem_divisor,
    output wire                  rem_multiple
);

  localparam integer BITS_PER_STAGE = DIVIDEND_W / STAGES;
  localparam integer REM_W = DIVISOR_W + 1;

  // Four restoring steps, most significant dividend bit first
  function [REM_W-1:0] rem_steps;
    input [REM_W-1:0] rem_step_in;
    input [BITS_PER_STAGE-1:0] rem_step_bits;
    input [DIVISOR_W-1:0] rem_step_divisor;
    integer step;
    reg [REM_W-1:0] rem_step_acc;
    begin
      rem_step_acc = rem_step_in;
      for (step = BITS_PER_STAGE - 1; step >= 0; step = step - 1) begin
        rem_step_acc = {rem_step_acc[REM_W-2:0], rem_step_bits[step]};
        if (rem_step_acc >= {1'b0, rem_step_divisor}) begin
          rem_step_acc = rem_step_acc - {1'b0, rem_step_divisor};
        end
      end
      rem_steps = rem_step_acc;
    end
  endfunction

  // Operands at the pipeline input
  reg [DIVIDEND_W-1:0] rem_dividend_s0;
  reg [ DIVISOR_W-1:0] rem_divisor_s0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_dividend_s0 <= {DIVIDEND_W{1'b0}};
      rem_divisor_s0  <= {DIVISOR_W{1'b0}};
    end else begin
      rem_dividend_s0 <= rem_dividend;
      rem_divisor_s0  <= rem_divisor;
    end
  end

  // Restoring stages
  wire [REM_W-1:0] rem_partial[0:STAGES];
  wire [DIVIDEND_W-1:0] rem_dividend_stage[0:STAGES];
  wire [DIVISOR_W-1:0] rem_divisor_stage[0:STAGES];
  assign rem_partial[0] = {REM_W{1'b0}};
  assign rem_dividend_stage[0] = rem_dividend_s0;
  assign rem_divisor_stage[0] = rem_divisor_s0;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [REM_W-1:0] rem_partial_next;
      reg [REM_W-1:0] rem_partial_q;
      reg [DIVIDEND_W-1:0] rem_dividend_q;
      reg [DIVISOR_W-1:0] rem_divisor_q;
      assign rem_partial_next = rem_steps(
          rem_partial[stage],
          rem_dividend_stage[stage][DIVIDEND_W-1-:BITS_PER_STAGE],
          rem_divisor_stage[stage]
      );
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rem_partial_q  <= {REM_W{1'b0}};
          rem_dividend_q <= {DIVIDEND_W{1'b0}};
          rem_divisor_q  <= {DIVISOR_W{1'b0}};
        end else begin
          rem_partial_q  <= rem_partial_next;
          rem_dividend_q <= rem_dividend_stage[stage] << BITS_PER_STAGE;
          rem_divisor_q  <= rem_divisor_stage[stage];
        end
      end
      assign rem_partial[stage+1] = rem_partial_q;
      assign rem_dividend_stage[stage+1] = rem_dividend_q;
      assign rem_divisor_stage[stage+1] = rem_divisor_q;
    end
  endgenerate

  // A zero divisor never divides
  assign rem_multiple = (rem_partial[STAGES] == {REM_W{1'b0}}) && (rem_divisor_stage[STAGES] != {DIVISOR_W{1'b0}});

endmodule
