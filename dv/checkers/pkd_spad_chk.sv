// Scratchpad and loader checker

module pkd_spad_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] m_axi_arid,
    input logic [31:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_rid,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [3:0] m_axi_awid,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic [15:0] m_axi_wstrb,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic [1:0] spad_state,
    input logic spad_armed,
    input logic [1:0] spad_own,
    input logic [1:0] spad_load_req_bank,
    input logic [1:0] seq_bank_free,
    input logic [1:0] spad_bank_valid,
    input logic spad_rd_beat_s1,
    input logic mxe_wt_rd_en,
    input logic mxe_wt_rd_bank,
    input logic pp_par_rd_en,
    input logic pp_par_rd_bank,
    input logic pp_tab_rd_en,
    input logic pp_tab_rd_bank,
    input logic spad_wt_rd_en_s1,
    input logic spad_wt_rd_bank_s1,
    input logic spad_par_rd_en_s1,
    input logic spad_par_rd_bank_s1,
    input logic spad_irq_load_done,
    input logic spad_irq_load_err
);

  localparam logic [1:0] ST_WAIT = 2'd1;
  localparam logic [1:0] ST_RUN = 2'd2;
  localparam int OUT_MAX = 4;

  // Track outstanding bursts of the loader (ID 0) and the memory source (ID 1)
  int outstanding;
  int outstanding_src;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      outstanding_src <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd0)
                   - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'd0);
      outstanding_src <= outstanding_src
                       + int'(m_axi_arvalid && m_axi_arready && m_axi_arid == 4'd1)
                       - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 4'd1);
    end
  end

  // Read requests of each bank, at the port and in the first stage
  logic [1:0] port_read;
  logic [1:0] bank_read;
  always_comb begin
    port_read = 2'b00;
    if (mxe_wt_rd_en) port_read[mxe_wt_rd_bank] = 1'b1;
    if (pp_par_rd_en) port_read[pp_par_rd_bank] = 1'b1;
    if (pp_tab_rd_en) port_read[pp_tab_rd_bank] = 1'b1;
    bank_read = port_read;
    if (spad_wt_rd_en_s1) bank_read[spad_wt_rd_bank_s1] = 1'b1;
    if (spad_par_rd_en_s1) bank_read[spad_par_rd_bank_s1] = 1'b1;
  end

  // AR channel holds while waiting
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arid
  ))
  else $error("AR request changed before it was accepted");

  // Every burst is a load or memory-source burst of full beats
  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arid <= 4'd1 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[3:0] == 4'd0)
  else $error("AR fields differ from a load or memory-source burst");

  ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16)
  else $error("burst longer than 16 beats");

  ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'((m_axi_arlen + 9'd1) * 16) <= 13'd4096)
  else $error("burst crosses a 4 KB boundary");

  ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= OUT_MAX && outstanding >= 0 && outstanding_src <= OUT_MAX && outstanding_src >= 0)
  else $error("more than %0d bursts of one ID outstanding", OUT_MAX);

  r_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding > 0 || outstanding_src > 0 |-> m_axi_rready)
  else $error("data outstanding while rready is low");

  // Every write burst is a capture burst of full beats
  aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid == 4'd1 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("AW fields differ from a capture burst");

  w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF)
  else $error("write beat with strobes cleared");

  // Ownership
  own_one :
  assert property (@(posedge clk) disable iff (!rst_n) spad_own != 2'b11 && spad_load_req_bank != 2'b11)
  else $error("both banks under load");

  own_req :
  assert property (@(posedge clk) disable iff (!rst_n) (spad_own & ~spad_load_req_bank) == 2'b00)
  else $error("bank owned without a load request");

  own_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (spad_own & spad_bank_valid) == 2'b00)
  else $error("bank under load is valid");

  own_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) (spad_own & bank_read) == 2'b00)
  else $error("read of a bank that the loader owns");

  write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) spad_rd_beat_s1 |-> spad_own != 2'b00)
  else $error("beat written without a bank to own");

  // Keep this one expression, because a property built with the property and loses its disable iff
  // in Verilator 5.052 and then fires on random state while reset is held from time zero
  read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (port_read & ~spad_bank_valid) == 2'b00)
  else $error("read of an invalid bank");

  // A load starts only after the bank was seen free with the request up
  start_rule :
  assert property (@(posedge clk) disable iff (!rst_n) spad_state == ST_RUN && $past(
      spad_state
  ) == ST_WAIT |-> $past(
      spad_armed
  ) && ($past(
      seq_bank_free
  ) & $past(
      spad_load_req_bank
  )) != 2'b00)
  else $error("load started before the bank was free");

  start_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_state == ST_WAIT && spad_armed && (seq_bank_free & spad_load_req_bank) != 2'b00
      |=> spad_state == ST_RUN)
  else $error("load did not start once the bank was free");

  // One outcome per load
  end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(spad_irq_load_done && spad_irq_load_err))
  else $error("load both done and failed");

  // Formal proof properties, loader writes against reads
  // The formal harness proves these with the sequencer rules as assumptions.
  fv_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_rd_beat_s1 |-> spad_own != 2'b00 && (spad_own & bank_read) == 2'b00)
  else $error("loader write meets a read of its bank");

  fv_owner_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_own == 2'b00 || (spad_state == ST_RUN || spad_state == 2'd3) && spad_own == spad_load_req_bank)
  else $error("bank owned outside RUN and CHECK or apart from its request");

