// Window tile fetch and row port

module pkd_seq_tile (
    clk,
    rst_n,
    seq_clr,
    geo_segw,
    geo_nseg,
    geo_k4,
    geo_lead_seg,
    geo_lead_off,
    seq_ps_valid,
    seq_ps_slot,
    seq_ps_wcnt,
    seq_ps_idx,
    seq_ps_take,
    seq_tile_armed,
    seq_pass_done,
    seq_pass_done_idx,
    seq_rd_en,
    seq_rd_addr,
    seq_rd_data,
    mxe_act_rd_en,
    mxe_act_rd_hid,
    mxe_act_rd_row,
    seq_act_rd_data,
    seq_tile_busy
);

  parameter integer COLS = 16;
  parameter integer BANK_WORDS = 256;
  // Banks 2k and 2k + 1 share a RAM, so a group is read in two halves, even banks first
  parameter integer PAIRED = 0;

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer GROUPS = (COLS + 3) / 4;
  localparam integer GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer REL_DLY = 5;
  localparam [5:0] COLS_W = COLS[5:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] geo_k4;
  input wire [4:0] geo_lead_seg;
  input wire [4:0] geo_lead_off;

  input wire seq_ps_valid;
  input wire [SLOT_W-1:0] seq_ps_slot;
  input wire [4:0] seq_ps_wcnt;
  input wire [1:0] seq_ps_idx;
  output wire seq_ps_take;

  output reg seq_tile_armed;
  output wire seq_pass_done;
  output wire [1:0] seq_pass_done_idx;

  output reg [3:0] seq_rd_en;
  output reg [4*BANK_AW-1:0] seq_rd_addr;
  input wire [4*64-1:0] seq_rd_data;

  input wire mxe_act_rd_en;
  input wire mxe_act_rd_hid;
  // Only the row inside a tile selects the tile row
  // verilator lint_off UNUSEDSIGNAL
  input wire [5:0] mxe_act_rd_row;
  // verilator lint_on UNUSEDSIGNAL
  output reg [16*COLS-1:0] seq_act_rd_data;
  output wire seq_tile_busy;

  // Fetch position inside the current job
  reg seq_job_act;
  reg [SLOT_W-1:0] seq_job_slot;
  reg [4:0] seq_job_wcnt;
  reg [1:0] seq_job_idx;
  reg [4:0] seq_tile;
  reg [GRP_W-1:0] seq_grp;
  reg signed [5:0] seq_seg_ofs;
  reg [4:0] seq_word_ofs;
  reg [2:0] seq_ftile;
  reg [2:0] seq_cstart;
  reg [GRP_W-1:0] seq_grp_last;
  reg seq_half;
  wire [2:0] seq_ahead = seq_ftile - seq_cstart;
  wire seq_go = seq_job_act && (seq_ahead < 3'd2);
  wire seq_adv = seq_go && ((PAIRED == 0) || seq_half);
  wire seq_tile_end = (seq_grp == seq_grp_last);
  wire seq_job_end = seq_tile_end && (seq_tile == geo_k4 - 5'd1);
  wire seq_load_first = !seq_job_act && seq_ps_valid;
  wire seq_load_next = seq_adv && seq_job_end && seq_ps_valid;
  wire [4:0] seq_load_wcnt = seq_ps_wcnt;

  // Take the next pass when it is loaded
  assign seq_ps_take = seq_load_first || seq_load_next;

  // Last group of a batch of n windows
  function [GRP_W-1:0] last_group;
    input [4:0] wcnt;
    // Only the group index bits are kept
    // verilator lint_off UNUSEDSIGNAL
    reg [4:0] groups;
    // verilator lint_on UNUSEDSIGNAL
    begin
      groups = (wcnt + 5'd3) >> 2;
      last_group = (GROUPS == 1) ? {GRP_W{1'b0}} : groups[GRP_W-1:0] - 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_job_act <= 1'b0;
      seq_job_slot <= {SLOT_W{1'b0}};
      seq_job_wcnt <= 5'd0;
      seq_job_idx <= 2'd0;
      seq_grp_last <= {GRP_W{1'b0}};
      seq_tile <= 5'd0;
      seq_grp <= {GRP_W{1'b0}};
      seq_seg_ofs <= 6'sd0;
      seq_word_ofs <= 5'd0;
      seq_ftile <= 3'd0;
      seq_half <= 1'b0;
      seq_tile_armed <= 1'b0;
    end else if (seq_clr) begin
      seq_job_act <= 1'b0;
      seq_tile <= 5'd0;
      seq_grp <= {GRP_W{1'b0}};
      seq_seg_ofs <= 6'sd0;
      seq_word_ofs <= 5'd0;
      seq_ftile <= 3'd0;
      seq_half <= 1'b0;
      seq_tile_armed <= 1'b0;
    end else begin
      seq_tile_armed <= seq_adv && seq_tile_end && (seq_tile == 5'd0);
      if (seq_go && (PAIRED != 0)) begin
        seq_half <= !seq_half;
      end
      if (seq_adv && !seq_tile_end) begin
        seq_grp <= seq_grp + 1'b1;
      end else if (seq_adv) begin
        seq_grp   <= {GRP_W{1'b0}};
        seq_ftile <= seq_ftile + 3'd1;
        seq_tile  <= seq_tile + 5'd1;
        if (seq_word_ofs == geo_segw - 5'd1) begin
          seq_word_ofs <= 5'd0;
          seq_seg_ofs  <= seq_seg_ofs + 6'sd1;
        end else begin
          seq_word_ofs <= seq_word_ofs + 5'd1;
        end
        if (seq_job_end) begin
          seq_job_act <= 1'b0;
        end
      end
      if (seq_load_first || seq_load_next) begin
        seq_job_act <= 1'b1;
        seq_job_slot <= seq_ps_slot;
        seq_job_wcnt <= seq_load_wcnt;
        seq_job_idx <= seq_ps_idx;
        seq_grp_last <= last_group(seq_load_wcnt);
        seq_tile <= 5'd0;
        seq_grp <= {GRP_W{1'b0}};
        seq_seg_ofs <= -$signed({1'b0, geo_lead_seg});
        seq_word_ofs <= geo_lead_off;
        seq_half <= 1'b0;
      end
    end
  end

  // Stage f1, the ring slot of window 4j of the group
  reg seq_f1;
  reg [SLOT_W-1:0] seq_g0_f1;
  reg [GRP_W-1:0] seq_grp_f1;
  reg [4:0] seq_word_f1;
  reg [4:0] seq_wcnt_f1;
  reg seq_entry_f1;
  reg seq_half_f1;
  reg signed [SLOT_W+2:0] g0_sum;
  // The wrapped slot is below the ring size
  // verilator lint_off UNUSEDSIGNAL
  reg signed [SLOT_W+2:0] g0_wrap;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    g0_sum = $signed({3'b000, seq_job_slot}) + $signed({{(SLOT_W - GRP_W) {1'b0}}, seq_grp, 2'b00})
        + {{(SLOT_W - 3) {seq_seg_ofs[5]}}, seq_seg_ofs};
    if (g0_sum < 0) begin
      g0_wrap = g0_sum + $signed({2'b00, geo_nseg});
    end else if (g0_sum >= $signed({2'b00, geo_nseg})) begin
      g0_wrap = g0_sum - $signed({2'b00, geo_nseg});
    end else begin
      g0_wrap = g0_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_f1 <= 1'b0;
    end else begin
      seq_f1 <= seq_go && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_g0_f1 <= g0_wrap[SLOT_W-1:0];
    seq_grp_f1 <= seq_grp;
    seq_word_f1 <= seq_word_ofs;
    seq_wcnt_f1 <= seq_job_wcnt;
    seq_entry_f1 <= seq_ftile[0];
    seq_half_f1 <= seq_half;
  end

  // Stage f2, the bank slot of every bank
  reg seq_f2;
  reg [4*(SLOT_W-2)-1:0] seq_bslot_f2;
  reg [4:0] seq_word_f2;
  reg [1:0] seq_g0_f2;
  reg [GRP_W-1:0] seq_grp_f2;
  reg [4:0] seq_wcnt_f2;
  reg seq_entry_f2;
  reg seq_half_f2;
  reg [SLOT_W:0] bank_g;
  // The bank comes from the slot order and the slot is below the ring size
  // verilator lint_off UNUSEDSIGNAL
  reg [SLOT_W:0] bank_w;
  // verilator lint_on UNUSEDSIGNAL
  reg [4*(SLOT_W-2)-1:0] bslot_next;
  integer bank;

  always @(*) begin
    bslot_next = {4 * (SLOT_W - 2) {1'b0}};
    for (bank = 0; bank < 4; bank = bank + 1) begin
      bank_g = {1'b0, seq_g0_f1} + {{(SLOT_W - 1) {1'b0}}, bank[1:0] - seq_g0_f1[1:0]};
      bank_w = (bank_g >= geo_nseg) ? bank_g - geo_nseg : bank_g;
      bslot_next[(SLOT_W-2)*bank+:SLOT_W-2] = bank_w[SLOT_W-1:2];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_f2 <= 1'b0;
    end else begin
      seq_f2 <= seq_f1 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_bslot_f2 <= bslot_next;
    seq_word_f2 <= seq_word_f1;
    seq_g0_f2 <= seq_g0_f1[1:0];
    seq_grp_f2 <= seq_grp_f1;
    seq_wcnt_f2 <= seq_wcnt_f1;
    seq_entry_f2 <= seq_entry_f1;
    seq_half_f2 <= seq_half_f1;
  end

  // Stage f3, bank word addresses into the RAMs
  reg [GRP_W-1:0] seq_grp_f3;
  reg [1:0] seq_g0_f3;
  reg [4:0] seq_wcnt_f3;
  reg seq_entry_f3;
  reg seq_half_f3;
  reg seq_f3;
  // A segment base lies inside its bank
  // verilator lint_off UNUSEDSIGNAL
  reg [BANK_AW+4:0] bank_base;
  // verilator lint_on UNUSEDSIGNAL
  reg [4*BANK_AW-1:0] addr_next;

  always @(*) begin
    addr_next = {4 * BANK_AW{1'b0}};
    for (bank = 0; bank < 4; bank = bank + 1) begin
      bank_base = seq_bslot_f2[(SLOT_W-2)*bank+:SLOT_W-2] * geo_segw;
      addr_next[BANK_AW*bank+:BANK_AW] = bank_base[BANK_AW-1:0] +
          {{(BANK_AW - 5) {1'b0}}, seq_word_f2};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rd_en <= 4'd0;
      seq_f3 <= 1'b0;
    end else begin
      for (bank = 0; bank < 4; bank = bank + 1) begin
        seq_rd_en[bank] <= seq_f2 && !seq_clr && ((PAIRED == 0) || (bank[0] == seq_half_f2));
      end
      seq_f3 <= seq_f2 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_rd_addr <= addr_next;
    seq_grp_f3 <= seq_grp_f2;
    seq_g0_f3 <= seq_g0_f2;
    seq_wcnt_f3 <= seq_wcnt_f2;
    seq_entry_f3 <= seq_entry_f2;
    seq_half_f3 <= seq_half_f2;
  end

  // Stage f4, RAM data returns
  reg seq_f4;
  reg [GRP_W-1:0] seq_grp_f4;
  reg [1:0] seq_g0_f4;
  reg [4:0] seq_wcnt_f4;
  reg seq_entry_f4;
  reg seq_half_f4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_f4 <= 1'b0;
    end else begin
      seq_f4 <= seq_f3 && !seq_clr;
    end
  end

  always @(posedge clk) begin
    seq_grp_f4 <= seq_grp_f3;
    seq_g0_f4 <= seq_g0_f3;
    seq_wcnt_f4 <= seq_wcnt_f3;
    seq_entry_f4 <= seq_entry_f3;
    seq_half_f4 <= seq_half_f3;
  end

  // Write the words into the tile, window 4j + i from bank g0 + i
  reg [16*COLS-1:0] seq_tile_row[0:7];
  reg [1:0] lane_bank;
  reg [3:0] lane_bank_f4;
  reg [4*64-1:0] lane_word;
  reg [4*6-1:0] lane_col;
  integer lane;
  integer row;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_bank = seq_g0_f4 + lane[1:0];
      lane_bank_f4[lane] = lane_bank[0];
      lane_word[64*lane+:64] = seq_rd_data[64*lane_bank+:64];
      lane_col[6*lane+:6] = {{(4 - GRP_W) {1'b0}}, seq_grp_f4, 2'b00} + lane[5:0];
    end
  end

  always @(posedge clk) begin
    if (seq_f4) begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if ((lane_col[6*lane+:6] < COLS_W) && ((PAIRED == 0) || (lane_bank_f4[lane] == seq_half_f4))) begin
          for (row = 0; row < 4; row = row + 1) begin
            seq_tile_row[{
              seq_entry_f4, row[1:0]
            }][16*lane_col[6*lane+:6]+:16] <= (lane_col[6*lane+:6] < {1'b0, seq_wcnt_f4}) ?
                lane_word[64*lane+16*row+:16] : 16'd0;
          end
        end
      end
    end
  end

  // Row port, two clocks from the request
  wire seq_req = mxe_act_rd_en && !mxe_act_rd_hid;
  reg seq_cur_entry;
  reg seq_req_s1;
  reg [2:0] seq_idx_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cstart <= 3'd0;
      seq_cur_entry <= 1'b0;
      seq_req_s1 <= 1'b0;
      seq_idx_s1 <= 3'd0;
    end else if (seq_clr) begin
      seq_cstart <= 3'd0;
      seq_cur_entry <= 1'b0;
      seq_req_s1 <= 1'b0;
      seq_idx_s1 <= 3'd0;
    end else begin
      seq_req_s1 <= seq_req;
      if (seq_req && (mxe_act_rd_row[1:0] == 2'd0)) begin
        seq_cstart <= seq_cstart + 3'd1;
        seq_cur_entry <= seq_cstart[0];
        seq_idx_s1 <= {seq_cstart[0], 2'd0};
      end else if (seq_req) begin
        seq_idx_s1 <= {seq_cur_entry, mxe_act_rd_row[1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (seq_req_s1) begin
      seq_act_rd_data <= seq_tile_row[seq_idx_s1];
    end
  end

  // Report each pass once its reads have returned
  reg [  REL_DLY-1:0] seq_rel_pipe;
  reg [2*REL_DLY-1:0] seq_rel_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rel_pipe <= {REL_DLY{1'b0}};
      seq_rel_idx  <= {2 * REL_DLY{1'b0}};
    end else if (seq_clr) begin
      seq_rel_pipe <= {REL_DLY{1'b0}};
      seq_rel_idx  <= {2 * REL_DLY{1'b0}};
    end else begin
      seq_rel_pipe <= {seq_rel_pipe[REL_DLY-2:0], seq_adv && seq_job_end};
      seq_rel_idx  <= {seq_rel_idx[2*REL_DLY-3:0], seq_job_idx};
    end
  end

  assign seq_pass_done = seq_rel_pipe[REL_DLY-1];
  assign seq_pass_done_idx = seq_rel_idx[2*REL_DLY-2+:2];

  assign seq_tile_busy = seq_job_act || seq_f1 || seq_f2 || seq_f3 || seq_f4 || (|seq_rel_pipe);

endmodule
