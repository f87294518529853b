// LLR stream protocol checker

module pkd_axis_chk #(
    parameter integer LANES  = 4,
    parameter integer DATA_W = (LANES == 1) ? 40 : 36 * LANES,
    parameter integer USER_W = 2 * LANES + 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m_axis_llr_tvalid,
    input logic              m_axis_llr_tready,
    input logic [DATA_W-1:0] m_axis_llr_tdata,
    input logic [USER_W-1:0] m_axis_llr_tuser,
    input logic              m_axis_llr_tlast
);

  localparam integer SLOT_W = 36;
  localparam integer LLR_W = 6;
  localparam integer LLRS = 6;
  localparam integer START_BIT = 2 * LANES;
  localparam integer MODE_LSB = 2 * LANES + 1;

  wire fire = m_axis_llr_tvalid && m_axis_llr_tready;
  wire [LANES-1:0] slot_valid = m_axis_llr_tuser[LANES-1:0];
  wire [LANES-1:0] slot_erase = m_axis_llr_tuser[2*LANES-1:LANES];
  wire frame_start = m_axis_llr_tuser[START_BIT];
  wire [3:0] frame_mode = m_axis_llr_tuser[MODE_LSB+:4];

  // Slot rules per beat
  logic slots_packed;
  logic erase_in_slot;
  logic empty_clean;
  logic erased_clean;
  logic llr_symmetric;
  logic pad_clean;

  always_comb begin
    slots_packed  = slot_valid[0];
    erase_in_slot = 1'b1;
    empty_clean   = 1'b1;
    erased_clean  = 1'b1;
    llr_symmetric = 1'b1;
    for (int s = 1; s < LANES; s++) begin
      if (slot_valid[s] && !slot_valid[s-1]) slots_packed = 1'b0;
    end
    for (int s = 0; s < LANES; s++) begin
      if (slot_erase[s] && !slot_valid[s]) erase_in_slot = 1'b0;
      if (!slot_valid[s] && m_axis_llr_tdata[SLOT_W*s+:SLOT_W] != '0) empty_clean = 1'b0;
      if (slot_erase[s] && m_axis_llr_tdata[SLOT_W*s+:SLOT_W] != '0) erased_clean = 1'b0;
      for (int k = 0; k < LLRS; k++) begin
        if (m_axis_llr_tdata[SLOT_W*s+LLR_W*k+:LLR_W] == 6'b100000) llr_symmetric = 1'b0;
      end
    end
    pad_clean = 1'b1;
    for (int b = SLOT_W * LANES; b < DATA_W; b++) begin
      if (m_axis_llr_tdata[b]) pad_clean = 1'b0;
    end
  end

  // Track frame boundaries
  logic       expect_start;
  logic [3:0] mode_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_start <= 1'b1;
      mode_held    <= 4'd0;
    end else if (fire) begin
      expect_start <= m_axis_llr_tlast;
      if (frame_start) mode_held <= frame_mode;
    end
  end

  // Count clock edges spent in reset, from a known start because the count itself cannot be
  // reset. With an asynchronous reset it stepped at the fall of rst_n from a random value, which
  // could arm the check at the first edge.
  logic [1:0] reset_clocks = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_clocks != 2'd3) reset_clocks <= reset_clocks + 2'd1;
    end else begin
      reset_clocks <= 2'd0;
    end
  end

  // Valid low in reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n && reset_clocks == 2'd3 |-> !m_axis_llr_tvalid)
  else $error("axis: tvalid high during reset");

  // Known handshake and payload
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_llr_tvalid))
  else $error("axis: tvalid unknown");

  a_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> !$isunknown(
      {m_axis_llr_tdata, m_axis_llr_tuser, m_axis_llr_tlast}
  ))
  else $error("axis: payload unknown while valid");

  // Hold valid and payload until ready
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
      && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ))
  else $error("axis: beat dropped or changed while waiting");

  // Slots fill from slot 0
  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> slots_packed)
  else $error("axis: beat with an empty slot before a full one, or no symbol");

  a_erase_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> erase_in_slot)
  else $error("axis: erasure flag on an empty slot");

  a_empty_clean :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> empty_clean)
  else $error("axis: LLRs in an empty slot");

  a_erased_clean :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> erased_clean)
  else $error("axis: LLRs in an erased slot");

  a_llr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> llr_symmetric)
  else $error("axis: LLR of -32");

  a_pad_clean :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> pad_clean)
  else $error("axis: padding bits set");

  // Only the last beat of a frame is short
  a_short_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !slot_valid[LANES-1] |-> m_axis_llr_tlast)
  else $error("axis: short beat without tlast");

  // Frame start on the beat after tlast only
  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid |-> frame_start == expect_start)
  else $error("axis: frame start flag misplaced");

  a_frame_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !frame_start |-> frame_mode == mode_held)
  else $error("axis: mode changed inside a frame");

  // Coverage of the stalls the testbench must reach
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid && !m_axis_llr_tready);
  c_short_last :
  cover property (@(posedge clk) disable iff (!rst_n) fire && m_axis_llr_tlast && !slot_valid[LANES-1]);
  c_back_to_back_frames :
  cover property (@(posedge clk) disable iff (!rst_n) fire && m_axis_llr_tlast ##1 fire);

endmodule
