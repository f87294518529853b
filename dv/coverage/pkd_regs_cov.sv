// Register block cover points

module pkd_regs_cov #(
    parameter integer CNT_W = 32,
    parameter integer IRQ_N = 18
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [IRQ_N-1:0] irq_set
);

  `include "pkd_defs.vh"
  `include "pkd_regs_map.vh"

  localparam logic [15:0] IRQ_STATUS_ADDR = 16'(PKD_GLB_IRQ_STATUS * 4);
  localparam logic [15:0] COUNTER_BASE = 16'h1200;
  localparam logic [31:0] COUNTER_FULL = 32'((64'd1 << CNT_W) - 64'd1);

  // Counters read back at the top of their width
  covergroup cg_regs_counter with function sample (int counter_index);
    saturated: coverpoint counter_index {bins counter[] = {[0 : PKD_CNT_N - 1]};}
  endgroup
  cg_regs_counter counter_cg = new;

  // Interrupt status bits cleared after they were raised
  covergroup cg_regs_irq with function sample (int irq_index);
    cleared: coverpoint irq_index {bins irq[] = {[0 : PKD_IRQ_N - 1]};}
  endgroup
  cg_regs_irq irq_cg = new;

  // Pair read addresses with their responses, which return in order
  logic [15:0] read_queue[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
    end else begin
      if (s_axil_rvalid && s_axil_rready && read_queue.size() != 0) begin
        if (read_queue[0] >= COUNTER_BASE && read_queue[0] < COUNTER_BASE + 16'(4 * PKD_CNT_N) &&
            s_axil_rdata == COUNTER_FULL) begin
          counter_cg.sample(int'(read_queue[0] - COUNTER_BASE) / 4);
        end
        void'(read_queue.pop_front());
      end
      if (s_axil_arvalid && s_axil_arready) read_queue.push_back(s_axil_araddr);
    end
  end

  // Pair write addresses with their data in arrival order
  logic [15:0] write_addr[$];
  logic [31:0] write_data[$];
  logic [IRQ_N-1:0] raised;
  always_ff @(posedge clk or negedge rst_n) begin
    logic [15:0] issue_addr;
    logic [31:0] issue_data;
    if (!rst_n) begin
      write_addr.delete();
      write_data.delete();
      raised <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_addr.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) write_data.push_back(s_axil_wdata & {{8{s_axil_wstrb[3]}},
          {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}});
      raised <= raised | irq_set;
      if (write_addr.size() != 0 && write_data.size() != 0) begin
        issue_addr = write_addr.pop_front();
        issue_data = write_data.pop_front();
        if (issue_addr == IRQ_STATUS_ADDR) begin
          for (int index = 0; index < PKD_IRQ_N; index++) begin
            if (issue_data[index] && raised[index]) irq_cg.sample(index);
          end
          raised <= (raised | irq_set) & ~issue_data[IRQ_N-1:0];
        end
      end
    end
  end

endmodule

bind pkd_regs pkd_regs_cov #(
    .CNT_W(CNT_W),
    .IRQ_N(PKD_IRQ_N)
) u_pkd_regs_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq_set       (u_global.global_irq_set)
);
