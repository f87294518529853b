// Weight bank with its parameters

module pkd_spad_bank #(
    parameter integer ROWS = 32
) (
    clk,
    rst_n,
    spad_own,
    spad_wr_hdr_s1,
    spad_wr_desc_s1,
    spad_wr_tab_s1,
    spad_wr_row_s1,
    spad_wr_wt_s1,
    spad_wr_addr_s1,
    spad_wr_data_s1,
    spad_wr_tab_data_s1,
    spad_wr_word_s1,
    spad_wt_rd_en_s1,
    spad_wt_rd_addr_s1,
    spad_par_rd_en_s1,
    spad_par_rd_addr_s1,
    spad_bank_wt,
    spad_bank_bias,
    spad_bank_scale,
    spad_bank_tab,
    spad_bank_layers,
    spad_bank_desc,
    spad_bank_magic_ok
);

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"

  localparam integer WORD_W = PKD_MXE_CPLX_W * ROWS;
  localparam integer MACRO_W = (WORD_W > 256) ? 256 : WORD_W;
  localparam integer MACROS = WORD_W / MACRO_W;
  localparam integer ROW_ADDR_W = PKD_MXE_LAYER_W + PKD_MXE_ROW_W;
  localparam integer ROW_DEPTH = 1 << ROW_ADDR_W;
  localparam integer BIAS2_W = 2 * PKD_BANK_BIAS_W;
  localparam integer TAB_SLICE_W = PKD_BANK_BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire spad_own;
  input wire spad_wr_hdr_s1;
  input wire [PKD_BANK_LAYERS_MAX-1:0] spad_wr_desc_s1;
  input wire [PKD_BANK_TAB_BEATS-1:0] spad_wr_tab_s1;
  input wire spad_wr_row_s1;
  input wire spad_wr_wt_s1;
  input wire [PKD_MXE_WADDR_W-1:0] spad_wr_addr_s1;
  input wire [PKD_BANK_BEAT_W-1:0] spad_wr_data_s1;
  input wire [PKD_BANK_BEAT_W-1:0] spad_wr_tab_data_s1;
  input wire [WORD_W-1:0] spad_wr_word_s1;
  input wire spad_wt_rd_en_s1;
  input wire [PKD_MXE_WADDR_W-1:0] spad_wt_rd_addr_s1;
  input wire spad_par_rd_en_s1;
  input wire [ROW_ADDR_W-1:0] spad_par_rd_addr_s1;
  output wire [WORD_W-1:0] spad_bank_wt;
  output wire [BIAS2_W-1:0] spad_bank_bias;
  output wire [PKD_BANK_SCALE_W-1:0] spad_bank_scale;
  output reg [PKD_PP_TAB_W-1:0] spad_bank_tab;
  output reg [PKD_BANK_LAYERS_W-1:0] spad_bank_layers;
  output reg [PKD_BANK_DESCS_W-1:0] spad_bank_desc;
  output reg spad_bank_magic_ok;

  // Weight port, loader writes while it owns the bank
  wire spad_wt_en = spad_own ? spad_wr_wt_s1 : spad_wt_rd_en_s1;
  wire [PKD_MXE_WADDR_W-1:0] spad_wt_addr = spad_own ? spad_wr_addr_s1 : spad_wt_rd_addr_s1;

  genvar macro;
  generate
    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_wt
      pkd_ram_1p #(
          .WIDTH (MACRO_W),
          .DEPTH (PKD_BANK_WORDS),
          .ADDR_W(PKD_MXE_WADDR_W)
      ) u_wt (
          .clk      (clk),
          .ram_en   (spad_wt_en),
          .ram_we   (spad_own),
          .ram_addr (spad_wt_addr),
          .ram_wdata(spad_wr_word_s1[MACRO_W*macro+:MACRO_W]),
          .ram_rdata(spad_bank_wt[MACRO_W*macro+:MACRO_W])
      );
    end
  endgenerate

  // Row parameter port, word {layer, row}
  wire spad_row_en = spad_own ? spad_wr_row_s1 : spad_par_rd_en_s1;
  wire [ROW_ADDR_W-1:0] spad_row_addr = spad_own ? spad_wr_addr_s1[ROW_ADDR_W-1:0]
                                                 : spad_par_rd_addr_s1;

  pkd_ram_1p #(
      .WIDTH (BIAS2_W),
      .DEPTH (ROW_DEPTH),
      .ADDR_W(ROW_ADDR_W)
  ) u_bias (
      .clk      (clk),
      .ram_en   (spad_row_en),
      .ram_we   (spad_own),
      .ram_addr (spad_row_addr),
      .ram_wdata(spad_wr_data_s1[PKD_BANK_BIAS_I_LSB+:BIAS2_W]),
      .ram_rdata(spad_bank_bias)
  );

  pkd_ram_1p #(
      .WIDTH (PKD_BANK_SCALE_W),
      .DEPTH (ROW_DEPTH),
      .ADDR_W(ROW_ADDR_W)
  ) u_scale (
      .clk      (clk),
      .ram_en   (spad_row_en),
      .ram_we   (spad_own),
      .ram_addr (spad_row_addr),
      .ram_wdata(spad_wr_data_s1[PKD_BANK_SCALE_LSB+:PKD_BANK_SCALE_W]),
      .ram_rdata(spad_bank_scale)
  );

  // Header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_bank_magic_ok <= 1'b0;
      spad_bank_layers   <= {PKD_BANK_LAYERS_W{1'b0}};
    end else if (spad_wr_hdr_s1) begin
      spad_bank_magic_ok <= spad_wr_data_s1[PKD_BANK_MAGIC_LSB+:PKD_BANK_MAGIC_W] == PKD_BANK_MAGIC;
      spad_bank_layers <= spad_wr_data_s1[PKD_BANK_LAYERS_LSB+:PKD_BANK_LAYERS_W];
    end
  end

  // Layer descriptors
  genvar layer;
  generate
    for (layer = 0; layer < PKD_BANK_LAYERS_MAX; layer = layer + 1) begin : g_desc
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          spad_bank_desc[PKD_BANK_DESC_W*layer+:PKD_BANK_DESC_W] <= {PKD_BANK_DESC_W{1'b0}};
        end else if (spad_wr_desc_s1[layer]) begin
          spad_bank_desc[PKD_BANK_DESC_W*layer+:PKD_BANK_DESC_W] <=
              spad_wr_data_s1[PKD_BANK_DESC_W-1:0] & PKD_BANK_DESC_MASK;
        end
      end
    end
  endgenerate

  // Beat bits above the row parameter fields are zero in the image
  // verilator lint_off UNUSEDSIGNAL
  wire spad_wr_unused = ^spad_wr_data_s1[PKD_BANK_BEAT_W-1:PKD_BANK_SCALE_LSB+PKD_BANK_SCALE_W];
  // verilator lint_on UNUSEDSIGNAL


  // Activation table, eight entries per beat
  integer slice;
  always @(posedge clk) begin
    for (slice = 0; slice < PKD_BANK_TAB_BEATS; slice = slice + 1) begin
      if (spad_wr_tab_s1[slice]) begin
        spad_bank_tab[TAB_SLICE_W*slice+:TAB_SLICE_W] <= spad_wr_tab_data_s1;
      end
    end
  end

endmodule
