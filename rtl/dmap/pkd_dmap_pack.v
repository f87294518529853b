// Demapper beat packer and output queue

module pkd_dmap_pack (
    clk,
    rst_n,
    dmap_valid_s14,
    dmap_data_s14,
    dmap_erase_s14,
    dmap_llr_s14,
    dmap_fstart_s14,
    dmap_flast_s14,
    dmap_mode_s14,
    dmap_page_s14,
    dmap_accept,
    dmap_accept_last,
    dmap_eq_ready,
    m_axis_llr_tvalid,
    m_axis_llr_tready,
    m_axis_llr_tdata,
    m_axis_llr_tuser,
    m_axis_llr_tlast,
    dmap_frame_done,
    dmap_frame_page,
    dmap_evt_erased,
    dmap_evt_frames
);

  parameter integer LANES = 4;
  parameter integer DEPTH = 24;

  `include "pkd_defs.vh"

  localparam integer TDATA_W = 8 * ((PKD_SLOT_W * LANES + 7) / 8);
  localparam integer TUSER_W = 2 * LANES + 1 + PKD_MODE_W;
  localparam integer ENTRY_W = TDATA_W + TUSER_W + 2;
  localparam integer ITEM_W = PKD_SLOT_W + 1;
  localparam integer NUM_W = $clog2(2 * LANES + 1);
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LEVEL_W = $clog2(DEPTH + 1) + 1;
  localparam integer LEVEL_MAX = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire dmap_valid_s14;
  input wire [LANES-1:0] dmap_data_s14;
  input wire [LANES-1:0] dmap_erase_s14;
  input wire [PKD_SLOT_W*LANES-1:0] dmap_llr_s14;
  input wire dmap_fstart_s14;
  input wire dmap_flast_s14;
  input wire [PKD_MODE_W-1:0] dmap_mode_s14;
  input wire dmap_page_s14;
  input wire dmap_accept;
  input wire dmap_accept_last;
  output wire dmap_eq_ready;
  output wire m_axis_llr_tvalid;
  input wire m_axis_llr_tready;
  output wire [TDATA_W-1:0] m_axis_llr_tdata;
  output wire [TUSER_W-1:0] m_axis_llr_tuser;
  output wire m_axis_llr_tlast;
  output wire dmap_frame_done;
  output wire dmap_frame_page;
  output wire [PKD_EVT_W-1:0] dmap_evt_erased;
  output wire [PKD_EVT_W-1:0] dmap_evt_frames;

  integer i;
  integer j;

  // Items held back from the frame's last completed beat
  reg [ITEM_W-1:0] dmap_hold[0:LANES-1];
  reg [NUM_W-1:0] dmap_held;
  reg dmap_first_pend;

  // Merge the held items with the data items of the beat, in order
  reg [ITEM_W-1:0] dmap_merge[0:2*LANES-1];
  reg [NUM_W-1:0] dmap_rank[0:LANES-1];
  reg [NUM_W-1:0] dmap_new;
  always @(*) begin
    dmap_new = {NUM_W{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      dmap_rank[j] = dmap_held + dmap_new;
      if (dmap_data_s14[j]) begin
        dmap_new = dmap_new + 1'b1;
      end
    end
    for (i = 0; i < 2 * LANES; i = i + 1) begin
      dmap_merge[i] = {ITEM_W{1'b0}};
      if (i < dmap_held) begin
        dmap_merge[i] = dmap_hold[(i<LANES)?i : 0];
      end
      for (j = 0; j < LANES; j = j + 1) begin
        if (dmap_data_s14[j] && (dmap_rank[j] == i[NUM_W-1:0])) begin
          dmap_merge[i] = {dmap_erase_s14[j], dmap_llr_s14[j*PKD_SLOT_W+:PKD_SLOT_W]};
        end
      end
    end
  end

  wire [NUM_W-1:0] dmap_total = dmap_held + dmap_new;
  wire [NUM_W-1:0] dmap_over = dmap_total - LANES[NUM_W-1:0];
  wire dmap_spill = (dmap_total > LANES[NUM_W-1:0]);
  wire dmap_first_eff = dmap_first_pend || dmap_fstart_s14;

  // Decide the beats written in this clock
  wire dmap_write_a = dmap_valid_s14 && (dmap_spill || (dmap_flast_s14 && dmap_total != {NUM_W{1'b0}}));
  wire dmap_write_b = dmap_valid_s14 && dmap_flast_s14 && dmap_spill;
  wire dmap_last_a = dmap_flast_s14 && !dmap_spill;
  wire [NUM_W-1:0] dmap_count_a = dmap_spill ? LANES[NUM_W-1:0] : dmap_total;

  // Build the two candidate beats
  reg [TDATA_W-1:0] dmap_data_a;
  reg [TDATA_W-1:0] dmap_data_b;
  reg [LANES-1:0] dmap_valid_a;
  reg [LANES-1:0] dmap_valid_b;
  reg [LANES-1:0] dmap_erase_a;
  reg [LANES-1:0] dmap_erase_b;
  always @(*) begin
    dmap_data_a = {TDATA_W{1'b0}};
    dmap_data_b = {TDATA_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      dmap_data_a[i*PKD_SLOT_W+:PKD_SLOT_W] = dmap_merge[i][PKD_SLOT_W-1:0];
      dmap_data_b[i*PKD_SLOT_W+:PKD_SLOT_W] = dmap_merge[LANES+i][PKD_SLOT_W-1:0];
      dmap_erase_a[i] = dmap_merge[i][PKD_SLOT_W];
      dmap_erase_b[i] = dmap_merge[LANES+i][PKD_SLOT_W];
      dmap_valid_a[i] = (i < dmap_count_a);
      dmap_valid_b[i] = (i < dmap_over);
    end
  end

  wire [ENTRY_W-1:0] dmap_entry_a = {
    dmap_page_s14,
    dmap_last_a,
    dmap_mode_s14,
    dmap_first_eff,
    dmap_erase_a,
    dmap_valid_a,
    dmap_data_a
  };
  wire [ENTRY_W-1:0] dmap_entry_b = {
    dmap_page_s14, 1'b1, dmap_mode_s14, 1'b0, dmap_erase_b, dmap_valid_b, dmap_data_b
  };

  // Keep the remainder, or the whole beat while its frame may still end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_held       <= {NUM_W{1'b0}};
      dmap_first_pend <= 1'b0;
    end else if (dmap_valid_s14) begin
      if (dmap_flast_s14) begin
        dmap_held <= {NUM_W{1'b0}};
      end else if (dmap_spill) begin
        dmap_held <= dmap_over;
      end else begin
        dmap_held <= dmap_total;
      end
      dmap_first_pend <= dmap_write_a ? 1'b0 : dmap_first_eff;
    end
  end

  always @(posedge clk) begin
    if (dmap_valid_s14) begin
      for (i = 0; i < LANES; i = i + 1) begin
        dmap_hold[i] <= dmap_spill ? dmap_merge[LANES+i] : dmap_merge[i];
      end
    end
  end

  // Output queue, written with up to two beats per clock
  reg [ENTRY_W-1:0] dmap_queue[0:DEPTH-1];
  reg [PTR_W-1:0] dmap_wr_ptr;
  reg [PTR_W-1:0] dmap_rd_ptr;
  reg [LEVEL_W-1:0] dmap_level;
  reg dmap_out_valid;
  reg [ENTRY_W-1:0] dmap_out;
  reg [LEVEL_W-1:0] dmap_flight;
  reg [LEVEL_W-1:0] dmap_flight_last;
  reg dmap_ready;

  function [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = (ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  wire [PTR_W-1:0] dmap_wr_ptr_b = ptr_next(dmap_wr_ptr);
  wire dmap_load = (!dmap_out_valid || m_axis_llr_tready) && (dmap_level != {LEVEL_W{1'b0}});
  wire [1:0] dmap_writes = {1'b0, dmap_write_a} + {1'b0, dmap_write_b};
  wire [LEVEL_W-1:0] dmap_level_next = dmap_level + {{(LEVEL_W - 2) {1'b0}}, dmap_writes} -
      {{(LEVEL_W - 1) {1'b0}}, dmap_load};
  wire [LEVEL_W-1:0] dmap_flight_next = dmap_flight + {{(LEVEL_W - 1) {1'b0}}, dmap_accept} -
      {{(LEVEL_W - 1) {1'b0}}, dmap_valid_s14};
  wire [LEVEL_W-1:0] dmap_flight_last_next = dmap_flight_last +
      {{(LEVEL_W - 1) {1'b0}}, dmap_accept_last} -
      {{(LEVEL_W - 1) {1'b0}}, dmap_valid_s14 && dmap_flast_s14};

  // Reserve room for every beat in flight, two for a beat that ends a frame
  wire [LEVEL_W+1:0] dmap_claim = {2'b00, dmap_level_next} + {2'b00, dmap_flight_next} +
      {2'b00, dmap_flight_last_next} + 2;

  always @(posedge clk) begin
    if (dmap_write_a) begin
      dmap_queue[dmap_wr_ptr] <= dmap_entry_a;
    end
    if (dmap_write_b) begin
      dmap_queue[dmap_wr_ptr_b] <= dmap_entry_b;
    end
  end

  // Reset the output beat, because it drives tlast and tuser
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_out <= {ENTRY_W{1'b0}};
    end else if (dmap_load) begin
      dmap_out <= dmap_queue[dmap_rd_ptr];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_wr_ptr      <= {PTR_W{1'b0}};
      dmap_rd_ptr      <= {PTR_W{1'b0}};
      dmap_level       <= {LEVEL_W{1'b0}};
      dmap_out_valid   <= 1'b0;
      dmap_flight      <= {LEVEL_W{1'b0}};
      dmap_flight_last <= {LEVEL_W{1'b0}};
      dmap_ready       <= 1'b0;
    end else begin
      if (dmap_write_b) begin
        dmap_wr_ptr <= ptr_next(dmap_wr_ptr_b);
      end else if (dmap_write_a) begin
        dmap_wr_ptr <= dmap_wr_ptr_b;
      end
      if (dmap_load) begin
        dmap_rd_ptr    <= ptr_next(dmap_rd_ptr);
        dmap_out_valid <= 1'b1;
      end else if (m_axis_llr_tready) begin
        dmap_out_valid <= 1'b0;
      end
      dmap_level       <= dmap_level_next;
      dmap_flight      <= dmap_flight_next;
      dmap_flight_last <= dmap_flight_last_next;
      dmap_ready       <= (dmap_claim <= LEVEL_MAX[LEVEL_W+1:0]);
    end
  end

  // Report accepted beats one clock later
  wire dmap_fire = dmap_out_valid && m_axis_llr_tready;
  wire dmap_out_last = dmap_out[ENTRY_W-2];
  reg dmap_done_r;
  reg dmap_page_r;
  reg [PKD_EVT_W-1:0] dmap_erased_r;
  reg [PKD_EVT_W-1:0] dmap_erased_cnt;
  always @(*) begin
    dmap_erased_cnt = {PKD_EVT_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (dmap_out[TDATA_W+i] && dmap_out[TDATA_W+LANES+i]) begin
        dmap_erased_cnt = dmap_erased_cnt + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_done_r   <= 1'b0;
      dmap_page_r   <= 1'b0;
      dmap_erased_r <= {PKD_EVT_W{1'b0}};
    end else begin
      dmap_done_r   <= dmap_fire && dmap_out_last;
      dmap_page_r   <= dmap_fire ? dmap_out[ENTRY_W-1] : dmap_page_r;
      dmap_erased_r <= dmap_fire ? dmap_erased_cnt : {PKD_EVT_W{1'b0}};
    end
  end

  assign dmap_eq_ready     = dmap_ready;
  assign m_axis_llr_tvalid = dmap_out_valid;
  assign m_axis_llr_tdata  = dmap_out[TDATA_W-1:0];
  assign m_axis_llr_tuser  = dmap_out[TDATA_W+:TUSER_W];
  assign m_axis_llr_tlast  = dmap_out_last;
  assign dmap_frame_done   = dmap_done_r;
  assign dmap_frame_page   = dmap_page_r;
  assign dmap_evt_erased   = dmap_erased_r;
  assign dmap_evt_frames   = {{(PKD_EVT_W - 1) {1'b0}}, dmap_done_r};

endmodule
