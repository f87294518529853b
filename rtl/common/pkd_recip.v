// Normalizing reciprocal

module pkd_recip (
    clk,
    recip_in,
    recip_out,
    recip_exp
);

  parameter integer IN_W = 16;
  // Register the normalized input before the table, for inputs that arrive late in the clock
  parameter integer NORM_REG = 0;

  localparam integer RECIP_W = 16;
  localparam integer EXP_W = $clog2(IN_W);
  localparam integer INDEX_W = 6;
  localparam integer TOP = IN_W - 1;
  localparam [EXP_W-1:0] LEAD_TOP = TOP[EXP_W-1:0];

  input wire clk;
  input wire [IN_W-1:0] recip_in;
  output reg [RECIP_W-1:0] recip_out;
  output reg [EXP_W-1:0] recip_exp;

  // Reciprocal table, round(2^23 / (129 + 2*idx))
  function [RECIP_W-1:0] recip_lookup;
    input [INDEX_W-1:0] index;
    begin
      case (index)
        6'd0: recip_lookup = 16'd65028;
        6'd1: recip_lookup = 16'd64035;
        6'd2: recip_lookup = 16'd63072;
        6'd3: recip_lookup = 16'd62138;
        6'd4: recip_lookup = 16'd61231;
        6'd5: recip_lookup = 16'd60350;
        6'd6: recip_lookup = 16'd59494;
        6'd7: recip_lookup = 16'd58662;
        6'd8: recip_lookup = 16'd57852;
        6'd9: recip_lookup = 16'd57065;
        6'd10: recip_lookup = 16'd56299;
        6'd11: recip_lookup = 16'd55554;
        6'd12: recip_lookup = 16'd54828;
        6'd13: recip_lookup = 16'd54120;
        6'd14: recip_lookup = 16'd53431;
        6'd15: recip_lookup = 16'd52759;
        6'd16: recip_lookup = 16'd52103;
        6'd17: recip_lookup = 16'd51464;
        6'd18: recip_lookup = 16'd50840;
        6'd19: recip_lookup = 16'd50231;
        6'd20: recip_lookup = 16'd49637;
        6'd21: recip_lookup = 16'd49056;
        6'd22: recip_lookup = 16'd48489;
        6'd23: recip_lookup = 16'd47935;
        6'd24: recip_lookup = 16'd47393;
        6'd25: recip_lookup = 16'd46864;
        6'd26: recip_lookup = 16'd46346;
        6'd27: recip_lookup = 16'd45839;
        6'd28: recip_lookup = 16'd45344;
        6'd29: recip_lookup = 16'd44859;
        6'd30: recip_lookup = 16'd44384;
        6'd31: recip_lookup = 16'd43919;
        6'd32: recip_lookup = 16'd43464;
        6'd33: recip_lookup = 16'd43019;
        6'd34: recip_lookup = 16'd42582;
        6'd35: recip_lookup = 16'd42154;
        6'd36: recip_lookup = 16'd41734;
        6'd37: recip_lookup = 16'd41323;
        6'd38: recip_lookup = 16'd40920;
        6'd39: recip_lookup = 16'd40525;
        6'd40: recip_lookup = 16'd40137;
        6'd41: recip_lookup = 16'd39756;
        6'd42: recip_lookup = 16'd39383;
        6'd43: recip_lookup = 16'd39017;
        6'd44: recip_lookup = 16'd38657;
        6'd45: recip_lookup = 16'd38304;
        6'd46: recip_lookup = 16'd37958;
        6'd47: recip_lookup = 16'd37617;
        6'd48: recip_lookup = 16'd37283;
        6'd49: recip_lookup = 16'd36954;
        6'd50: recip_lookup = 16'd36631;
        6'd51: recip_lookup = 16'd36314;
        6'd52: recip_lookup = 16'd36003;
        6'd53: recip_lookup = 16'd35696;
        6'd54: recip_lookup = 16'd35395;
        6'd55: recip_lookup = 16'd35099;
        6'd56: recip_lookup = 16'd34808;
        6'd57: recip_lookup = 16'd34521;
        6'd58: recip_lookup = 16'd34239;
        6'd59: recip_lookup = 16'd33962;
        6'd60: recip_lookup = 16'd33689;
        6'd61: recip_lookup = 16'd33421;
        6'd62: recip_lookup = 16'd33157;
        default: recip_lookup = 16'd32897;
      endcase
    end
  endfunction

  // Find the leading one, 0 for an input of 0 or 1
  reg [EXP_W-1:0] recip_lead;
  integer b;

  always @(*) begin
    recip_lead = {EXP_W{1'b0}};
    for (b = 1; b < IN_W; b = b + 1) begin
      if (recip_in[b]) begin
        recip_lead = b[EXP_W-1:0];
      end
    end
  end

  // Shift the leading one to the top, only the six bits below it are looked up
  // verilator lint_off UNUSEDSIGNAL
  wire [ IN_W-1:0] recip_norm = recip_in << (LEAD_TOP - recip_lead);
  reg  [ IN_W-1:0] recip_norm_n1;
  // verilator lint_on UNUSEDSIGNAL
  reg  [EXP_W-1:0] recip_lead_n1;

  generate
    if (NORM_REG != 0) begin : g_norm_reg
      always @(posedge clk) begin
        recip_norm_n1 <= recip_norm;
        recip_lead_n1 <= recip_lead;
      end
    end else begin : g_norm_comb
      always @(*) begin
        recip_norm_n1 = recip_norm;
        recip_lead_n1 = recip_lead;
      end
    end
  endgenerate

  // Look up the reciprocal
  always @(posedge clk) begin
    recip_out <= recip_lookup(recip_norm_n1[IN_W-2-:INDEX_W]);
    recip_exp <= recip_lead_n1;
  end

endmodule
