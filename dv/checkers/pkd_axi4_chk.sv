// AXI4 manager protocol checker

module pkd_axi4_chk #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 128,
    parameter integer ID_W = 4,
    parameter integer MAX_OUTSTANDING = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic [    ID_W-1:0] m_axi_awid,
    input logic [  ADDR_W-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         1:0] m_axi_awburst,
    input logic [         3:0] m_axi_awcache,
    input logic [         2:0] m_axi_awprot,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [  DATA_W-1:0] m_axi_wdata,
    input logic [DATA_W/8-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [    ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [    ID_W-1:0] m_axi_arid,
    input logic [  ADDR_W-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         2:0] m_axi_arsize,
    input logic [         1:0] m_axi_arburst,
    input logic [         3:0] m_axi_arcache,
    input logic [         2:0] m_axi_arprot,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [    ID_W-1:0] m_axi_rid,
    input logic [  DATA_W-1:0] m_axi_rdata,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam logic [2:0] FULL_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_VALUE = 4'b0011;
  localparam integer IDS = 1 << ID_W;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // Burst end address inside its 4 KB page
  function automatic logic crosses_4k(input logic [ADDR_W-1:0] addr, input logic [7:0] len);
    logic [12:0] last_byte;
    last_byte = {1'b0, addr[11:0]} + 13'(BEAT_BYTES) * (13'(len) + 13'd1) - 13'd1;
    return last_byte[12];
  endfunction

  // Write bursts whose data is still due, in address order
  logic [7:0] aw_len_q[$];
  logic [ID_W-1:0] aw_id_q[$];
  int w_beat;

  // Last beat index of each write burst whose data closed before its address arrived
  int w_early_q[$];

  // Write responses due per ID
  int b_due[IDS];

  // Read bursts due per ID, lengths in issue order
  logic [7:0] ar_len_q[IDS][$];
  int r_beat[IDS];

  // Protocol errors found by the bookkeeping
  logic bad_wlast;
  logic bad_w_long;
  logic w_ahead;
  logic bad_bid;
  logic bad_rid;
  logic bad_rlast;
  int outstanding_reads;

  always_ff @(posedge clk or negedge rst_n) begin
    logic w_done;
    logic r_done;
    logic [ID_W-1:0] w_id;
    if (!rst_n) begin
      aw_len_q.delete();
      aw_id_q.delete();
      w_early_q.delete();
      for (int id = 0; id < IDS; id++) begin
        ar_len_q[id].delete();
        r_beat[id] = 0;
        b_due[id]  = 0;
      end
      w_beat = 0;
      bad_wlast <= 1'b0;
      bad_w_long <= 1'b0;
      w_ahead <= 1'b0;
      bad_bid <= 1'b0;
      bad_rid <= 1'b0;
      bad_rlast <= 1'b0;
      outstanding_reads <= 0;
    end else begin
      bad_wlast <= 1'b0;
      bad_w_long <= 1'b0;
      w_ahead <= 1'b0;
      bad_bid <= 1'b0;
      bad_rid <= 1'b0;
      bad_rlast <= 1'b0;

      // Match write responses against bursts whose last beat was taken earlier
      if (b_fire) begin
        if (b_due[m_axi_bid] == 0) bad_bid <= 1'b1;
        else b_due[m_axi_bid] = b_due[m_axi_bid] - 1;
      end

      // Take the write address, which may close a burst whose data came first
      w_done = 1'b0;
      w_id   = '0;
      if (aw_fire) begin
        if (w_early_q.size() != 0) begin
          if (w_early_q[0] != int'(m_axi_awlen)) bad_wlast <= 1'b1;
          void'(w_early_q.pop_front());
          w_done = 1'b1;
          w_id   = m_axi_awid;
        end else begin
          // Beats of an open burst taken before its address count against it, but only when no
          // earlier address is still waiting for its data
          if (aw_len_q.size() == 0 && w_beat > int'(m_axi_awlen)) bad_wlast <= 1'b1;
          aw_len_q.push_back(m_axi_awlen);
          aw_id_q.push_back(m_axi_awid);
        end
      end
      if (w_done) b_due[w_id] = b_due[w_id] + 1;

      // Count write data against the oldest address, or ahead of it
      w_done = 1'b0;
      if (w_fire) begin
        if (aw_len_q.size() == 0) begin
          w_ahead <= 1'b1;
          if (!m_axi_wlast && w_beat == 255) bad_w_long <= 1'b1;
          if (m_axi_wlast) begin
            w_early_q.push_back(w_beat);
            w_beat = 0;
          end else begin
            w_beat = w_beat + 1;
          end
        end else begin
          if (m_axi_wlast != (w_beat == int'(aw_len_q[0]))) bad_wlast <= 1'b1;
          if (m_axi_wlast || w_beat >= int'(aw_len_q[0])) begin
            w_done = 1'b1;
            w_id   = aw_id_q[0];
            void'(aw_len_q.pop_front());
            void'(aw_id_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat = w_beat + 1;
          end
        end
      end
      if (w_done) b_due[w_id] = b_due[w_id] + 1;

      // Queue the read address
      if (ar_fire) ar_len_q[m_axi_arid].push_back(m_axi_arlen);

      // Count read data per ID
      r_done = 1'b0;
      if (r_fire) begin
        if (ar_len_q[m_axi_rid].size() == 0) begin
          bad_rid <= 1'b1;
        end else begin
          if (m_axi_rlast != (r_beat[m_axi_rid] == int'(ar_len_q[m_axi_rid][0]))) bad_rlast <= 1'b1;
          if (m_axi_rlast || r_beat[m_axi_rid] == int'(ar_len_q[m_axi_rid][0])) begin
            r_done = 1'b1;
            void'(ar_len_q[m_axi_rid].pop_front());
            r_beat[m_axi_rid] = 0;
          end else begin
            r_beat[m_axi_rid] = r_beat[m_axi_rid] + 1;
          end
        end
      end
      outstanding_reads <= outstanding_reads + int'(ar_fire) - int'(r_done);
    end
  end

  // Count clocks spent in reset
  logic [1:0] reset_clocks = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_clocks != 2'd3) reset_clocks <= reset_clocks + 2'd1;
    end else begin
      reset_clocks <= 2'd0;
    end
  end

  // Manager outputs inactive in reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n && reset_clocks == 2'd3 |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
  else $error("axi4: manager valid high during reset");

  // Known handshakes
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}
  ))
  else $error("axi4: manager valid or ready unknown");

  a_known_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else $error("axi4: write address unknown while valid");

  a_known_w :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("axi4: write data unknown while valid");

  a_known_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else $error("axi4: read address unknown while valid");

  // Valid held and payload stable until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("axi4: write address dropped or changed while waiting");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("axi4: write data dropped or changed while waiting");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("axi4: read address dropped or changed while waiting");

  // Subordinate side, so the memory model is held to the same rules
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else $error("axi4: write response dropped or changed while waiting");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else $error("axi4: read data dropped or changed while waiting");

  // Burst shape
  a_aw_incr :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awburst == BURST_INCR)
  else $error("axi4: write burst type %0d is not INCR", m_axi_awburst);

  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arburst == BURST_INCR)
  else $error("axi4: read burst type %0d is not INCR", m_axi_arburst);

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awsize == FULL_SIZE)
  else $error("axi4: write beat size %0d is not full width", m_axi_awsize);

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arsize == FULL_SIZE)
  else $error("axi4: read beat size %0d is not full width", m_axi_arsize);

  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("axi4: write address 0x%08h not beat aligned", m_axi_awaddr);

  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0)
  else $error("axi4: read address 0x%08h not beat aligned", m_axi_araddr);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !crosses_4k(
      m_axi_awaddr, m_axi_awlen
  ))
  else $error("axi4: write burst at 0x%08h length %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !crosses_4k(
      m_axi_araddr, m_axi_arlen
  ))
  else $error("axi4: read burst at 0x%08h length %0d crosses 4 KB", m_axi_araddr, m_axi_arlen + 1);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("axi4: write beat with strobes 0x%h", m_axi_wstrb);

  // Attributes
  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awcache == CACHE_VALUE && m_axi_awprot == 3'b000)
  else $error("axi4: write cache %b prot %b", m_axi_awcache, m_axi_awprot);

  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arcache == CACHE_VALUE && m_axi_arprot == 3'b000)
  else $error("axi4: read cache %b prot %b", m_axi_arcache, m_axi_arprot);

  // IDs, loads read with ID 0 and capture writes with ID 1
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == ID_W'(0) || m_axi_arid == ID_W'(1))
  else $error("axi4: read ID %0d", m_axi_arid);

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid == ID_W'(1))
  else $error("axi4: write ID %0d, capture uses ID 1", m_axi_awid);

  // Beat counts and response matching
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_wlast)
  else $error("axi4: wlast does not close the burst at awlen");

  a_w_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_w_long)
  else $error("axi4: write data ahead of its address runs past 256 beats without wlast");

  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_bid)
  else $error("axi4: write response with no completed burst of its ID");

  a_rid :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rid)
  else $error("axi4: read data with no burst outstanding on its ID");

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rlast)
  else $error("axi4: rlast does not close the burst at arlen");

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reads <= MAX_OUTSTANDING)
  else $error("axi4: %0d reads outstanding", outstanding_reads);

  // Write bursts waiting for their other half, addresses or completed data
  a_write_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_len_q.size() <= MAX_OUTSTANDING && w_early_q.size() <= MAX_OUTSTANDING)
  else $error("axi4: %0d addresses and %0d data bursts wait for their other half",
              aw_len_q.size(), w_early_q.size());

  // Coverage of the cases the memory model must reach
  c_reads_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_reads >= 2);
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready);
  c_ar_wait :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_r_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && m_axi_rresp[1]);
  c_w_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) w_ahead);

endmodule