endmodule

bind pkd_spad pkd_spad_chk u_pkd_spad_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_wvalid       (m_axi_wvalid),
    .spad_state         (u_load.spad_state),
    .spad_armed         (u_load.spad_armed),
    .spad_own           (spad_own),
    .spad_load_req_bank (spad_load_req_bank),
    .seq_bank_free      (seq_bank_free),
    .spad_bank_valid    (spad_bank_valid),
    .spad_rd_beat_s1    (spad_rd_beat_s1),
    .mxe_wt_rd_en       (mxe_wt_rd_en),
    .mxe_wt_rd_bank     (mxe_wt_rd_bank),
    .pp_par_rd_en       (pp_par_rd_en),
    .pp_par_rd_bank     (pp_par_rd_bank),
    .pp_tab_rd_en       (pp_tab_rd_en),
    .pp_tab_rd_bank     (pp_tab_rd_bank),
    .spad_wt_rd_en_s1   (u_store.spad_wt_rd_en_s1),
    .spad_wt_rd_bank_s1 (u_store.spad_wt_rd_bank_s1),
    .spad_par_rd_en_s1  (u_store.spad_par_rd_en_s1),
    .spad_par_rd_bank_s1(u_store.spad_par_rd_bank_s1),
    .spad_irq_load_done (spad_irq_load_done),
    .spad_irq_load_err  (spad_irq_load_err)
);

// Capture writer checker

