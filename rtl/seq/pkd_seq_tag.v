// Symbol tag queue

module pkd_seq_tag (
    clk,
    rst_n,
    seq_clr,
    geo_step,
    seq_rec_valid,
    seq_rec_data,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_tb_ready,
    seq_kill_en,
    seq_kill_from,
    seq_tag_cnt,
    seq_tag_erase,
    seq_tag_type,
    seq_tag_desc,
    seq_tag_bank,
    seq_tag_fstart,
    seq_tag_flast,
    pp_tag_pop,
    seq_evt_erased,
    seq_rec_ovf,
    seq_tag_busy
);

  parameter integer LANES = 4;
  parameter integer REC_DEPTH = 1024;
  parameter integer IDX_W = 16;

  `include "pkd_defs.vh"

  localparam integer CNT_W = (LANES > 1) ? $clog2(LANES + 1) : 1;
  localparam integer REC_W = 103;
  localparam integer REC_AW = $clog2(REC_DEPTH);
  localparam integer OQ_N = 16;
  localparam integer OQ_AW = 4;
  localparam integer ENT_W = 10;
  localparam integer R_TYPES = 0;
  localparam integer R_ERASE = 64;
  localparam integer R_BAD = 96;
  localparam integer R_DESC = 97;
  localparam integer R_FS = 101;
  localparam integer R_FL = 102;
  localparam [OQ_AW:0] OQ_LANES = LANES[OQ_AW:0];
  localparam [5:0] SYM_LANES = LANES[5:0];
  localparam [CNT_W:0] CNT_LANES = LANES[CNT_W:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;
  input wire [5:0] geo_step;

  input wire seq_rec_valid;
  input wire [REC_W-1:0] seq_rec_data;

  input wire seq_tb_push;
  input wire [4:0] seq_tb_wcnt;
  input wire [15:0] seq_tb_bank;
  input wire [15:0] seq_tb_ok;
  output wire seq_tb_ready;

  input wire seq_kill_en;
  input wire [IDX_W-1:0] seq_kill_from;

  output wire [CNT_W-1:0] seq_tag_cnt;
  output reg [LANES-1:0] seq_tag_erase;
  output reg [PKD_TYPE_W*LANES-1:0] seq_tag_type;
  output reg [PKD_DESC_IDX_W*LANES-1:0] seq_tag_desc;
  output reg [LANES-1:0] seq_tag_bank;
  output reg [LANES-1:0] seq_tag_fstart;
  output reg [LANES-1:0] seq_tag_flast;
  input wire [CNT_W-1:0] pp_tag_pop;

  output reg [2:0] seq_evt_erased;
  output wire seq_rec_ovf;
  output wire seq_tag_busy;

  // Window records in the order the windows leave
  // Runs of equal records share one queue entry. The erasure bits of a window with a dropped segment
  // are never read, so they are cleared, and such windows differ only where their symbol types do.
  localparam integer RUN_W = 10;

  wire [REC_W-1:0] rec_push_data = seq_rec_data[R_BAD] ?
      {seq_rec_data[REC_W-1:R_ERASE+32], 32'd0, seq_rec_data[R_ERASE-1:0]} : seq_rec_data;
  wire seq_rec_head_valid;
  wire [REC_W-1:0] seq_rec_head;
  reg [REC_W-1:0] seq_rec_rdata;
  reg seq_rec_fetch;
  reg [1:0] seq_hold_n;
  wire [2:0] seq_hold_want = {1'b0, seq_hold_n} + {2'd0, seq_rec_fetch};
  wire seq_rec_rd_en = seq_rec_head_valid && (seq_hold_want < 3'd2);
  // The entry count is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [REC_AW:0] seq_rec_cnt;
  // verilator lint_on UNUSEDSIGNAL
  wire seq_rec_busy;

  pkd_seq_rlq #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH),
      .RUN_W(RUN_W)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_clr       (seq_clr),
      .rlq_push      (seq_rec_valid),
      .rlq_push_data (rec_push_data),
      .rlq_head_valid(seq_rec_head_valid),
      .rlq_head_data (seq_rec_head),
      .rlq_take      (seq_rec_rd_en),
      .rlq_entries   (seq_rec_cnt),
      .rlq_ovf       (seq_rec_ovf),
      .rlq_busy      (seq_rec_busy)
  );

  // Hold the taken record for one clock, as a RAM read would
  always @(posedge clk) begin
    if (seq_rec_rd_en) begin
      seq_rec_rdata <= seq_rec_head;
    end
  end

  // Batch banks, one entry per batch
  reg [4:0] seq_tb_wcnt_q[0:3];
  reg [15:0] seq_tb_bank_q[0:3];
  reg [15:0] seq_tb_ok_q[0:3];
  reg [3:0] seq_bidx;
  reg [2:0] seq_tb_wr;
  reg [2:0] seq_tb_rd;
  wire [2:0] seq_tb_cnt = seq_tb_wr - seq_tb_rd;
  assign seq_tb_ready = (seq_tb_cnt < 3'd3);

  // Held records, the current window first
  reg [REC_W-1:0] seq_hold0;
  reg [REC_W-1:0] seq_hold1;
  reg [4:0] seq_sym;
  reg [4:0] seq_brem;
  reg [IDX_W-1:0] seq_win;
  reg [OQ_AW:0] seq_oq_cnt;
  wire [OQ_AW:0] seq_oq_space = OQ_N[OQ_AW:0] - seq_oq_cnt;
  wire seq_tb_any = (seq_tb_cnt != 3'd0);
  wire [1:0] seq_tb_head = seq_tb_rd[1:0];
  wire [IDX_W-1:0] seq_kill_dist = seq_win - seq_kill_from;
  wire seq_kill_now = seq_kill_en && !seq_kill_dist[IDX_W-1];
  wire seq_emit = (seq_hold_n != 2'd0) && seq_tb_any && (seq_oq_space >= OQ_LANES);
  wire [5:0] seq_left = geo_step - {1'b0, seq_sym};
  wire seq_win_end = seq_emit && (seq_left <= SYM_LANES);

  // Decide the discard of a window at its first entry and keep it to its last. A loss of lock in the
  // middle of a window would otherwise erase only its later symbols, and the window is computed
  // either way.
  reg seq_win_killed;
  wire seq_killed = (seq_sym == 5'd0) ? seq_kill_now : seq_win_killed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_win_killed <= 1'b0;
    end else if (seq_clr) begin
      seq_win_killed <= 1'b0;
    end else if (seq_emit) begin
      seq_win_killed <= seq_killed;
    end
  end

  // Bank of the current window
  wire [15:0] head_bank = seq_tb_bank_q[seq_tb_head];
  wire [15:0] head_ok = seq_tb_ok_q[seq_tb_head];
  wire win_bank = head_bank[seq_bidx];
  wire win_ok = head_ok[seq_bidx];

  // Entries of this clock
  wire [31:0] hold_erase = seq_hold0[R_ERASE+:32];
  wire [63:0] hold_types = seq_hold0[R_TYPES+:64];
  reg [ENT_W*LANES-1:0] emit_ent;
  reg [CNT_W:0] emit_n;
  reg [2:0] emit_erased;
  reg [5:0] emit_sym;
  reg emit_erase;
  integer lane;

  always @(*) begin
    emit_ent = {ENT_W * LANES{1'b0}};
    emit_n = {(CNT_W + 1) {1'b0}};
    emit_erased = 3'd0;
    emit_sym = 6'd0;
    emit_erase = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      emit_sym = {1'b0, seq_sym} + lane[5:0];
      if (seq_emit && (emit_sym < geo_step)) begin
        emit_erase = seq_hold0[R_BAD] || hold_erase[emit_sym[4:0]] || seq_killed || !win_ok;
        emit_ent[ENT_W*lane+0] = emit_erase;
        emit_ent[ENT_W*lane+1+:2] = hold_types[{emit_sym[4:0], 1'b0}+:2];
        emit_ent[ENT_W*lane+3+:4] = seq_hold0[R_DESC+:4];
        emit_ent[ENT_W*lane+7] = win_bank;
        emit_ent[ENT_W*lane+8] = seq_hold0[R_FS] && (emit_sym == 6'd0);
        emit_ent[ENT_W*lane+9] = seq_hold0[R_FL] && (emit_sym == geo_step - 6'd1);
        emit_n = emit_n + 1'b1;
        emit_erased = emit_erased + {2'd0, emit_erase};
      end
    end
  end

  // Walk the windows and their batches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rec_fetch <= 1'b0;
      seq_hold_n <= 2'd0;
      seq_sym <= 5'd0;
      seq_brem <= 5'd0;
      seq_win <= {IDX_W{1'b0}};
      seq_tb_wr <= 3'd0;
      seq_tb_rd <= 3'd0;
      seq_bidx <= 4'd0;
      seq_evt_erased <= 3'd0;
    end else if (seq_clr) begin
      seq_rec_fetch <= 1'b0;
      seq_hold_n <= 2'd0;
      seq_sym <= 5'd0;
      seq_brem <= 5'd0;
      seq_win <= {IDX_W{1'b0}};
      seq_tb_wr <= 3'd0;
      seq_tb_rd <= 3'd0;
      seq_bidx <= 4'd0;
      seq_evt_erased <= 3'd0;
    end else begin
      seq_evt_erased <= emit_erased;
      seq_rec_fetch <= seq_rec_rd_en;
      seq_hold_n <= seq_hold_n + {1'b0, seq_rec_fetch} - {1'b0, seq_win_end};

      // Batch entries
      if (seq_tb_push) begin
        seq_tb_wr <= seq_tb_wr + 3'd1;
      end

      // Symbols of the current window
      if (seq_win_end) begin
        seq_sym  <= 5'd0;
        seq_win  <= seq_win + 1'b1;
        seq_bidx <= seq_bidx + 4'd1;
        if (seq_brem == 5'd1) begin
          seq_brem  <= 5'd0;
          seq_tb_rd <= seq_tb_rd + 3'd1;
          seq_bidx  <= 4'd0;
        end else if (seq_brem == 5'd0) begin
          seq_brem <= seq_tb_wcnt_q[seq_tb_head] - 5'd1;
          if (seq_tb_wcnt_q[seq_tb_head] == 5'd1) begin
            seq_tb_rd <= seq_tb_rd + 3'd1;
            seq_bidx  <= 4'd0;
          end
        end else begin
          seq_brem <= seq_brem - 5'd1;
        end
      end else if (seq_emit) begin
        seq_sym <= seq_sym + SYM_LANES[4:0];
      end
    end
  end

  // Record data path
  always @(posedge clk) begin
    if (seq_tb_push) begin
      seq_tb_wcnt_q[seq_tb_wr[1:0]] <= seq_tb_wcnt;
      seq_tb_bank_q[seq_tb_wr[1:0]] <= seq_tb_bank;
      seq_tb_ok_q[seq_tb_wr[1:0]]   <= seq_tb_ok;
    end
    case ({
      seq_rec_fetch, seq_win_end
    })
      2'b10: begin
        if (seq_hold_n == 2'd0) begin
          seq_hold0 <= seq_rec_rdata;
        end else begin
          seq_hold1 <= seq_rec_rdata;
        end
      end
      2'b01: begin
        seq_hold0 <= seq_hold1;
      end
      2'b11: begin
        if (seq_hold_n == 2'd1) begin
          seq_hold0 <= seq_rec_rdata;
        end else begin
          seq_hold0 <= seq_hold1;
          seq_hold1 <= seq_rec_rdata;
        end
      end
      default: begin
      end
    endcase
  end

  // Output queue, head entries at lanes 0 and up
  reg [ENT_W-1:0] seq_oq[0:OQ_N-1];
  reg [OQ_AW-1:0] seq_oq_wr;
  reg [OQ_AW-1:0] seq_oq_rd;
  reg [OQ_AW-1:0] head_idx;
  reg [ENT_W-1:0] head_ent;
  wire [OQ_AW:0] seq_pop_n = {{(OQ_AW + 1 - CNT_W) {1'b0}}, pp_tag_pop};
  wire [OQ_AW:0] seq_push_n = {{(OQ_AW - CNT_W) {1'b0}}, emit_n};
  wire [OQ_AW:0] seq_oq_cnt_next = seq_oq_cnt + seq_push_n - seq_pop_n;
  reg [CNT_W-1:0] seq_tag_cnt_r;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < emit_n) begin
        seq_oq[seq_oq_wr+lane[OQ_AW-1:0]] <= emit_ent[ENT_W*lane+:ENT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_oq_wr  <= {OQ_AW{1'b0}};
      seq_oq_rd  <= {OQ_AW{1'b0}};
      seq_oq_cnt <= {(OQ_AW + 1) {1'b0}};
    end else if (seq_clr) begin
      seq_oq_wr  <= {OQ_AW{1'b0}};
      seq_oq_rd  <= {OQ_AW{1'b0}};
      seq_oq_cnt <= {(OQ_AW + 1) {1'b0}};
    end else begin
      seq_oq_wr  <= seq_oq_wr + seq_push_n[OQ_AW-1:0];
      seq_oq_rd  <= seq_oq_rd + seq_pop_n[OQ_AW-1:0];
      seq_oq_cnt <= seq_oq_cnt_next;
    end
  end

  // Register the offered tag count from the next fill, so the port is a flip-flop and its value
  // still equals the saturated fill of the same clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tag_cnt_r <= {CNT_W{1'b0}};
    end else if (seq_clr) begin
      seq_tag_cnt_r <= {CNT_W{1'b0}};
    end else begin
      seq_tag_cnt_r <= (seq_oq_cnt_next >= OQ_LANES) ? CNT_LANES[CNT_W-1:0] :
          seq_oq_cnt_next[CNT_W-1:0];
    end
  end

  assign seq_tag_cnt = seq_tag_cnt_r;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      head_idx = seq_oq_rd + lane[OQ_AW-1:0];
      head_ent = seq_oq[head_idx];
      seq_tag_erase[lane] = head_ent[0];
      seq_tag_type[2*lane+:2] = head_ent[2:1];
      seq_tag_desc[4*lane+:4] = head_ent[6:3];
      seq_tag_bank[lane] = head_ent[7];
      seq_tag_fstart[lane] = head_ent[8];
      seq_tag_flast[lane] = head_ent[9];
    end
  end

  assign seq_tag_busy = seq_rec_busy || seq_rec_fetch ||
      (seq_hold_n != 2'd0) || (seq_oq_cnt != {(OQ_AW + 1) {1'b0}}) || seq_tb_any;

endmodule
