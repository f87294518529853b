// Loop hold of the front end by sample index

module pkd_fe_ref (
    clk,
    rst_n,
    fe_ref_valid,
    fsc_ref_hold,
    fsc_ref_grp,
    fe_ref_grp,
    fe_ref_hold
);

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IDX_W = PKD_REF_IDX_W;
  localparam integer GRP_W = PKD_REF_GRP_W;
  localparam integer SLOT_W = 5;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer KEY_W = GRP_W - SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire fe_ref_valid;
  input wire fsc_ref_hold;
  input wire [GRP_W-1:0] fsc_ref_grp;
  output reg [IDX_W-1:0] fe_ref_grp;
  output wire fe_ref_hold;

  integer n;

  // Count the groups that leave the loop stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ref_grp <= {IDX_W{1'b0}};
    end else if (fe_ref_valid) begin
      fe_ref_grp <= fe_ref_grp + 1'b1;
    end
  end

  // Register the decision of the frame unit, which sits far away on the floorplan
  reg fe_ref_in_hold;
  reg [GRP_W-1:0] fe_ref_in_grp;
  reg fe_ref_in_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ref_in_hold  <= 1'b0;
      fe_ref_in_grp   <= {GRP_W{1'b0}};
      fe_ref_in_valid <= 1'b0;
    end else begin
      fe_ref_in_hold  <= fsc_ref_hold;
      fe_ref_in_grp   <= fsc_ref_grp;
      fe_ref_in_valid <= 1'b1;
    end
  end

  // Keep one decision per group index, keyed by the index bits above the slot
  reg [SLOTS-1:0] fe_ref_slot_hold;
  reg [SLOTS-1:0] fe_ref_slot_valid;
  reg [KEY_W*SLOTS-1:0] fe_ref_slot_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ref_slot_hold  <= {SLOTS{1'b0}};
      fe_ref_slot_valid <= {SLOTS{1'b0}};
      fe_ref_slot_key   <= {(KEY_W * SLOTS) {1'b0}};
    end else if (fe_ref_in_valid) begin
      for (n = 0; n < SLOTS; n = n + 1) begin
        if (fe_ref_in_grp[SLOT_W-1:0] == n[SLOT_W-1:0]) begin
          fe_ref_slot_hold[n] <= fe_ref_in_hold;
          fe_ref_slot_valid[n] <= 1'b1;
          fe_ref_slot_key[KEY_W*n+:KEY_W] <= fe_ref_in_grp[GRP_W-1:SLOT_W];
        end
      end
    end
  end

  // Look up the group that enters the loop stage next
  wire [ GRP_W-1:0] fe_ref_next = fe_ref_grp[GRP_W-1:0] + {{(GRP_W - 1) {1'b0}}, fe_ref_valid};
  wire [SLOT_W-1:0] fe_ref_slot = fe_ref_next[SLOT_W-1:0];
  wire [ KEY_W-1:0] fe_ref_key = fe_ref_next[GRP_W-1:SLOT_W];

  assign fe_ref_hold = fe_ref_slot_valid[fe_ref_slot] && fe_ref_slot_hold[fe_ref_slot] &&
      (fe_ref_slot_key[KEY_W*fe_ref_slot+:KEY_W] == fe_ref_key);

endmodule
