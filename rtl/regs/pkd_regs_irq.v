// Interrupt status, enables and output

module pkd_regs_irq #(
    parameter integer IRQ_N = 11
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [IRQ_N-1:0] irq_set,
    input  wire [IRQ_N-1:0] irq_clear,
    input  wire [IRQ_N-1:0] irq_enable_wr,
    input  wire [IRQ_N-1:0] irq_enable_data,
    output reg  [IRQ_N-1:0] irq_status,
    output reg  [IRQ_N-1:0] irq_enable,
    output reg              irq
);

  // Sticky status, a new event wins over a clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_N{1'b0}};
      irq_enable <= {IRQ_N{1'b0}};
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_enable <= (irq_enable & ~irq_enable_wr) | (irq_enable_data & irq_enable_wr);
      irq        <= |(irq_status & irq_enable);
    end
  end

endmodule