module pkd_spad_cap_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] spad_cap_mode,
    input logic [25:0] spad_cap_size,
    input logic [31:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [25:0] spad_cap_ptr,
    input logic [25:0] spad_cap_wpos,
    input logic [5:0] spad_cap_data_reserved,
    input logic [4:0] spad_cap_rec_reserved,
    input logic [4:0] spad_cap_rec_count,
    input logic [2:0] spad_cap_flight_count,
    input logic [1:0] spad_cap_w_queue_count,
    input logic spad_cap_data_push,
    input logic spad_cap_kept,
    input logic spad_cap_take,
    input logic spad_cap_open,
    input logic spad_cap_go,
    input logic spad_cap_gen,
    input logic [2:0] spad_cap_evt_written,
    input logic [2:0] spad_cap_evt_drop,
    input logic [2:0] spad_cap_evt_err
);

  localparam int BEATS = 32;
  localparam int RECS = 16;
  localparam int OUT_MAX = 4;

  // Pair the bursts of the two channels in order, whichever channel comes first, because a burst's
  // data may complete before its address is taken
  localparam int BURSTS_MAX = 2 * OUT_MAX;
  int w_beats;
  int aw_len_q[$];
  int w_len_q[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats <= 0;
      aw_len_q.delete();
      w_len_q.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_len_q.push_back(int'(m_axi_awlen));
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_len_q.push_back(w_beats);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_len_q.size() > 0 && w_len_q.size() > 0) begin
        if (w_len_q[0] != aw_len_q[0])
          $error("burst of %0d beats where the address asked for %0d", w_len_q[0] + 1,
                 aw_len_q[0] + 1);
        void'(aw_len_q.pop_front());
        void'(w_len_q.pop_front());
      end
    end
  end

  // Bound the queues, two bursts for each record in flight
  pair_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_len_q.size() <= BURSTS_MAX && w_len_q.size() <= BURSTS_MAX)
  else $error("%0d addresses and %0d data bursts wait for their other half", aw_len_q.size(),
              w_len_q.size());

  // Address and data hold while waiting
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW request changed before it was accepted");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W beat changed before it was accepted");

  // Bursts of whole lines inside one 4 KB page
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen[1:0] == 2'b11 && m_axi_awlen < 8'd16
      && 13'(m_axi_awaddr[11:0]) + 13'((m_axi_awlen + 9'd1) * 16) <= 13'd4096)
  else $error("capture burst not of whole lines inside a 4 KB page");

  // Buffer bounds
  buf_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_cap_data_reserved <= BEATS && spad_cap_rec_reserved <= RECS && spad_cap_rec_count <= spad_cap_rec_reserved
      && spad_cap_flight_count <= OUT_MAX && spad_cap_w_queue_count <= 2'd3)
  else $error("capture buffer bound exceeded");

  // Data is written only for a kept window
  dpush_kept :
  assert property (@(posedge clk) disable iff (!rst_n) spad_cap_data_push |-> spad_cap_take && spad_cap_kept)
  else $error("capture data written for a window that was not kept");

  // One record is generated at a time
  go_idle :
  assert property (@(posedge clk) disable iff (!rst_n) spad_cap_go |-> !spad_cap_gen)
  else $error("record started while another one is generated");

  // Responses only for bursts in flight
  b_flight :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready |-> spad_cap_flight_count != 3'd0)
  else $error("write response with no record in flight");

  // Published pointer lies inside the ring
  ptr_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_cap_mode != 2'd0 && spad_cap_size != 26'd0 && $stable(
      spad_cap_size
  ) |-> spad_cap_ptr < spad_cap_size && spad_cap_wpos < spad_cap_size)
  else $error("capture pointer outside the ring");

  // One record outcome of each kind per clock, drops at most three
  evt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_cap_evt_written <= 3'd1 && spad_cap_evt_err <= 3'd1 && spad_cap_evt_drop <= 3'd3)
  else $error("capture event out of range");

endmodule

bind pkd_spad_cap pkd_spad_cap_chk u_pkd_spad_cap_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .spad_cap_mode         (spad_cap_mode),
    .spad_cap_size         (spad_cap_size),
    .m_axi_awaddr          (m_axi_awaddr),
    .m_axi_awlen           (m_axi_awlen),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_awready         (m_axi_awready),
    .m_axi_wdata           (m_axi_wdata),
    .m_axi_wlast           (m_axi_wlast),
    .m_axi_wvalid          (m_axi_wvalid),
    .m_axi_wready          (m_axi_wready),
    .m_axi_bvalid          (m_axi_bvalid),
    .m_axi_bready          (m_axi_bready),
    .spad_cap_ptr          (spad_cap_ptr),
    .spad_cap_wpos         (u_write.spad_cap_wpos),
    .spad_cap_data_reserved(spad_cap_data_reserved),
    .spad_cap_rec_reserved (spad_cap_rec_reserved),
    .spad_cap_rec_count    (spad_cap_rec_count),
    .spad_cap_flight_count (u_write.spad_cap_flight_count),
    .spad_cap_w_queue_count(u_write.spad_cap_w_queue_count),
    .spad_cap_data_push    (spad_cap_data_push),
    .spad_cap_kept         (u_pack.spad_cap_kept),
    .spad_cap_take         (u_pack.spad_cap_stream_take),
    .spad_cap_open         (u_pack.spad_cap_open),
    .spad_cap_go           (u_write.spad_cap_go),
    .spad_cap_gen          (u_write.spad_cap_gen),
    .spad_cap_evt_written  (spad_cap_evt_written),
    .spad_cap_evt_drop     (spad_cap_evt_drop),
    .spad_cap_evt_err      (spad_cap_evt_err)
);

// Memory-source reader checker

module pkd_spad_src_chk (
    input logic clk,
    input logic rst_n,
    input logic spad_src_active,
    input logic spad_src_valid,
    input logic seq_src_ready,
    input logic [63:0] spad_src_data,
    input logic spad_src_last,
    input logic [5:0] src_reserved,
    input logic [2:0] src_queue_count,
    input logic src_r_take,
    input logic src_fetch,
    input logic src_hold_pending
);

  // Reserved beats bound the buffer, so read data never waits
  src_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_reserved <= 6'd32 && src_queue_count <= 3'd4)
  else $error("memory-source buffer or burst queue over its bound");

  src_beat_active :
  assert property (@(posedge clk) disable iff (!rst_n) src_r_take |-> spad_src_active)
  else $error("memory-source beat outside a run");

  src_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n) src_fetch |-> !src_hold_pending)
  else $error("memory-source buffer read while a read is pending");

  // A word waits with its data until the sequencer takes it
  src_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_src_valid && !seq_src_ready |=> spad_src_valid && $stable(
      spad_src_data
  ) && $stable(
      spad_src_last
  ))
  else $error("memory-source word changed before it was taken");

