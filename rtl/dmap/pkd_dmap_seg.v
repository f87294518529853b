// Carrier check of the data segments

module pkd_dmap_seg (
    clk,
    rst_n,
    dmap_seg_cnt,
    dmap_seg_type,
    dmap_seg_fstart,
    dmap_seg_desc,
    dmap_seg_accept,
    dmap_seg_full,
    fsc_seg_tab,
    dmap_seg_hold,
    dmap_seg_erase
);

  parameter integer LANES = 4;

  // The shared definitions are used only in part here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer SEG_CMP_W = PKD_SEG_CNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] dmap_seg_cnt;
  input wire [PKD_TYPE_W*LANES-1:0] dmap_seg_type;
  input wire dmap_seg_fstart;
  input wire [PKD_DESC_IDX_W-1:0] dmap_seg_desc;
  input wire dmap_seg_accept;
  input wire dmap_seg_full;
  input wire [PKD_DESC_N*PKD_SEG_W-1:0] fsc_seg_tab;
  output reg dmap_seg_hold;
  output reg [LANES-1:0] dmap_seg_erase;

  integer n;

  // Read the entry of the beat's frame
  wire [PKD_SEG_W-1:0] dmap_seg_entry = fsc_seg_tab[PKD_SEG_W*dmap_seg_desc+:PKD_SEG_W];
  wire dmap_seg_wait = dmap_seg_entry[PKD_SEG_WAIT_LSB];
  wire dmap_seg_bad = dmap_seg_entry[PKD_SEG_BAD_LSB];
  wire [SEG_CMP_W-1:0] dmap_seg_judged = {1'b0, dmap_seg_entry[PKD_SEG_CNT_LSB+:PKD_SEG_CNT_W]};
  wire [SEG_CMP_W-1:0] dmap_seg_lo = {1'b0, dmap_seg_entry[PKD_SEG_LO_LSB+:PKD_SEG_CNT_W]};
  wire [SEG_CMP_W-1:0] dmap_seg_hi = {1'b0, dmap_seg_entry[PKD_SEG_HI_LSB+:PKD_SEG_CNT_W]};

  // Number the segments of the frame, one more after each pilot block
  reg [PKD_SEG_CNT_W-1:0] dmap_seg_base;
  reg dmap_seg_after_pilot;
  reg [PKD_SEG_CNT_W-1:0] dmap_seg_run;
  reg dmap_seg_prev;
  reg [PKD_SEG_CNT_W-1:0] dmap_seg_next;
  reg dmap_seg_next_prev;
  reg lane_pilot;
  reg lane_data;
  reg lane_wait;

  always @(*) begin
    dmap_seg_run   = dmap_seg_fstart ? {PKD_SEG_CNT_W{1'b0}} : dmap_seg_base;
    dmap_seg_prev  = dmap_seg_fstart ? 1'b0 : dmap_seg_after_pilot;
    dmap_seg_hold  = 1'b0;
    dmap_seg_erase = {LANES{1'b0}};
    for (n = 0; n < LANES; n = n + 1) begin
      lane_pilot = (dmap_seg_type[n*PKD_TYPE_W+:PKD_TYPE_W] == PKD_TYPE_PILOT);
      lane_data  = (dmap_seg_type[n*PKD_TYPE_W+:PKD_TYPE_W] == PKD_TYPE_DATA);
      lane_wait  = 1'b0;
      if (n < dmap_seg_cnt) begin
        if (dmap_seg_prev && !lane_pilot && (dmap_seg_run != {PKD_SEG_CNT_W{1'b1}})) begin
          dmap_seg_run = dmap_seg_run + 1'b1;
        end
        dmap_seg_prev = lane_pilot;

        // Wait until the bound after the segment is judged, then erase when either bound failed
        // A symbol still waiting when the delay buffer is full leaves erased, so that the hold
        // never stalls the chain upstream.
        if (lane_data) begin
          lane_wait = dmap_seg_wait && (dmap_seg_judged <= {1'b0, dmap_seg_run} + 1'b1);
          if (lane_wait && !dmap_seg_full) begin
            dmap_seg_hold = 1'b1;
          end
          dmap_seg_erase[n] = (lane_wait && dmap_seg_full) || (dmap_seg_bad
              && (dmap_seg_lo <= {1'b0, dmap_seg_run} + 1'b1) && ({1'b0, dmap_seg_run} <= dmap_seg_hi));
        end
      end
    end
    dmap_seg_next = dmap_seg_run;
    dmap_seg_next_prev = dmap_seg_prev;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_seg_base <= {PKD_SEG_CNT_W{1'b0}};
      dmap_seg_after_pilot <= 1'b0;
    end else if (dmap_seg_accept) begin
      dmap_seg_base <= dmap_seg_next;
      dmap_seg_after_pilot <= dmap_seg_next_prev;
    end
  end

endmodule
