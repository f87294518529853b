// Two-entry register slice

module pkd_reg_slice #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             slice_in_valid,
    output wire             slice_in_ready,
    input  wire [WIDTH-1:0] slice_in_data,
    output reg              slice_out_valid,
    input  wire             slice_out_ready,
    output reg  [WIDTH-1:0] slice_out_data
);

  reg slice_spare_valid;
  reg [WIDTH-1:0] slice_spare_data;

  // Take while the spare entry is free, so ready is a flip-flop output
  assign slice_in_ready = !slice_spare_valid;

  wire slice_take = slice_in_valid && slice_in_ready;
  wire slice_move = !slice_out_valid || slice_out_ready;

  // Refill the output from the spare entry first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_out_valid   <= 1'b0;
      slice_spare_valid <= 1'b0;
    end else if (slice_move) begin
      slice_out_valid   <= slice_spare_valid || slice_take;
      slice_spare_valid <= 1'b0;
    end else if (slice_take) begin
      slice_spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (slice_move) begin
      slice_out_data <= slice_spare_valid ? slice_spare_data : slice_in_data;
    end
    if (!slice_move && slice_take) begin
      slice_spare_data <= slice_in_data;
    end
  end

endmodule