endmodule

bind pkd_spad_src pkd_spad_src_chk u_pkd_spad_src_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .spad_src_active (spad_src_active),
    .spad_src_valid  (spad_src_valid),
    .seq_src_ready   (seq_src_ready),
    .spad_src_data   (spad_src_data),
    .spad_src_last   (spad_src_last),
    .src_reserved    (src_reserved),
    .src_queue_count (src_queue_count),
    .src_r_take      (src_r_take),
    .src_fetch       (src_fetch),
    .src_hold_pending(src_hold_pending)
);

// Input-capture store reader checker

module pkd_seq_cap_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_tile_rd,
    input logic [3:0] seq_cap_rd_en,
    input logic cap_take,
    input logic cap_act,
    input logic p_valid,
    input logic seq_cap_valid,
    input logic seq_cap_last,
    input logic [3:0] batch_cnt
);

  // Track a window whose first word has left and whose last word has not
  logic out_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_open <= 1'b0;
    else if (seq_cap_valid) out_open <= !seq_cap_last;
  end

  // Capture reads a store bank only in clocks the tile fetch leaves free
  cap_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cap_rd_en != 4'd0 |-> !seq_tile_rd && $onehot(seq_cap_rd_en))
  else $error("capture read of the window store in a tile-fetch clock");

  cap_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) cap_take |-> !cap_act)
  else $error("capture took a window while one is open");

  cap_batches :
  assert property (@(posedge clk) disable iff (!rst_n) batch_cnt <= 4'd8)
  else $error("capture batch queue over its bound");

  // A sequencer restart never cuts a window that the capture writer has opened
  cap_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) out_open |-> cap_act || p_valid || seq_cap_valid)
  else $error("capture window left open without its last word");

endmodule

bind pkd_seq_cap pkd_seq_cap_chk u_pkd_seq_cap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_tile_rd  (seq_tile_rd),
    .seq_cap_rd_en(seq_cap_rd_en),
    .cap_take     (cap_take),
    .cap_act      (cap_act),
    .p_valid      (p_valid),
    .seq_cap_valid(seq_cap_valid),
    .seq_cap_last (seq_cap_last),
    .batch_cnt    (batch_cnt)
);

// Formal proof properties, load of the primary bank
module pkd_spad_load_fv_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] spad_state,
    input logic spad_target,
    input logic reg_seq_primary,
    input logic [1:0] spad_bank_valid
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_WAIT = 2'd1;

  logic primary_q;
  logic primary_live_q;

  always_ff @(posedge clk) begin
    primary_q <= reg_seq_primary;
    primary_live_q <= spad_bank_valid[reg_seq_primary];
  end

  fv_primary_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_state == ST_IDLE ##1 spad_state == ST_WAIT |->
      !(spad_target == primary_q && primary_live_q))
  else $error("load of the valid primary bank %0d accepted", spad_target);

endmodule

bind pkd_spad_load pkd_spad_load_fv_chk u_pkd_spad_load_fv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .spad_state     (spad_state),
    .spad_target    (spad_target),
    .reg_seq_primary(reg_seq_primary),
    .spad_bank_valid(spad_bank_valid)
);

// Equalized-stream slice checker

