// Batch former and batch queue

module pkd_seq_batq (
    clk,
    rst_n,
    seq_clr,
    geo_tail_seg,
    geo_nseg,
    cfg_batch,
    cfg_fill_above,
    seq_seg_done,
    seq_seg_real,
    seq_wr_done,
    seq_win_avail,
    seq_as_ready,
    seq_as_valid,
    seq_as_bank,
    seq_as_ok,
    seq_as_prim,
    seq_head_use,
    seq_tb_ready,
    seq_tb_push,
    seq_tb_wcnt,
    seq_tb_bank,
    seq_tb_ok,
    seq_ps_valid,
    seq_ps_slot,
    seq_ps_wcnt,
    seq_ps_idx,
    seq_ps_take,
    seq_pass_done,
    seq_pass_done_idx,
    seq_fetched,
    seq_queue_valid,
    seq_queue_first_win,
    seq_queue_win_count,
    seq_queue_bank,
    seq_queue_ok,
    seq_queue_net,
    seq_queue_mixed,
    seq_queue_nobank,
    seq_queue_pop,
    seq_queue_use,
    seq_order_valid,
    seq_order_slot,
    seq_order_second,
    seq_order_pop,
    seq_evt_fb_window,
    seq_evt_mixed_fb,
    seq_batq_busy
);

  parameter integer COLS = 16;
  parameter integer BANK_WORDS = 256;
  parameter integer IDX_W = 16;

  `include "pkd_job.vh"

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;
  localparam integer QUEUE_N = 4;
  localparam integer ORDER_N = 4;
  localparam integer WV_W = PKD_MXE_COLS_MAX;
  localparam [4:0] COLS_W = COLS[4:0];
  localparam [2:0] QUEUE_FULL = QUEUE_N[2:0];

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  input wire [4:0] geo_tail_seg;
  input wire [SLOT_W:0] geo_nseg;
  input wire [4:0] cfg_batch;
  input wire cfg_fill_above;

  input wire [IDX_W-1:0] seq_seg_done;
  input wire [IDX_W-1:0] seq_seg_real;
  input wire seq_wr_done;

  // Window assignment
  output wire seq_win_avail;
  output wire seq_as_ready;
  input wire seq_as_valid;
  input wire seq_as_bank;
  input wire seq_as_ok;
  input wire seq_as_prim;
  input wire [1:0] seq_head_use;

  // Tag queue, one entry per batch
  input wire seq_tb_ready;
  output reg seq_tb_push;
  output reg [4:0] seq_tb_wcnt;
  output reg [WV_W-1:0] seq_tb_bank;
  output reg [WV_W-1:0] seq_tb_ok;

  // Tile passes and window release
  output wire seq_ps_valid;
  output wire [SLOT_W-1:0] seq_ps_slot;
  output wire [4:0] seq_ps_wcnt;
  output wire [1:0] seq_ps_idx;
  input wire seq_ps_take;
  input wire seq_pass_done;
  input wire [1:0] seq_pass_done_idx;
  output reg [IDX_W-1:0] seq_fetched;

  // Queue head for the batch slots
  output wire seq_queue_valid;
  output wire [IDX_W-1:0] seq_queue_first_win;
  output wire [4:0] seq_queue_win_count;
  output wire [WV_W-1:0] seq_queue_bank;
  output wire [WV_W-1:0] seq_queue_ok;
  output wire seq_queue_net;
  output wire seq_queue_mixed;
  output wire seq_queue_nobank;
  input wire seq_queue_pop;
  output reg [1:0] seq_queue_use;

  // Order of the passes taken, for first-layer jobs
  output wire seq_order_valid;
  output wire seq_order_slot;
  output wire seq_order_second;
  input wire seq_order_pop;

  output reg [2:0] seq_evt_fb_window;
  output reg seq_evt_mixed_fb;
  output wire seq_batq_busy;

  // Windows ready for assignment
  // Window and segment numbers wrap, so they are only compared by the sign of their difference. Before
  // the first ready window the ready number is negative, which keeps every window back.
  reg [IDX_W-1:0] seq_next_win;
  reg [SLOT_W-1:0] seq_next_slot;
  wire [IDX_W-1:0] seq_ready = seq_seg_done - {{(IDX_W - 5) {1'b0}}, geo_tail_seg};
  wire [IDX_W-1:0] seq_ready_ahead = seq_ready - seq_seg_real;
  wire [IDX_W-1:0] seq_avail = seq_ready_ahead[IDX_W-1] ? seq_ready : seq_seg_real;
  wire [4:0] seq_target = ((cfg_batch == 5'd0) || (cfg_batch > COLS_W)) ? COLS_W : cfg_batch;
  reg [IDX_W-1:0] seq_avail_r;

  // The available count only grows within an episode, so a one-clock-old copy is safe to use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_avail_r <= {IDX_W{1'b0}};
    end else if (seq_clr) begin
      seq_avail_r <= {IDX_W{1'b0}};
    end else begin
      seq_avail_r <= seq_avail;
    end
  end

  // The window in the assignment register is the next to join, so the one offered now follows it
  wire [IDX_W-1:0] seq_offer = seq_next_win + {{(IDX_W - 1) {1'b0}}, seq_as_valid};
  wire [IDX_W-1:0] seq_offer_ahead = seq_offer - seq_avail_r;
  assign seq_win_avail = seq_offer_ahead[IDX_W-1];

  // Open batch, filled one window at a time
  reg [4:0] seq_open_count;
  reg [IDX_W-1:0] seq_open_first_win;
  reg [SLOT_W-1:0] seq_open_slot;
  reg [WV_W-1:0] seq_open_bank;
  reg [WV_W-1:0] seq_open_ok;
  reg [WV_W-1:0] seq_open_prim;
  reg seq_open_last_prim;
  wire seq_open_room = (seq_open_count < seq_target);

  // Batch queue, read by the passes, the slot assignment and the window release
  reg [IDX_W-1:0] seq_queue_first_win_mem[0:QUEUE_N-1];
  reg [SLOT_W-1:0] seq_queue_slot_mem[0:QUEUE_N-1];
  reg [4:0] seq_queue_win_count_mem[0:QUEUE_N-1];
  reg [WV_W-1:0] seq_queue_bank_mem[0:QUEUE_N-1];
  reg [WV_W-1:0] seq_queue_ok_mem[0:QUEUE_N-1];
  reg [QUEUE_N-1:0] seq_queue_net_mem;
  reg [QUEUE_N-1:0] seq_queue_mixed_mem;
  reg [QUEUE_N-1:0] seq_queue_nobank_mem;
  reg [QUEUE_N-1:0] seq_queue_parity_mem;
  reg [1:0] seq_queue_passes_left[0:QUEUE_N-1];
  reg [2:0] seq_queue_wr_ptr;
  reg [2:0] seq_queue_pass_ptr;
  reg [2:0] seq_queue_assign_ptr;
  reg [2:0] seq_queue_release_ptr;
  wire [2:0] seq_queue_assign_count = seq_queue_wr_ptr - seq_queue_assign_ptr;
  wire [2:0] seq_queue_release_count = seq_queue_wr_ptr - seq_queue_release_ptr;
  wire [2:0] seq_queue_pass_count = seq_queue_wr_ptr - seq_queue_pass_ptr;
  wire [2:0] seq_queue_occupancy = (seq_queue_release_count > seq_queue_assign_count) ?
      seq_queue_release_count : seq_queue_assign_count;
  wire [1:0] seq_queue_wr_idx = seq_queue_wr_ptr[1:0];
  reg seq_form_parity;

  // Close the open batch when full or at the end of the episode
  wire seq_open_full = (seq_open_count == seq_target) && (seq_open_count != 5'd0);
  wire seq_open_end = seq_wr_done && (seq_open_count != 5'd0) && (seq_next_win == seq_seg_real) &&
      !seq_as_valid;
  wire seq_form = (seq_open_full || seq_open_end) && (seq_queue_occupancy < QUEUE_FULL) &&
      seq_tb_ready;

  // The assigned window joins the open batch, or starts the next one in the clock the batch closes
  wire seq_join = seq_as_valid && (seq_form || seq_open_room);
  assign seq_as_ready = !seq_as_valid || seq_join;

  // Banks of the closing batch, with the fill-mark rule
  wire [WV_W-1:0] form_on_bank1 = seq_open_ok & seq_open_bank;
  wire [WV_W-1:0] form_on_bank0 = seq_open_ok & ~seq_open_bank;
  wire form_mixed_raw = (|form_on_bank1) && (|form_on_bank0);
  wire form_force = form_mixed_raw && cfg_fill_above;
  wire form_fb_bank = ~seq_open_last_prim;
  wire [WV_W-1:0] form_bank = form_force ?
      ((seq_open_ok & {WV_W{form_fb_bank}}) | (~seq_open_ok & seq_open_bank)) : seq_open_bank;
  wire form_mixed = form_mixed_raw && !form_force;
  wire form_nobank = (seq_open_ok == {WV_W{1'b0}});
  wire form_net = form_force ? form_fb_bank : (form_mixed ? seq_open_last_prim : (|form_on_bank1));
  wire [WV_W-1:0] form_fb_win = seq_open_ok & (form_bank ^ seq_open_prim);

  // Count the ones of a window vector
  function [4:0] ones;
    input [WV_W-1:0] vec;
    integer bit_idx;
    begin
      ones = 5'd0;
      for (bit_idx = 0; bit_idx < WV_W; bit_idx = bit_idx + 1) begin
        ones = ones + {4'd0, vec[bit_idx]};
      end
    end
  endfunction

  // Assign windows to the open batch and close it
  wire [SLOT_W-1:0] seq_slot_inc = ({1'b0, seq_next_slot} == geo_nseg - 1'b1) ? {SLOT_W{1'b0}} :
      seq_next_slot + 1'b1;
  wire [3:0] seq_join_idx = seq_form ? 4'd0 : seq_open_count[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_open_count <= 5'd0;
      seq_open_first_win <= {IDX_W{1'b0}};
      seq_open_slot <= {SLOT_W{1'b0}};
      seq_open_bank <= {WV_W{1'b0}};
      seq_open_ok <= {WV_W{1'b0}};
      seq_open_prim <= {WV_W{1'b0}};
      seq_open_last_prim <= 1'b0;
      seq_queue_wr_ptr <= 3'd0;
      seq_tb_push <= 1'b0;
      seq_queue_net_mem <= {QUEUE_N{1'b0}};
      seq_queue_mixed_mem <= {QUEUE_N{1'b0}};
      seq_queue_nobank_mem <= {QUEUE_N{1'b0}};
      seq_queue_parity_mem <= {QUEUE_N{1'b0}};
      seq_form_parity <= 1'b0;
      seq_evt_mixed_fb <= 1'b0;
    end else if (seq_clr) begin
      seq_next_win <= {IDX_W{1'b0}};
      seq_next_slot <= {SLOT_W{1'b0}};
      seq_open_count <= 5'd0;
      seq_open_first_win <= {IDX_W{1'b0}};
      seq_open_slot <= {SLOT_W{1'b0}};
      seq_open_ok <= {WV_W{1'b0}};
      seq_queue_wr_ptr <= 3'd0;
      seq_tb_push <= 1'b0;
      seq_evt_mixed_fb <= 1'b0;
    end else begin
      seq_tb_push <= seq_form;
      seq_evt_mixed_fb <= seq_form && form_force;
      if (seq_form) begin
        seq_queue_net_mem[seq_queue_wr_idx] <= form_net;
        seq_queue_mixed_mem[seq_queue_wr_idx] <= form_mixed;
        seq_queue_nobank_mem[seq_queue_wr_idx] <= form_nobank;
        seq_queue_parity_mem[seq_queue_wr_idx] <= seq_form_parity;
        seq_form_parity <= ~seq_form_parity;
        seq_queue_wr_ptr <= seq_queue_wr_ptr + 3'd1;
        seq_open_first_win <= seq_next_win;
        seq_open_slot <= seq_next_slot;
        seq_open_ok <= {{(WV_W - 1) {1'b0}}, seq_join && seq_as_ok};
      end
      if (seq_join) begin
        seq_open_bank[seq_join_idx] <= seq_as_bank;
        seq_open_prim[seq_join_idx] <= seq_as_prim;
        seq_open_last_prim <= seq_as_prim;
        seq_next_win <= seq_next_win + 1'b1;
        seq_next_slot <= seq_slot_inc;
      end
      if (seq_join && !seq_form) begin
        seq_open_ok[seq_open_count[3:0]] <= seq_as_ok;
      end
      if (seq_form) begin
        seq_open_count <= {4'd0, seq_join};
      end else if (seq_join) begin
        seq_open_count <= seq_open_count + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_form) begin
      seq_queue_first_win_mem[seq_queue_wr_idx] <= seq_open_first_win;
      seq_queue_slot_mem[seq_queue_wr_idx] <= seq_open_slot;
      seq_queue_win_count_mem[seq_queue_wr_idx] <= seq_open_count;
      seq_queue_bank_mem[seq_queue_wr_idx] <= form_bank;
      seq_queue_ok_mem[seq_queue_wr_idx] <= seq_open_ok;
    end
    seq_tb_wcnt <= seq_open_count;
    seq_tb_bank <= form_bank;
    seq_tb_ok   <= seq_open_ok;
  end

  // Report windows on the non-primary bank a few per clock
  reg  [5:0] seq_fb_win_pend;
  wire [5:0] seq_fb_win_add = seq_form ? {1'b0, ones(form_fb_win)} : 6'd0;
  wire [5:0] seq_fb_win_out = (seq_fb_win_pend > 6'd7) ? 6'd7 : seq_fb_win_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fb_win_pend   <= 6'd0;
      seq_evt_fb_window <= 3'd0;
    end else begin
      seq_fb_win_pend   <= seq_fb_win_pend - seq_fb_win_out + seq_fb_win_add;
      seq_evt_fb_window <= seq_fb_win_out[2:0];
    end
  end

  // Pending second passes of mixed batches, one per slot
  reg [1:0] seq_second_pend;
  reg seq_second_older;
  reg [SLOT_W-1:0] seq_second_slot[0:1];
  reg [4:0] seq_second_win_count[0:1];
  reg [1:0] seq_second_idx[0:1];

  // Next pass, the first pass of the next batch when its slot allows it, else a pending second pass
  wire [1:0] seq_pass_head = seq_queue_pass_ptr[1:0];
  wire seq_pass_head_valid = (seq_queue_pass_count != 3'd0);
  wire seq_pass_head_nobank = seq_pass_head_valid && seq_queue_nobank_mem[seq_pass_head];
  wire seq_pass_head_parity = seq_queue_parity_mem[seq_pass_head];
  wire seq_pass_head_ok = seq_pass_head_valid && !seq_queue_nobank_mem[seq_pass_head] &&
      (seq_pass_head_parity ? !seq_second_pend[1] : (seq_second_pend == 2'b00));
  wire seq_second_sel = (seq_second_pend == 2'b11) ? seq_second_older : seq_second_pend[1];
  wire seq_use_first = seq_pass_head_ok;
  assign seq_ps_valid = seq_pass_head_ok || (seq_second_pend != 2'b00);
  assign seq_ps_slot = seq_use_first ? seq_queue_slot_mem[seq_pass_head] :
      seq_second_slot[seq_second_sel];
  assign seq_ps_wcnt = seq_use_first ? seq_queue_win_count_mem[seq_pass_head] :
      seq_second_win_count[seq_second_sel];
  assign seq_ps_idx = seq_use_first ? seq_pass_head : seq_second_idx[seq_second_sel];
  wire seq_ps_parity = seq_use_first ? seq_pass_head_parity : seq_second_sel;

  // Passes taken by the tile fetch, in the order the engine must read them
  reg [ORDER_N-1:0] seq_order_slot_mem;
  reg [ORDER_N-1:0] seq_order_second_mem;
  reg [2:0] seq_order_wr_ptr;
  reg [2:0] seq_order_rd_ptr;
  wire [1:0] seq_order_head = seq_order_rd_ptr[1:0];
  assign seq_order_valid  = (seq_order_wr_ptr != seq_order_rd_ptr);
  assign seq_order_slot   = seq_order_slot_mem[seq_order_head];
  assign seq_order_second = seq_order_second_mem[seq_order_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_queue_pass_ptr <= 3'd0;
      seq_second_pend <= 2'b00;
      seq_second_older <= 1'b0;
      seq_order_wr_ptr <= 3'd0;
      seq_order_rd_ptr <= 3'd0;
      seq_order_slot_mem <= {ORDER_N{1'b0}};
      seq_order_second_mem <= {ORDER_N{1'b0}};
    end else if (seq_clr) begin
      seq_queue_pass_ptr <= 3'd0;
      seq_second_pend <= 2'b00;
      seq_order_wr_ptr <= 3'd0;
      seq_order_rd_ptr <= 3'd0;
    end else begin
      if (seq_ps_take) begin
        seq_order_slot_mem[seq_order_wr_ptr[1:0]] <= seq_ps_parity;
        seq_order_second_mem[seq_order_wr_ptr[1:0]] <= !seq_use_first;
        seq_order_wr_ptr <= seq_order_wr_ptr + 3'd1;
      end
      if (seq_order_pop) begin
        seq_order_rd_ptr <= seq_order_rd_ptr + 3'd1;
      end
      if (seq_ps_take && seq_use_first) begin
        seq_queue_pass_ptr <= seq_queue_pass_ptr + 3'd1;
        if (seq_queue_mixed_mem[seq_pass_head]) begin
          seq_second_pend[seq_pass_head_parity] <= 1'b1;
          seq_second_older <= seq_second_pend[~seq_pass_head_parity] ? ~seq_pass_head_parity :
              seq_pass_head_parity;
        end
      end else if (seq_ps_take) begin
        seq_second_pend[seq_second_sel] <= 1'b0;
        seq_second_older <= ~seq_second_sel;
      end else if (seq_pass_head_nobank) begin
        seq_queue_pass_ptr <= seq_queue_pass_ptr + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_ps_take && seq_use_first) begin
      seq_second_slot[seq_pass_head_parity] <= seq_queue_slot_mem[seq_pass_head];
      seq_second_win_count[seq_pass_head_parity] <= seq_queue_win_count_mem[seq_pass_head];
      seq_second_idx[seq_pass_head_parity] <= seq_pass_head;
    end
  end

  // Release windows in batch order once every pass of their batch has been fetched
  wire [1:0] seq_release_head = seq_queue_release_ptr[1:0];
  wire seq_release = (seq_queue_release_count != 3'd0) &&
      (seq_queue_passes_left[seq_release_head] == 2'd0) &&
      !(seq_pass_done && (seq_pass_done_idx == seq_release_head));
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_queue_release_ptr <= 3'd0;
      seq_fetched <= {IDX_W{1'b0}};
      for (entry = 0; entry < QUEUE_N; entry = entry + 1) begin
        seq_queue_passes_left[entry] <= 2'd0;
      end
    end else if (seq_clr) begin
      seq_queue_release_ptr <= 3'd0;
      seq_fetched <= {IDX_W{1'b0}};
    end else begin
      if (seq_form) begin
        seq_queue_passes_left[seq_queue_wr_idx] <= form_nobank ? 2'd0 : (form_mixed ? 2'd2 : 2'd1);
      end
      if (seq_pass_done) begin
        seq_queue_passes_left[seq_pass_done_idx] <= seq_queue_passes_left[seq_pass_done_idx] - 2'd1;
      end
      if (seq_release) begin
        seq_queue_release_ptr <= seq_queue_release_ptr + 3'd1;
        seq_fetched <= seq_fetched +
            {{(IDX_W - 5) {1'b0}}, seq_queue_win_count_mem[seq_release_head]};
      end
    end
  end

  // Hand the queue head to the batch slots
  wire [1:0] seq_assign_head = seq_queue_assign_ptr[1:0];
  assign seq_queue_valid = (seq_queue_assign_count != 3'd0);
  assign seq_queue_first_win = seq_queue_first_win_mem[seq_assign_head];
  assign seq_queue_win_count = seq_queue_win_count_mem[seq_assign_head];
  assign seq_queue_bank = seq_queue_bank_mem[seq_assign_head];
  assign seq_queue_ok = seq_queue_ok_mem[seq_assign_head];
  assign seq_queue_net = seq_queue_net_mem[seq_assign_head];
  assign seq_queue_mixed = seq_queue_mixed_mem[seq_assign_head];
  assign seq_queue_nobank = seq_queue_nobank_mem[seq_assign_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_queue_assign_ptr <= 3'd0;
    end else if (seq_clr) begin
      seq_queue_assign_ptr <= 3'd0;
    end else if (seq_queue_pop) begin
      seq_queue_assign_ptr <= seq_queue_assign_ptr + 3'd1;
    end
  end

  // Banks that the open batch, the assigned window and the queued batches use
  // The queue index wraps at four entries
  // verilator lint_off UNUSEDSIGNAL
  reg [2:0] use_idx;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    seq_queue_use = {|(seq_open_ok & seq_open_bank), |(seq_open_ok & ~seq_open_bank)} | seq_head_use;
    if (seq_as_valid && seq_as_ok) begin
      seq_queue_use[seq_as_bank] = 1'b1;
    end
    for (entry = 0; entry < QUEUE_N; entry = entry + 1) begin
      use_idx = seq_queue_assign_ptr + entry[2:0];
      if ((entry[2:0] < seq_queue_assign_count) && !seq_queue_nobank_mem[use_idx[1:0]]) begin
        seq_queue_use[seq_queue_net_mem[use_idx[1:0]]] = 1'b1;
        if (seq_queue_mixed_mem[use_idx[1:0]]) begin
          seq_queue_use[~seq_queue_net_mem[use_idx[1:0]]] = 1'b1;
        end
      end
    end
  end

  assign seq_batq_busy = (seq_queue_occupancy != 3'd0) || (seq_open_count != 5'd0) ||
      seq_as_valid || (seq_second_pend != 2'b00) || (|seq_fb_win_pend);

endmodule
