// Weight banks and their read ports

module pkd_spad_store #(
    parameter integer ROWS = 32
) (
    clk,
    rst_n,
    spad_own,
    spad_rd_beat_s1,
    spad_rd_idx_s1,
    spad_rd_data_s1,
    spad_rd_tab_s1,
    mxe_wt_rd_en,
    mxe_wt_rd_bank,
    mxe_wt_rd_addr,
    spad_wt_rd_data,
    pp_par_rd_en,
    pp_par_rd_bank,
    pp_par_rd_layer,
    pp_par_rd_row,
    spad_par_bias_i,
    spad_par_bias_q,
    spad_par_scale,
    spad_par_shift,
    spad_par_act,
    pp_tab_rd_en,
    pp_tab_rd_bank,
    spad_tab_rd_data,
    spad_net_layers,
    spad_net_desc,
    spad_bank_magic_ok
);

  `include "pkd_defs.vh"
  `include "pkd_job.vh"
  `include "pkd_bank.vh"

  localparam integer WORD_W = PKD_MXE_CPLX_W * ROWS;
  localparam integer HOLD_W = PKD_BANK_BEAT_W * (PKD_BANK_WORD_BEATS - 1);
  localparam integer ROW_ADDR_W = PKD_MXE_LAYER_W + PKD_MXE_ROW_W;
  localparam integer BIAS2_W = 2 * PKD_BANK_BIAS_W;
  localparam integer SEL_W = 16;
  localparam integer PAR_SEL_N = (BIAS2_W + PKD_BANK_SCALE_W) / SEL_W;

  input wire clk;
  input wire rst_n;

  // Loader beats while the loader owns a bank
  input wire [1:0] spad_own;
  input wire spad_rd_beat_s1;
  input wire [PKD_BANK_IDX_W-1:0] spad_rd_idx_s1;
  input wire [PKD_BANK_BEAT_W-1:0] spad_rd_data_s1;
  input wire [PKD_BANK_BEAT_W-1:0] spad_rd_tab_s1;

  // Engine weight port
  input wire mxe_wt_rd_en;
  input wire mxe_wt_rd_bank;
  input wire [PKD_MXE_WADDR_W-1:0] mxe_wt_rd_addr;
  output wire [WORD_W-1:0] spad_wt_rd_data;

  // Post-processing parameter and table ports
  input wire pp_par_rd_en;
  input wire pp_par_rd_bank;
  input wire [PKD_MXE_LAYER_W-1:0] pp_par_rd_layer;
  input wire [PKD_MXE_ROW_W-1:0] pp_par_rd_row;
  output wire [PKD_PP_BIAS_W-1:0] spad_par_bias_i;
  output wire [PKD_PP_BIAS_W-1:0] spad_par_bias_q;
  output wire [PKD_PP_SCALE_W-1:0] spad_par_scale;
  output reg [PKD_PP_SHIFT_W-1:0] spad_par_shift;
  output reg [PKD_PP_ACT_W-1:0] spad_par_act;
  input wire pp_tab_rd_en;
  input wire pp_tab_rd_bank;
  output wire [PKD_PP_TAB_W-1:0] spad_tab_rd_data;

  // Network headers of both banks
  output wire [2*PKD_BANK_LAYERS_W-1:0] spad_net_layers;
  output wire [2*PKD_BANK_DESCS_W-1:0] spad_net_desc;
  output wire [1:0] spad_bank_magic_ok;

  // Decode the beat index into its store
  localparam [PKD_BANK_IDX_W-1:0] IDX_DESC = PKD_BANK_DESC_BEAT[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_TAB = PKD_BANK_TAB_BEAT[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_ROW = PKD_BANK_ROW_BEAT[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_WT = PKD_BANK_WT_BEAT[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_DESC_END = IDX_DESC + PKD_BANK_LAYERS_MAX[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_TAB_END = IDX_TAB + PKD_BANK_TAB_BEATS[PKD_BANK_IDX_W-1:0];
  localparam [PKD_BANK_IDX_W-1:0] IDX_ROW_END = IDX_ROW + PKD_BANK_ROW_BEATS[PKD_BANK_IDX_W-1:0];

  wire spad_wr_hdr = spad_rd_idx_s1 == {PKD_BANK_IDX_W{1'b0}};
  wire spad_wr_in_desc = (spad_rd_idx_s1 >= IDX_DESC) && (spad_rd_idx_s1 < IDX_DESC_END);
  wire spad_wr_in_tab = (spad_rd_idx_s1 >= IDX_TAB) && (spad_rd_idx_s1 < IDX_TAB_END);
  wire spad_wr_in_row = (spad_rd_idx_s1 >= IDX_ROW) && (spad_rd_idx_s1 < IDX_ROW_END);
  wire spad_wr_in_wt = spad_rd_idx_s1 >= IDX_WT;
  wire [PKD_BANK_IDX_W-1:0] spad_wr_row_ofs = spad_rd_idx_s1 - IDX_ROW;
  wire [PKD_BANK_IDX_W-1:0] spad_wr_wt_ofs = spad_rd_idx_s1 - IDX_WT;
  wire [1:0] spad_wr_desc_ofs = spad_rd_idx_s1[1:0] - IDX_DESC[1:0];
  wire [1:0] spad_wr_part = spad_rd_idx_s1[1:0];

  wire [PKD_BANK_LAYERS_MAX-1:0] spad_wr_desc =
      {{(PKD_BANK_LAYERS_MAX - 1) {1'b0}}, spad_rd_beat_s1 && spad_wr_in_desc} << spad_wr_desc_ofs;
  wire [PKD_BANK_TAB_BEATS-1:0] spad_wr_tab =
      {{(PKD_BANK_TAB_BEATS - 1) {1'b0}}, spad_rd_beat_s1 && spad_wr_in_tab} << spad_rd_idx_s1[2:0];
  wire spad_wr_row = spad_rd_beat_s1 && spad_wr_in_row;
  wire spad_wr_wt = spad_rd_beat_s1 && spad_wr_in_wt && (spad_wr_part == 2'd3);
  wire [PKD_MXE_WADDR_W-1:0] spad_wr_row_addr = {1'b0, spad_wr_row_ofs[ROW_ADDR_W-1:0]};
  wire [PKD_MXE_WADDR_W-1:0] spad_wr_wt_addr = spad_wr_wt_ofs[PKD_MXE_WADDR_W+1:2];
  wire [PKD_MXE_WADDR_W-1:0] spad_wr_addr = spad_wr_in_wt ? spad_wr_wt_addr : spad_wr_row_addr;

  // Offsets are taken only inside their own region
  // verilator lint_off UNUSEDSIGNAL
  wire spad_wr_ofs_unused = ^{spad_wr_row_ofs, spad_wr_wt_ofs};
  // verilator lint_on UNUSEDSIGNAL

  // Collect the first three beats of each weight word
  reg [HOLD_W-1:0] spad_wt_hold;
  integer beat;
  always @(posedge clk) begin
    for (beat = 0; beat < PKD_BANK_WORD_BEATS - 1; beat = beat + 1) begin
      if (spad_rd_beat_s1 && spad_wr_in_wt && (spad_wr_part == beat[1:0])) begin
        spad_wt_hold[PKD_BANK_BEAT_W*beat+:PKD_BANK_BEAT_W] <= spad_rd_data_s1;
      end
    end
  end

  // Reduced arrays keep only the low rows of each word
  wire [HOLD_W+PKD_BANK_BEAT_W-1:0] spad_wr_full = {spad_rd_data_s1, spad_wt_hold};
  wire [WORD_W-1:0] spad_wr_word = spad_wr_full[WORD_W-1:0];

  // Read requests
  reg spad_wt_rd_en_s1;
  reg spad_wt_rd_bank_s1;
  reg [PKD_MXE_WADDR_W-1:0] spad_wt_rd_addr_s1;
  reg spad_par_rd_en_s1;
  reg spad_par_rd_bank_s1;
  reg [ROW_ADDR_W-1:0] spad_par_rd_addr_s1;
  reg [PKD_PP_TAB_N-1:0] spad_tab_sel_s1;
  reg [PKD_PP_TAB_N-1:0] spad_tab_sel_s2;
  reg [ROWS-1:0] spad_wt_sel_s2;
  reg [PAR_SEL_N-1:0] spad_par_sel_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_wt_rd_en_s1  <= 1'b0;
      spad_par_rd_en_s1 <= 1'b0;
    end else begin
      spad_wt_rd_en_s1  <= mxe_wt_rd_en;
      spad_par_rd_en_s1 <= pp_par_rd_en;
    end
  end

  always @(posedge clk) begin
    spad_wt_rd_bank_s1  <= mxe_wt_rd_bank;
    spad_wt_rd_addr_s1  <= mxe_wt_rd_addr;
    spad_par_rd_bank_s1 <= pp_par_rd_bank;
    spad_par_rd_addr_s1 <= {pp_par_rd_layer, pp_par_rd_row};
    spad_wt_sel_s2      <= {ROWS{spad_wt_rd_bank_s1}};
    spad_par_sel_s2     <= {PAR_SEL_N{spad_par_rd_bank_s1}};
    spad_tab_sel_s2     <= spad_tab_sel_s1;
    if (pp_tab_rd_en) begin
      spad_tab_sel_s1 <= {PKD_PP_TAB_N{pp_tab_rd_bank}};
    end
  end

  // Two banks
  wire [2*WORD_W-1:0] spad_bank_wt;
  wire [2*BIAS2_W-1:0] spad_bank_bias;
  wire [2*PKD_BANK_SCALE_W-1:0] spad_bank_scale;
  wire [2*PKD_PP_TAB_W-1:0] spad_bank_tab;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      pkd_spad_bank #(
          .ROWS(ROWS)
      ) u_bank (
          .clk                (clk),
          .rst_n              (rst_n),
          .spad_own           (spad_own[bank]),
          .spad_wr_hdr_s1     (spad_own[bank] && spad_rd_beat_s1 && spad_wr_hdr),
          .spad_wr_desc_s1    (spad_own[bank] ? spad_wr_desc : {PKD_BANK_LAYERS_MAX{1'b0}}),
          .spad_wr_tab_s1     (spad_own[bank] ? spad_wr_tab : {PKD_BANK_TAB_BEATS{1'b0}}),
          .spad_wr_row_s1     (spad_wr_row),
          .spad_wr_wt_s1      (spad_wr_wt),
          .spad_wr_addr_s1    (spad_wr_addr),
          .spad_wr_data_s1    (spad_rd_data_s1),
          .spad_wr_tab_data_s1(spad_rd_tab_s1),
          .spad_wr_word_s1    (spad_wr_word),
          .spad_wt_rd_en_s1   (spad_wt_rd_en_s1 && (spad_wt_rd_bank_s1 == bank)),
          .spad_wt_rd_addr_s1 (spad_wt_rd_addr_s1),
          .spad_par_rd_en_s1  (spad_par_rd_en_s1 && (spad_par_rd_bank_s1 == bank)),
          .spad_par_rd_addr_s1(spad_par_rd_addr_s1),
          .spad_bank_wt       (spad_bank_wt[WORD_W*bank+:WORD_W]),
          .spad_bank_bias     (spad_bank_bias[BIAS2_W*bank+:BIAS2_W]),
          .spad_bank_scale    (spad_bank_scale[PKD_BANK_SCALE_W*bank+:PKD_BANK_SCALE_W]),
          .spad_bank_tab      (spad_bank_tab[PKD_PP_TAB_W*bank+:PKD_PP_TAB_W]),
          .spad_bank_layers   (spad_net_layers[PKD_BANK_LAYERS_W*bank+:PKD_BANK_LAYERS_W]),
          .spad_bank_desc     (spad_net_desc[PKD_BANK_DESCS_W*bank+:PKD_BANK_DESCS_W]),
          .spad_bank_magic_ok (spad_bank_magic_ok[bank])
      );
    end
  endgenerate

  // Weight word of the requested bank
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_wt_mux
      assign spad_wt_rd_data[SEL_W*row+:SEL_W] = spad_wt_sel_s2[row]
          ? spad_bank_wt[WORD_W+SEL_W*row+:SEL_W] : spad_bank_wt[SEL_W*row+:SEL_W];
    end
  endgenerate

  // Row parameters of the requested bank
  wire [BIAS2_W+PKD_BANK_SCALE_W-1:0] spad_par_bank0 = {
    spad_bank_scale[0+:PKD_BANK_SCALE_W], spad_bank_bias[0+:BIAS2_W]
  };
  wire [BIAS2_W+PKD_BANK_SCALE_W-1:0] spad_par_bank1 = {
    spad_bank_scale[PKD_BANK_SCALE_W+:PKD_BANK_SCALE_W], spad_bank_bias[BIAS2_W+:BIAS2_W]
  };
  wire [BIAS2_W+PKD_BANK_SCALE_W-1:0] spad_par_data;

  genvar part;
  generate
    for (part = 0; part < PAR_SEL_N; part = part + 1) begin : g_par_mux
      assign spad_par_data[SEL_W*part+:SEL_W] = spad_par_sel_s2[part]
          ? spad_par_bank1[SEL_W*part+:SEL_W] : spad_par_bank0[SEL_W*part+:SEL_W];
    end
  endgenerate

  assign spad_par_bias_i = spad_par_data[0+:PKD_PP_BIAS_W];
  assign spad_par_bias_q = spad_par_data[PKD_PP_BIAS_W+:PKD_PP_BIAS_W];
  assign spad_par_scale  = spad_par_data[BIAS2_W+:PKD_PP_SCALE_W];

  // Layer shift and activation from the descriptor registers
  wire [PKD_MXE_LAYER_W-1:0] spad_par_layer_s1 = spad_par_rd_addr_s1[ROW_ADDR_W-1-:PKD_MXE_LAYER_W];
  wire [PKD_BANK_DESCS_W-1:0] spad_par_descs =
      spad_net_desc[PKD_BANK_DESCS_W*spad_par_rd_bank_s1+:PKD_BANK_DESCS_W];
  wire [PKD_BANK_DESC_W-1:0] spad_par_desc = spad_par_descs[PKD_BANK_DESC_W*spad_par_layer_s1+:PKD_BANK_DESC_W];

  always @(posedge clk) begin
    if (spad_par_rd_en_s1) begin
      spad_par_shift <= spad_par_desc[PKD_BANK_SHIFT_LSB+:PKD_BANK_SHIFT_W];
      spad_par_act   <= spad_par_desc[PKD_BANK_ACT_LSB+:PKD_BANK_ACT_W];
    end
  end

  // Only shift and activation of the descriptor go to post-processing
  // verilator lint_off UNUSEDSIGNAL
  wire spad_par_unused = ^spad_par_desc;
  // verilator lint_on UNUSEDSIGNAL

  // Activation table of the requested bank, one select copy per entry
  // The tables are registers that change only while the loader owns their bank, so the select is
  // registered instead of the 1,024-bit table, and post-processing registers the table itself.
  genvar entry;
  generate
    for (entry = 0; entry < PKD_PP_TAB_N; entry = entry + 1) begin : g_tab_mux
      assign spad_tab_rd_data[PKD_PP_TAB_ENTRY_W*entry+:PKD_PP_TAB_ENTRY_W] = spad_tab_sel_s2[entry]
          ? spad_bank_tab[PKD_PP_TAB_W+PKD_PP_TAB_ENTRY_W*entry+:PKD_PP_TAB_ENTRY_W]
          : spad_bank_tab[PKD_PP_TAB_ENTRY_W*entry+:PKD_PP_TAB_ENTRY_W];
    end
  endgenerate

endmodule