module pkd_spad_eq_chk #(
    parameter integer WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic pp_eq_valid,
    input logic spad_eq_ready,
    input logic head_valid,
    input logic head_ready,
    input logic [WIDTH-1:0] head_data,
    input logic spad_eq_valid,
    input logic spad_src_go,
    input logic spad_src_run,
    input logic [15:0] spad_src_count,
    input logic pp_eq_win_last,
    input logic spad_cap_stopped
);

  // Two beats at most, and ready low exactly when both entries are full
  int level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) level <= 0;
    else level <= level + int'(pp_eq_valid && spad_eq_ready) - int'(head_valid && head_ready);
  end

  eq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    level >= 0 && level <= 2 && (level == 0) == !head_valid && (level == 2) == !spad_eq_ready)
  else $error("equalized-stream slice level out of range");

  // The head waits with its data until its sink takes it
  eq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_ready |=> head_valid && $stable(
      head_data
  ))
  else $error("equalized-stream slice head changed before it was taken");

  eq_run_cut :
  assert property (@(posedge clk) disable iff (!rst_n) spad_src_run |-> !spad_eq_valid)
  else $error("equalized stream offered to the demapper during a run");

  eq_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(spad_eq_ready))
  else $error("equalized-stream ready unknown");

  c_eq_full :
  cover property (@(posedge clk) disable iff (!rst_n) pp_eq_valid && !spad_eq_ready);

  // Count the windows of a run that have entered the slice
  int run_windows;
  logic run_was;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_windows <= 0;
      run_was <= 1'b0;
    end else begin
      run_was <= spad_src_run;
      if (spad_src_go) run_windows <= 0;
      else if (spad_src_run && pp_eq_valid && spad_eq_ready && pp_eq_win_last)
        run_windows <= run_windows + 1;
    end
  end

  // A run starts only when no live beat waits in the output queue or the slice
  eq_run_start :
  assert property (@(posedge clk) disable iff (!rst_n) spad_src_go |-> level == 0 && !pp_eq_valid)
  else $error("run started with %0d beats in the slice and pp_eq_valid %0d", level, pp_eq_valid);

  // A run ends only once every window of it has left the output buffer and the slice
  eq_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_was && !spad_src_run |-> level == 0 && run_windows == int'(spad_src_count))
  else $error("run ended with %0d of %0d windows past the output buffer and %0d beats in the slice",
              run_windows, spad_src_count, level);

  c_run_end_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) run_was && !spad_src_run && spad_cap_stopped);

endmodule

bind pkd_spad_stream pkd_spad_eq_chk #(
    .WIDTH(EQ_SLICE_W)
) u_pkd_spad_eq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pp_eq_valid     (pp_eq_valid),
    .spad_eq_ready   (spad_eq_ready),
    .head_valid      (spad_eq_out_valid),
    .head_ready      (spad_eq_out_ready),
    .head_data       (u_eq_slice.slice_out_data),
    .spad_eq_valid   (spad_eq_valid),
    .spad_src_go     (spad_src_go),
    .spad_src_run    (spad_src_run),
    .spad_src_count  (spad_src_count),
    .pp_eq_win_last  (|pp_eq_wlast),
    .spad_cap_stopped(spad_cap_stopped)
);

// Capture ring placement checker

module pkd_spad_ring_chk (
    input logic clk,
    input logic rst_n,
    input logic [25:0] spad_cap_size,
    input logic [1:0] spad_cap_head_lines,
    input logic spad_cap_decide,
    input logic spad_cap_stale,
    input logic spad_cap_can_go,
    input logic spad_cap_go,
    input logic spad_cap_head_drop,
    input logic spad_cap_src
);

  // A ring shorter than two records holds none
  logic ring_short;
  assign ring_short = 27'(spad_cap_size) < 27'({spad_cap_head_lines, 1'b0});

  ring_short_none :
  assert property (@(posedge clk) disable iff (!rst_n) spad_cap_go |-> !ring_short)
  else $error("record placed in a ring of %0d lines, shorter than two records", spad_cap_size);

  // Such a record is dropped once it could start, also in a memory-sourced run
  ring_short_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_cap_decide && !spad_cap_stale && spad_cap_can_go && ring_short |-> spad_cap_head_drop)
  else $error("record kept waiting for a ring of %0d lines that can never hold it", spad_cap_size);

  c_ring_short_src :
  cover property (@(posedge clk) disable iff (!rst_n) spad_cap_head_drop && ring_short && spad_cap_src);

endmodule

bind pkd_spad_cap_write pkd_spad_ring_chk u_pkd_spad_ring_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .spad_cap_size      (spad_cap_size),
    .spad_cap_head_lines(spad_cap_head_lines),
    .spad_cap_decide    (spad_cap_decide),
    .spad_cap_stale     (spad_cap_stale),
    .spad_cap_can_go    (spad_cap_can_go),
    .spad_cap_go        (spad_cap_go),
    .spad_cap_head_drop (spad_cap_head_drop),
    .spad_cap_src       (spad_cap_src)
);
