// Output delay and lane clearing

module pkd_fsc_out (
    clk,
    rst_n,
    fsc_cnt_t,
    fsc_rot_i,
    fsc_rot_q,
    fsc_tag_t,
    fsc_mid_t,
    fsc_slip_t,
    fsc_type_t,
    fsc_pos_t,
    fsc_desc_t,
    fsc_lock_t,
    fsc_tent_t,
    fsc_erase_tab,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_type,
    fsc_t2_pos,
    fsc_t2_desc,
    fsc_lock,
    fsc_tentative,
    fsc_out_fall
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer POS_W = 16;
  localparam integer OUT_LAT = 6;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fsc_cnt_t;
  input wire [LANES*16-1:0] fsc_rot_i;
  input wire [LANES*16-1:0] fsc_rot_q;
  input wire [LANES-1:0] fsc_tag_t;
  input wire [LANES-1:0] fsc_mid_t;
  input wire [2*LANES-1:0] fsc_slip_t;
  input wire [2*LANES-1:0] fsc_type_t;
  input wire [LANES*POS_W-1:0] fsc_pos_t;
  input wire [4*LANES-1:0] fsc_desc_t;
  input wire fsc_lock_t;
  input wire fsc_tent_t;
  input wire [PKD_DESC_N-1:0] fsc_erase_tab;
  output reg [CNT_W-1:0] fsc_t2_cnt;
  output reg [LANES*16-1:0] fsc_t2_i;
  output reg [LANES*16-1:0] fsc_t2_q;
  output reg [LANES-1:0] fsc_t2_tag;
  output reg [LANES-1:0] fsc_t2_mid;
  output reg [2*LANES-1:0] fsc_t2_slip;
  output reg [2*LANES-1:0] fsc_t2_type;
  output reg [16*LANES-1:0] fsc_t2_pos;
  output reg [4*LANES-1:0] fsc_t2_desc;
  output reg fsc_lock;
  output reg fsc_tentative;
  output wire fsc_out_fall;

  integer k;
  integer l;

  // Delay the items
  localparam integer OUT_W = LANES * (16 + 16 + 1 + 1 + 2 + 2 + POS_W + 4);
  reg [  OUT_W-1:0] fsc_out_pipe [0:OUT_LAT-2];
  reg [  CNT_W-1:0] fsc_out_cnt  [0:OUT_LAT-2];
  reg [OUT_LAT-2:0] fsc_out_lock;
  reg [OUT_LAT-2:0] fsc_out_tent;

  always @(posedge clk) begin
    fsc_out_pipe[0] <= {
      fsc_desc_t, fsc_pos_t, fsc_type_t, fsc_slip_t, fsc_mid_t, fsc_tag_t, fsc_rot_q, fsc_rot_i
    };
    for (k = 1; k < OUT_LAT - 1; k = k + 1) begin
      fsc_out_pipe[k] <= fsc_out_pipe[k-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < OUT_LAT - 1; k = k + 1) begin
        fsc_out_cnt[k] <= {CNT_W{1'b0}};
      end
      fsc_out_lock <= {(OUT_LAT - 1) {1'b0}};
      fsc_out_tent <= {(OUT_LAT - 1) {1'b0}};
    end else begin
      fsc_out_cnt[0] <= fsc_cnt_t;
      for (k = 1; k < OUT_LAT - 1; k = k + 1) begin
        fsc_out_cnt[k] <= fsc_out_cnt[k-1];
      end
      fsc_out_lock <= {fsc_out_lock[OUT_LAT-3:0], fsc_lock_t};
      fsc_out_tent <= {fsc_out_tent[OUT_LAT-3:0], fsc_tent_t};
    end
  end

  // Drive the outputs, zero in unused lanes
  wire [CNT_W-1:0] fsc_cnt_o = fsc_out_cnt[OUT_LAT-2];
  wire [LANES*16-1:0] fsc_i_o;
  wire [LANES*16-1:0] fsc_q_o;
  wire [LANES-1:0] fsc_tag_o;
  wire [LANES-1:0] fsc_mid_o;
  wire [2*LANES-1:0] fsc_slip_o;
  wire [2*LANES-1:0] fsc_type_o;
  wire [LANES*POS_W-1:0] fsc_pos_o;
  wire [4*LANES-1:0] fsc_desc_o;

  assign {fsc_desc_o, fsc_pos_o, fsc_type_o, fsc_slip_o, fsc_mid_o, fsc_tag_o, fsc_q_o, fsc_i_o}
      = fsc_out_pipe[OUT_LAT-2];

  // Find the first items tagged after a loss of lock or the end of a tentative frame
  wire fsc_sync_o = fsc_out_lock[OUT_LAT-2] || fsc_out_tent[OUT_LAT-2];
  assign fsc_out_fall = (fsc_lock || fsc_tentative) && !fsc_sync_o;

  // Erase the data of a frame whose header was not decided. The marks end with the lock flag, at
  // the first item tagged after the loss of lock, and the table clears them from the next clock.
  reg [LANES-1:0] fsc_erase_o;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_erase_o[l] = fsc_erase_tab[fsc_desc_o[4*l+:4]] && !fsc_out_fall
          && (fsc_type_o[2*l+:2] == PKD_TYPE_DATA);
    end
  end

  // Clear the lanes at and above the count
  reg [LANES*16-1:0] fsc_mask16;
  reg [LANES*4-1:0] fsc_mask4;
  reg [LANES*2-1:0] fsc_mask2;
  reg [LANES-1:0] fsc_mask1;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      fsc_mask1[l] = (l < fsc_cnt_o);
      fsc_mask2[2*l+:2] = {2{fsc_mask1[l]}};
      fsc_mask4[4*l+:4] = {4{fsc_mask1[l]}};
      fsc_mask16[16*l+:16] = {16{fsc_mask1[l]}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsc_t2_cnt <= {CNT_W{1'b0}};
      fsc_t2_i <= {LANES * 16{1'b0}};
      fsc_t2_q <= {LANES * 16{1'b0}};
      fsc_t2_tag <= {LANES{1'b0}};
      fsc_t2_mid <= {LANES{1'b0}};
      fsc_t2_slip <= {2 * LANES{1'b0}};
      fsc_t2_type <= {2 * LANES{1'b0}};
      fsc_t2_pos <= {16 * LANES{1'b0}};
      fsc_t2_desc <= {4 * LANES{1'b0}};
      fsc_lock <= 1'b0;
      fsc_tentative <= 1'b0;
    end else begin
      fsc_t2_cnt  <= fsc_cnt_o;
      fsc_lock    <= fsc_out_lock[OUT_LAT-2];
      fsc_tentative <= fsc_out_tent[OUT_LAT-2];
      fsc_t2_i    <= fsc_i_o & fsc_mask16;
      fsc_t2_q    <= fsc_q_o & fsc_mask16;
      fsc_t2_tag  <= (fsc_tag_o | fsc_erase_o) & fsc_mask1;
      fsc_t2_mid  <= fsc_mid_o & fsc_mask1;
      fsc_t2_slip <= fsc_slip_o & fsc_mask2;
      fsc_t2_type <= fsc_type_o & fsc_mask2;
      fsc_t2_pos  <= fsc_pos_o & fsc_mask16;
      fsc_t2_desc <= fsc_desc_o & fsc_mask4;
    end
  end

endmodule
