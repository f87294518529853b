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
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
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

  // Track outstanding bursts
  int outstanding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(m_axi_arvalid && m_axi_arready)
                   - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Read requests of each bank, at the port and in the first stage
  logic [1:0] bank_read;
  always_comb begin
    bank_read = 2'b00;
    if (mxe_wt_rd_en) bank_read[mxe_wt_rd_bank] = 1'b1;
    if (pp_par_rd_en) bank_read[pp_par_rd_bank] = 1'b1;
    if (pp_tab_rd_en) bank_read[pp_tab_rd_bank] = 1'b1;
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
  ))
  else $error("AR request changed before it was accepted");

  // Every burst is a load burst of full beats
  ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[3:0] == 4'd0)
  else $error("AR fields differ from a load burst");

  ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16)
  else $error("burst longer than 16 beats");

  ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 13'(m_axi_araddr[11:0]) + 13'((m_axi_arlen + 9'd1) * 16) <= 13'd4096)
  else $error("burst crosses a 4 KB boundary");

  ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUT_MAX && outstanding >= 0)
  else $error("more than %0d bursts outstanding", OUT_MAX);

  r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding > 0 |-> m_axi_rready)
  else $error("data outstanding while rready is low");

  // Write channels stay idle
  w_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_awvalid && !m_axi_wvalid)
  else $error("write channel active");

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

  read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mxe_wt_rd_en |-> spad_bank_valid[mxe_wt_rd_bank])
    and (pp_par_rd_en |-> spad_bank_valid[pp_par_rd_bank])
    and (pp_tab_rd_en |-> spad_bank_valid[pp_tab_rd_bank]))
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
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_wvalid       (m_axi_wvalid),
    .spad_state         (spad_state),
    .spad_armed         (spad_armed),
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
    .spad_wt_rd_en_s1   (spad_wt_rd_en_s1),
    .spad_wt_rd_bank_s1 (spad_wt_rd_bank_s1),
    .spad_par_rd_en_s1  (spad_par_rd_en_s1),
    .spad_par_rd_bank_s1(spad_par_rd_bank_s1),
    .spad_irq_load_done (spad_irq_load_done),
    .spad_irq_load_err  (spad_irq_load_err)
);
