// Pipelined remainder test for the commit rules

module pkd_regs_rem #(
    parameter integer DVD_W  = 16,
    parameter integer DIV_W  = 6,
    parameter integer STAGES = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [DVD_W-1:0] rem_dividend,
    input  wire [DIV_W-1:0] rem_divisor,
    output wire             rem_multiple
);

  localparam integer BITS_PER_STAGE = DVD_W / STAGES;
  localparam integer REM_W = DIV_W + 1;

  // Four restoring steps, most significant dividend bit first
  function [REM_W-1:0] rem_steps;
    input [REM_W-1:0] rem_in;
    input [BITS_PER_STAGE-1:0] rem_bits;
    input [DIV_W-1:0] rem_div;
    integer step;
    reg [REM_W-1:0] rem_acc;
    begin
      rem_acc = rem_in;
      for (step = BITS_PER_STAGE - 1; step >= 0; step = step - 1) begin
        rem_acc = {rem_acc[REM_W-2:0], rem_bits[step]};
        if (rem_acc >= {1'b0, rem_div}) begin
          rem_acc = rem_acc - {1'b0, rem_div};
        end
      end
      rem_steps = rem_acc;
    end
  endfunction

  // Operands at the pipeline input
  reg [DVD_W-1:0] rem_dvd_s0;
  reg [DIV_W-1:0] rem_div_s0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_dvd_s0 <= {DVD_W{1'b0}};
      rem_div_s0 <= {DIV_W{1'b0}};
    end else begin
      rem_dvd_s0 <= rem_dividend;
      rem_div_s0 <= rem_divisor;
    end
  end

  // Restoring stages
  wire [REM_W-1:0] rem_part[0:STAGES];
  wire [DVD_W-1:0] rem_dvd [0:STAGES];
  wire [DIV_W-1:0] rem_div [0:STAGES];
  assign rem_part[0] = {REM_W{1'b0}};
  assign rem_dvd[0]  = rem_dvd_s0;
  assign rem_div[0]  = rem_div_s0;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [REM_W-1:0] rem_part_next;
      reg  [REM_W-1:0] rem_part_q;
      reg  [DVD_W-1:0] rem_dvd_q;
      reg  [DIV_W-1:0] rem_div_q;
      assign rem_part_next = rem_steps(
          rem_part[stage], rem_dvd[stage][DVD_W-1-:BITS_PER_STAGE], rem_div[stage]
      );
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rem_part_q <= {REM_W{1'b0}};
          rem_dvd_q  <= {DVD_W{1'b0}};
          rem_div_q  <= {DIV_W{1'b0}};
        end else begin
          rem_part_q <= rem_part_next;
          rem_dvd_q  <= rem_dvd[stage] << BITS_PER_STAGE;
          rem_div_q  <= rem_div[stage];
        end
      end
      assign rem_part[stage+1] = rem_part_q;
      assign rem_dvd[stage+1]  = rem_dvd_q;
      assign rem_div[stage+1]  = rem_div_q;
    end
  endgenerate

  // A zero divisor never divides
  assign rem_multiple = (rem_part[STAGES] == {REM_W{1'b0}}) && (rem_div[STAGES] != {DIV_W{1'b0}});

endmodule
