// Statistics counters

module pkd_regs_cnt #(
    parameter integer CNT_N = 20,
    parameter integer EVT_W = 3,
    parameter integer CNT_W = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [EVT_W*CNT_N-1:0] cnt_evt,
    input  wire                   cnt_clr_en,
    input  wire [            6:0] cnt_clr_word,
    input  wire                   cnt_rd_en,
    input  wire [            6:0] cnt_rd_word,
    output reg  [           31:0] cnt_rd_data
);

  reg [CNT_W-1:0] cnt_value[0:CNT_N-1];

  // Saturating add, a clear keeps the events of its clock
  integer index;
  reg [CNT_W-1:0] cnt_next[0:CNT_N-1];
  reg [  CNT_W:0] cnt_sum;
  reg [CNT_W-1:0] cnt_base;
  always @(*) begin
    for (index = 0; index < CNT_N; index = index + 1) begin
      cnt_base = (cnt_clr_en && (cnt_clr_word == index[6:0])) ? {CNT_W{1'b0}} : cnt_value[index];
      cnt_sum = {1'b0, cnt_base} + {{(CNT_W + 1 - EVT_W) {1'b0}}, cnt_evt[EVT_W*index+:EVT_W]};
      cnt_next[index] = cnt_sum[CNT_W] ? {CNT_W{1'b1}} : cnt_sum[CNT_W-1:0];
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < CNT_N; slot = slot + 1) begin : g_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_value[slot] <= {CNT_W{1'b0}};
        end else begin
          cnt_value[slot] <= cnt_next[slot];
        end
      end
    end
  endgenerate

  // Read the addressed counter
  reg [CNT_W-1:0] cnt_rd_sel;
  integer entry;
  always @(*) begin
    cnt_rd_sel = {CNT_W{1'b0}};
    for (entry = 0; entry < CNT_N; entry = entry + 1) begin
      if (cnt_rd_word == entry[6:0]) begin
        cnt_rd_sel = cnt_rd_sel | cnt_value[entry];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_data <= 32'd0;
    end else begin
      cnt_rd_data <= cnt_rd_en ? cnt_rd_sel : 32'd0;
    end
  end

endmodule
