// Shadowed register bank of one unit block

module pkd_regs_bank #(
    parameter integer                    CFG_WORDS  = 1,
    parameter integer                    CTL_WORDS  = 1,
    parameter integer                    STAT_WORDS = 1,
    parameter integer                    PAGED      = 0,
    parameter integer                    CTL_N      = (CTL_WORDS > 0) ? CTL_WORDS : 1,
    parameter integer                    STAT_N     = (STAT_WORDS > 0) ? STAT_WORDS : 1,
    parameter         [32*CFG_WORDS-1:0] CFG_RESET  = {(32 * CFG_WORDS) {1'b0}},
    parameter         [32*CFG_WORDS-1:0] CFG_MASK   = {(32 * CFG_WORDS) {1'b1}},
    parameter         [    32*CTL_N-1:0] CTL_RESET  = {(32 * CTL_N) {1'b0}},
    parameter         [    32*CTL_N-1:0] CTL_MASK   = {(32 * CTL_N) {1'b1}}
) (
    input wire clk,
    input wire rst_n,

    // Bus write and read, word index is byte address bits 8 to 2
    input  wire        bank_wr_en,
    input  wire [ 6:0] bank_wr_word,
    input  wire [31:0] bank_wr_data,
    input  wire [ 3:0] bank_wr_strb,
    input  wire        bank_rd_en,
    input  wire [ 6:0] bank_rd_word,
    output reg  [31:0] bank_rd_data,

    // Commit and page in use by new frames
    input wire bank_commit,
    input wire bank_page,

    // Copies seen by the unit
    output wire [32*CFG_WORDS-1:0]  bank_shadow,
    output wire [32*CFG_WORDS-1:0]  bank_active,
    output wire [32*CFG_WORDS-1:0]  bank_active_p1,
    output wire [32*CTL_N-1:0]  bank_ctl,
    output wire [   CTL_N-1:0]  bank_ctl_wr,
    input  wire [32*STAT_N-1:0] bank_stat
);

  localparam [1:0] SEC_CTL = 2'b10;
  localparam [1:0] SEC_STAT = 2'b11;

  reg [32*CFG_WORDS-1:0] bank_shadow_q;
  reg [32*CFG_WORDS-1:0] bank_page0_q;

  // Byte mask of the write
  wire [31:0] bank_wr_bytes = {
    {8{bank_wr_strb[3]}}, {8{bank_wr_strb[2]}}, {8{bank_wr_strb[1]}}, {8{bank_wr_strb[0]}}
  };
  wire bank_wr_cfg = bank_wr_en && !bank_wr_word[6];
  wire bank_wr_ctl = bank_wr_en && (bank_wr_word[6:5] == SEC_CTL);

  // Shadow copy
  genvar word_index;
  generate
    for (word_index = 0; word_index < CFG_WORDS; word_index = word_index + 1) begin : g_cfg
      localparam [5:0] WORD = word_index;
      reg [31:0] bank_shadow_word;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_shadow_word <= CFG_RESET[32*word_index+:32];
        end else if (bank_wr_cfg && (bank_wr_word[5:0] == WORD)) begin
          bank_shadow_word <= ((bank_shadow_word & ~bank_wr_bytes) | (bank_wr_data & bank_wr_bytes))
                            & CFG_MASK[32*word_index+:32];
        end
      end
      assign bank_shadow_q[32*word_index+:32] = bank_shadow_word;
    end
  endgenerate

  // Active copy, taken at the group's commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_page0_q <= CFG_RESET;
    end else if (bank_commit && ((PAGED == 0) || bank_page)) begin
      bank_page0_q <= bank_shadow_q;
    end
  end

  // Second page of a paged bank, written while new frames use page 0
  generate
    if (PAGED != 0) begin : g_paged
      reg [32*CFG_WORDS-1:0] bank_page1_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_page1_q <= CFG_RESET;
        end else if (bank_commit && !bank_page) begin
          bank_page1_q <= bank_shadow_q;
        end
      end
      assign bank_active_p1 = bank_page1_q;
    end else begin : g_single
      assign bank_active_p1 = bank_page0_q;
    end
  endgenerate

  assign bank_shadow = bank_shadow_q;
  assign bank_active = bank_page0_q;

  // Control words and their strobes
  generate
    for (word_index = 0; word_index < CTL_N; word_index = word_index + 1) begin : g_ctl
      localparam [4:0] WORD = word_index;
      if (word_index < CTL_WORDS) begin : g_used
        reg [31:0] bank_ctl_word;
        reg        bank_ctl_strobe;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_ctl_word   <= CTL_RESET[32*word_index+:32];
            bank_ctl_strobe <= 1'b0;
          end else begin
            bank_ctl_strobe <= bank_wr_ctl && (bank_wr_word[4:0] == WORD);
            if (bank_wr_ctl && (bank_wr_word[4:0] == WORD)) begin
              bank_ctl_word <= ((bank_ctl_word & ~bank_wr_bytes) | (bank_wr_data & bank_wr_bytes))
                             & CTL_MASK[32*word_index+:32];
            end
          end
        end
        assign bank_ctl[32*word_index+:32] = bank_ctl_word;
        assign bank_ctl_wr[word_index]     = bank_ctl_strobe;
      end else begin : g_empty
        wire bank_ctl_unused = bank_wr_ctl;
        assign bank_ctl[32*word_index+:32] = 32'd0;
        assign bank_ctl_wr[word_index]     = 1'b0;
      end
    end
  endgenerate

  // Read the addressed word, zero when not addressed
  reg [31:0] bank_rd_sel;
  integer word;
  always @(*) begin
    bank_rd_sel = 32'd0;
    for (word = 0; word < CFG_WORDS; word = word + 1) begin
      if (!bank_rd_word[6] && (bank_rd_word[5:0] == word[5:0])) begin
        bank_rd_sel = bank_rd_sel | bank_shadow_q[32*word+:32];
      end
    end
    for (word = 0; word < CTL_WORDS; word = word + 1) begin
      if ((bank_rd_word[6:5] == SEC_CTL) && (bank_rd_word[4:0] == word[4:0])) begin
        bank_rd_sel = bank_rd_sel | bank_ctl[32*word+:32];
      end
    end
    for (word = 0; word < STAT_WORDS; word = word + 1) begin
      if ((bank_rd_word[6:5] == SEC_STAT) && (bank_rd_word[4:0] == word[4:0])) begin
        bank_rd_sel = bank_rd_sel | bank_stat[32*word+:32];
      end
    end
  end

  // A unit without status words still has a one-word port
  wire bank_stat_unused = ^bank_stat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rd_data <= 32'd0;
    end else begin
      bank_rd_data <= bank_rd_en ? bank_rd_sel : 32'd0;
    end
  end

endmodule
