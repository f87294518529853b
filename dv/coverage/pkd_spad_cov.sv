// Loader cover points

module pkd_spad_cov (
    input logic clk,
    input logic rst_n,
    input logic [3:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic spad_load_busy,
    input logic [2:0] spad_evt_load_err,
    input logic [2:0] spad_evt_load_refused
);

  `include "pkd_defs.vh"

  // Load errors by the worst read response of the load
  covergroup cg_spad_load_err with function sample (logic [1:0] worst);
    response: coverpoint worst {
      bins image = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};
    }
  endgroup
  cg_spad_load_err load_err_cg = new;

  logic [1:0] response;
  logic busy_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response <= 2'b00;
      busy_d   <= 1'b0;
    end else begin
      busy_d <= spad_load_busy;

      // Forget the responses of the previous load at the start of a new one
      if (spad_load_busy && !busy_d) response <= 2'b00;
      else if (m_axi_rvalid && m_axi_rready && m_axi_rid == PKD_MAXI_ID_LOAD &&
               m_axi_rresp[1] && response != 2'b11)
        response <= m_axi_rresp;

      if (spad_evt_load_err != 0) load_err_cg.sample(response);
    end
  end

  c_spad_load_refused :
  cover property (@(posedge clk) disable iff (!rst_n) spad_evt_load_refused != 0);

endmodule

bind pkd_spad pkd_spad_cov u_pkd_spad_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_axi_rid            (m_axi_rid),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .spad_load_busy       (spad_load_busy),
    .spad_evt_load_err    (spad_evt_load_err),
    .spad_evt_load_refused(spad_evt_load_refused)
);
