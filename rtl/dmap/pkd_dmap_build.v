// Demapper constellation builder

module pkd_dmap_build (
    clk,
    rst_n,
    reg_dmap_cfg_p0,
    reg_dmap_cfg_p1,
    reg_cmt_frame,
    reg_frame_page,
    dmap_build_busy,
    dmap_points
);

  `include "pkd_defs.vh"
  `include "pkd_dmap_regs.vh"

  localparam integer CFG_W = 32 * PKD_DMAP_CFG_WORDS;

  input wire clk;
  input wire rst_n;
  input wire [CFG_W-1:0] reg_dmap_cfg_p0;
  input wire [CFG_W-1:0] reg_dmap_cfg_p1;
  input wire reg_cmt_frame;
  input wire reg_frame_page;
  output wire dmap_build_busy;
  output wire [2*60*18-1:0] dmap_points;

  // Geometry of the point store
  localparam integer SLOTS = 60;
  localparam integer COORD_W = 9;
  localparam integer POINT_W = 2 * COORD_W;
  localparam integer RINGS = 7;
  localparam integer RING_W = 3;
  localparam integer SLOT_W = 6;
  localparam integer ANGLE_W = 8;
  localparam integer ANGLES = 192;
  localparam integer QUARTER = 48;
  localparam integer SINE_W = 15;
  localparam integer PRODUCT_W = PKD_DMAP_RAD_W + SINE_W;
  localparam integer HALF = 1 << (SINE_W - 2);

  // Builder states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_START = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg [1:0] dmap_state;
  reg [1:0] dmap_pending;
  reg dmap_page;
  reg [RING_W-1:0] dmap_ring;
  reg [4:0] dmap_index;
  reg [SLOT_W-1:0] dmap_slot;
  reg [ANGLE_W-1:0] dmap_angle;
  reg [2:0] dmap_valid_b;

  // The builder reads the ring fields of the page only
  // verilator lint_off UNUSEDSIGNAL
  wire [CFG_W-1:0] dmap_cfg = dmap_page ? reg_dmap_cfg_p1 : reg_dmap_cfg_p0;
  // verilator lint_on UNUSEDSIGNAL

  // Ring geometry
  reg [4:0] dmap_ring_size;
  reg [ANGLE_W-1:0] dmap_ring_step;
  reg [PKD_DMAP_RAD_W-1:0] dmap_ring_rad;
  always @(*) begin
    case (dmap_ring)
      3'd0: begin
        dmap_ring_size = 5'd4;
        dmap_ring_step = 8'd48;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_QPSK_RAD_LSB+:PKD_DMAP_RAD_W];
      end
      3'd1: begin
        dmap_ring_size = 5'd8;
        dmap_ring_step = 8'd24;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_8PSK_RAD_LSB+:PKD_DMAP_RAD_W];
      end
      3'd2: begin
        dmap_ring_size = 5'd4;
        dmap_ring_step = 8'd48;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_16APSK_RAD1_LSB+:PKD_DMAP_RAD_W];
      end
      3'd3: begin
        dmap_ring_size = 5'd12;
        dmap_ring_step = 8'd16;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_16APSK_RAD2_LSB+:PKD_DMAP_RAD_W];
      end
      3'd4: begin
        dmap_ring_size = 5'd4;
        dmap_ring_step = 8'd48;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_32APSK_RAD1_LSB+:PKD_DMAP_RAD_W];
      end
      3'd5: begin
        dmap_ring_size = 5'd12;
        dmap_ring_step = 8'd16;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_32APSK_RAD2_LSB+:PKD_DMAP_RAD_W];
      end
      default: begin
        dmap_ring_size = 5'd16;
        dmap_ring_step = 8'd12;
        dmap_ring_rad  = dmap_cfg[PKD_DMAP_32APSK_RAD3_LSB+:PKD_DMAP_RAD_W];
      end
    endcase
  end

  // Select the phase of the ring that starts next
  wire [ RING_W-1:0] dmap_next_ring = (dmap_state == ST_START) ? {RING_W{1'b0}} : dmap_ring + 3'd1;
  reg  [ANGLE_W-1:0] dmap_next_phase;
  always @(*) begin
    case (dmap_next_ring)
      3'd1: dmap_next_phase = dmap_cfg[PKD_DMAP_8PSK_PHASE_LSB+:PKD_DMAP_PHASE_W];
      3'd2: dmap_next_phase = dmap_cfg[PKD_DMAP_16APSK_PHASE1_LSB+:PKD_DMAP_PHASE_W];
      3'd3: dmap_next_phase = dmap_cfg[PKD_DMAP_16APSK_PHASE2_LSB+:PKD_DMAP_PHASE_W];
      3'd4: dmap_next_phase = dmap_cfg[PKD_DMAP_32APSK_PHASE1_LSB+:PKD_DMAP_PHASE_W];
      3'd5: dmap_next_phase = dmap_cfg[PKD_DMAP_32APSK_PHASE2_LSB+:PKD_DMAP_PHASE_W];
      3'd6: dmap_next_phase = dmap_cfg[PKD_DMAP_32APSK_PHASE3_LSB+:PKD_DMAP_PHASE_W];
      default: dmap_next_phase = dmap_cfg[PKD_DMAP_QPSK_PHASE_LSB+:PKD_DMAP_PHASE_W];
    endcase
  end

  // Reduce angles modulo 192
  wire [ANGLE_W-1:0] dmap_first_angle = (dmap_next_phase >= ANGLES[ANGLE_W-1:0]) ?
      dmap_next_phase - ANGLES[ANGLE_W-1:0] : dmap_next_phase;
  wire [ANGLE_W:0] dmap_step_sum = {1'b0, dmap_angle} + {1'b0, dmap_ring_step};
  wire [ANGLE_W-1:0] dmap_step_wrap = dmap_step_sum[ANGLE_W-1:0] - ANGLES[ANGLE_W-1:0];
  wire [ANGLE_W-1:0] dmap_step_angle = (dmap_step_sum >= ANGLES[ANGLE_W:0]) ?
      dmap_step_wrap : dmap_step_sum[ANGLE_W-1:0];

  wire dmap_ring_end = (dmap_index == dmap_ring_size - 5'd1);
  wire dmap_last_point = dmap_ring_end && (dmap_ring == RINGS[RING_W-1:0] - 3'd1);
  wire dmap_point_valid = (dmap_state == ST_RUN);
  wire dmap_pick = ~dmap_pending[0];

  // Walk the rings of one page, one point per clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_state   <= ST_IDLE;
      dmap_pending <= 2'b11;
      dmap_page    <= 1'b0;
      dmap_ring    <= {RING_W{1'b0}};
      dmap_index   <= 5'd0;
      dmap_slot    <= {SLOT_W{1'b0}};
      dmap_angle   <= {ANGLE_W{1'b0}};
    end else begin
      case (dmap_state)
        ST_IDLE: begin
          if (dmap_pending != 2'b00) begin
            dmap_state <= ST_START;
            dmap_page <= dmap_pick;
            dmap_pending[dmap_pick] <= 1'b0;
          end
        end
        ST_START: begin
          dmap_state <= ST_RUN;
          dmap_ring  <= {RING_W{1'b0}};
          dmap_index <= 5'd0;
          dmap_slot  <= {SLOT_W{1'b0}};
          dmap_angle <= dmap_first_angle;
        end
        ST_RUN: begin
          dmap_slot <= dmap_slot + 6'd1;
          if (dmap_last_point) begin
            dmap_state <= ST_DRAIN;
          end else if (dmap_ring_end) begin
            dmap_ring  <= dmap_next_ring;
            dmap_index <= 5'd0;
            dmap_angle <= dmap_first_angle;
          end else begin
            dmap_index <= dmap_index + 5'd1;
            dmap_angle <= dmap_step_angle;
          end
        end
        default: begin
          if (dmap_valid_b == 3'b000) begin
            dmap_state <= ST_IDLE;
          end
        end
      endcase

      // Record a commit of the active page, also while a build runs
      if (reg_cmt_frame) begin
        dmap_pending[reg_frame_page] <= 1'b1;
      end
    end
  end

  // Stage 1, angle and radius of the point
  reg [ANGLE_W-1:0] dmap_angle_b1;
  reg [PKD_DMAP_RAD_W-1:0] dmap_rad_b1;
  reg [SLOT_W-1:0] dmap_slot_b1;
  reg dmap_page_b1;

  // Stage 2, sine magnitudes and signs
  reg [SINE_W-1:0] dmap_cos_b2;
  reg [SINE_W-1:0] dmap_sin_b2;
  reg dmap_cos_neg_b2;
  reg dmap_sin_neg_b2;
  reg [PKD_DMAP_RAD_W-1:0] dmap_rad_b2;
  reg [SLOT_W-1:0] dmap_slot_b2;
  reg dmap_page_b2;

  // Stage 3, products
  reg [PRODUCT_W-1:0] dmap_x_prod_b3;
  reg [PRODUCT_W-1:0] dmap_y_prod_b3;
  reg dmap_cos_neg_b3;
  reg dmap_sin_neg_b3;
  reg [SLOT_W-1:0] dmap_slot_b3;
  reg dmap_page_b3;

  // Quarter-wave sine table, round(16384 * sin(k * pi / 96))
  function [SINE_W-1:0] sine_lookup;
    input [5:0] index;
    begin
      case (index)
        6'd0: sine_lookup = 15'd0;
        6'd1: sine_lookup = 15'd536;
        6'd2: sine_lookup = 15'd1072;
        6'd3: sine_lookup = 15'd1606;
        6'd4: sine_lookup = 15'd2139;
        6'd5: sine_lookup = 15'd2669;
        6'd6: sine_lookup = 15'd3196;
        6'd7: sine_lookup = 15'd3720;
        6'd8: sine_lookup = 15'd4240;
        6'd9: sine_lookup = 15'd4756;
        6'd10: sine_lookup = 15'd5266;
        6'd11: sine_lookup = 15'd5771;
        6'd12: sine_lookup = 15'd6270;
        6'd13: sine_lookup = 15'd6762;
        6'd14: sine_lookup = 15'd7246;
        6'd15: sine_lookup = 15'd7723;
        6'd16: sine_lookup = 15'd8192;
        6'd17: sine_lookup = 15'd8652;
        6'd18: sine_lookup = 15'd9102;
        6'd19: sine_lookup = 15'd9543;
        6'd20: sine_lookup = 15'd9974;
        6'd21: sine_lookup = 15'd10394;
        6'd22: sine_lookup = 15'd10803;
        6'd23: sine_lookup = 15'd11200;
        6'd24: sine_lookup = 15'd11585;
        6'd25: sine_lookup = 15'd11958;
        6'd26: sine_lookup = 15'd12318;
        6'd27: sine_lookup = 15'd12665;
        6'd28: sine_lookup = 15'd12998;
        6'd29: sine_lookup = 15'd13318;
        6'd30: sine_lookup = 15'd13623;
        6'd31: sine_lookup = 15'd13913;
        6'd32: sine_lookup = 15'd14189;
        6'd33: sine_lookup = 15'd14449;
        6'd34: sine_lookup = 15'd14694;
        6'd35: sine_lookup = 15'd14924;
        6'd36: sine_lookup = 15'd15137;
        6'd37: sine_lookup = 15'd15334;
        6'd38: sine_lookup = 15'd15515;
        6'd39: sine_lookup = 15'd15679;
        6'd40: sine_lookup = 15'd15826;
        6'd41: sine_lookup = 15'd15956;
        6'd42: sine_lookup = 15'd16069;
        6'd43: sine_lookup = 15'd16165;
        6'd44: sine_lookup = 15'd16244;
        6'd45: sine_lookup = 15'd16305;
        6'd46: sine_lookup = 15'd16349;
        6'd47: sine_lookup = 15'd16375;
        default: sine_lookup = 15'd16384;
      endcase
    end
  endfunction

  // Fold the angle into a quadrant and a residual
  wire [5:0] dmap_minus_144 = dmap_angle_b1[5:0] - 6'd16;
  wire [5:0] dmap_minus_96 = dmap_angle_b1[5:0] - 6'd32;
  wire [5:0] dmap_minus_48 = dmap_angle_b1[5:0] - 6'd48;
  reg  [1:0] dmap_quadrant;
  reg  [5:0] dmap_residual;
  always @(*) begin
    if (dmap_angle_b1 >= 8'd144) begin
      dmap_quadrant = 2'd3;
      dmap_residual = dmap_minus_144;
    end else if (dmap_angle_b1 >= 8'd96) begin
      dmap_quadrant = 2'd2;
      dmap_residual = dmap_minus_96;
    end else if (dmap_angle_b1 >= 8'd48) begin
      dmap_quadrant = 2'd1;
      dmap_residual = dmap_minus_48;
    end else begin
      dmap_quadrant = 2'd0;
      dmap_residual = dmap_angle_b1[5:0];
    end
  end

  wire [5:0] dmap_residual_flip = QUARTER[5:0] - dmap_residual;

  // Run the arithmetic stages
  always @(posedge clk) begin
    dmap_angle_b1   <= dmap_angle;
    dmap_rad_b1     <= dmap_ring_rad;
    dmap_slot_b1    <= dmap_slot;
    dmap_page_b1    <= dmap_page;

    dmap_cos_b2     <= sine_lookup(dmap_quadrant[0] ? dmap_residual : dmap_residual_flip);
    dmap_sin_b2     <= sine_lookup(dmap_quadrant[0] ? dmap_residual_flip : dmap_residual);
    dmap_cos_neg_b2 <= (dmap_quadrant == 2'd1) || (dmap_quadrant == 2'd2);
    dmap_sin_neg_b2 <= dmap_quadrant[1];
    dmap_rad_b2     <= dmap_rad_b1;
    dmap_slot_b2    <= dmap_slot_b1;
    dmap_page_b2    <= dmap_page_b1;

    dmap_x_prod_b3  <= {{SINE_W{1'b0}}, dmap_rad_b2} * {{PKD_DMAP_RAD_W{1'b0}}, dmap_cos_b2};
    dmap_y_prod_b3  <= {{SINE_W{1'b0}}, dmap_rad_b2} * {{PKD_DMAP_RAD_W{1'b0}}, dmap_sin_b2};
    dmap_cos_neg_b3 <= dmap_cos_neg_b2;
    dmap_sin_neg_b3 <= dmap_sin_neg_b2;
    dmap_slot_b3    <= dmap_slot_b2;
    dmap_page_b3    <= dmap_page_b2;
  end

  // Track the points in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_valid_b <= 3'b000;
    end else begin
      dmap_valid_b <= {dmap_valid_b[1:0], dmap_point_valid};
    end
  end

  // Round the magnitudes and apply the signs
  // Rounding leaves the low bits and the always-zero top bit unused
  // verilator lint_off UNUSEDSIGNAL
  wire [PRODUCT_W-1:0] dmap_x_round = dmap_x_prod_b3 + HALF[PRODUCT_W-1:0];
  wire [PRODUCT_W-1:0] dmap_y_round = dmap_y_prod_b3 + HALF[PRODUCT_W-1:0];
  // verilator lint_on UNUSEDSIGNAL
  wire [COORD_W-1:0] dmap_x_mag = {1'b0, dmap_x_round[PRODUCT_W-2:SINE_W-1]};
  wire [COORD_W-1:0] dmap_y_mag = {1'b0, dmap_y_round[PRODUCT_W-2:SINE_W-1]};
  wire [COORD_W-1:0] dmap_x_coord = dmap_cos_neg_b3 ? -dmap_x_mag : dmap_x_mag;
  wire [COORD_W-1:0] dmap_y_coord = dmap_sin_neg_b3 ? -dmap_y_mag : dmap_y_mag;

  // Write the point store, page 1 after the 60 points of page 0
  wire [SLOT_W:0] dmap_addr_b3 = dmap_page_b3 ? {1'b0, dmap_slot_b3} + SLOTS[SLOT_W:0] :
      {1'b0, dmap_slot_b3};
  reg [POINT_W-1:0] dmap_store[0:2*SLOTS-1];
  always @(posedge clk) begin
    if (dmap_valid_b[2]) begin
      dmap_store[dmap_addr_b3] <= {dmap_y_coord, dmap_x_coord};
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2 * SLOTS; g = g + 1) begin : g_point
      assign dmap_points[g*POINT_W+:POINT_W] = dmap_store[g];
    end
  endgenerate

  assign dmap_build_busy = (dmap_state != ST_IDLE) || (dmap_pending != 2'b00);

endmodule
