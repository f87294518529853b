// Two-page coefficient store

module pkd_mf_coef #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                mf_addr_wr,
    input  wire [         7:0] mf_addr_value,
    input  wire                mf_data_wr,
    input  wire [        31:0] mf_data_value,
    input  wire                reg_cmt_front,
    input  wire                mf_rd_page,
    input  wire [   POS_W-1:0] mf_rd_pos,
    output reg                 mf_page,
    output wire                mf_page_next,
    output reg                 mf_pend,
    output reg  [         7:0] mf_addr,
    output wire [PATHS*16-1:0] mf_coef_c,
    output wire [PATHS*16-1:0] mf_coef_d
);

  localparam integer PATH_W = $clog2(PATHS);
  localparam integer ROW_W = POS_W + 1;

  reg               mf_wr_en_s1;
  reg  [      31:0] mf_wr_data_s1;
  reg  [ ROW_W-1:0] mf_wr_row_s1;
  reg  [PATH_W-1:0] mf_wr_bank_s1;
  wire              mf_swap;

  // Swap pages on a commit once the shadow page has been written
  assign mf_swap      = reg_cmt_front & mf_pend;
  assign mf_page_next = mf_page ^ mf_swap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_page       <= 1'b0;
      mf_pend       <= 1'b0;
      mf_addr       <= 8'd0;
      mf_wr_en_s1   <= 1'b0;
      mf_wr_data_s1 <= 32'd0;
      mf_wr_row_s1  <= {ROW_W{1'b0}};
      mf_wr_bank_s1 <= {PATH_W{1'b0}};
    end else begin
      mf_page     <= mf_page_next;
      mf_wr_en_s1 <= mf_data_wr;
      if (mf_data_wr) begin
        mf_wr_data_s1 <= mf_data_value;
        mf_wr_row_s1  <= {~mf_page, mf_addr[7:PATH_W]};
        mf_wr_bank_s1 <= mf_addr[PATH_W-1:0];
      end
      if (mf_data_wr) begin
        mf_pend <= 1'b1;
      end else if (mf_swap) begin
        mf_pend <= 1'b0;
      end
      if (mf_addr_wr) begin
        mf_addr <= mf_addr_value;
      end else if (mf_data_wr) begin
        mf_addr <= mf_addr + 8'd1;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < PATHS; bank = bank + 1) begin : g_bank
      wire [31:0] mf_word;

      pkd_ram_1r1w #(
          .WIDTH (32),
          .DEPTH (1 << ROW_W),
          .ADDR_W(ROW_W)
      ) u_store (
          .clk        (clk),
          .ram_wr_en  (mf_wr_en_s1 && (mf_wr_bank_s1 == bank)),
          .ram_wr_addr(mf_wr_row_s1),
          .ram_wr_data(mf_wr_data_s1),
          .ram_rd_en  (1'b1),
          .ram_rd_addr({mf_rd_page, mf_rd_pos}),
          .ram_rd_data(mf_word)
      );

      assign mf_coef_c[16*bank+:16] = mf_word[15:0];
      assign mf_coef_d[16*bank+:16] = mf_word[31:16];
    end
  endgenerate

endmodule
