// Demapper delay line

module pkd_dmap_pipe (
    clk,
    rst_n,
    dmap_pipe_in,
    dmap_pipe_taps
);

  parameter integer WIDTH = 8;
  parameter integer STAGES = 2;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] dmap_pipe_in;
  output wire [WIDTH*STAGES-1:0] dmap_pipe_taps;

  reg [WIDTH-1:0] dmap_pipe_stage[0:STAGES-1];
  integer s;

  // Shift one stage per clock, tap k delayed by k + 1 clocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < STAGES; s = s + 1) begin
        dmap_pipe_stage[s] <= {WIDTH{1'b0}};
      end
    end else begin
      dmap_pipe_stage[0] <= dmap_pipe_in;
      for (s = 1; s < STAGES; s = s + 1) begin
        dmap_pipe_stage[s] <= dmap_pipe_stage[s-1];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < STAGES; g = g + 1) begin : g_tap
      assign dmap_pipe_taps[g*WIDTH+:WIDTH] = dmap_pipe_stage[g];
    end
  endgenerate

endmodule
