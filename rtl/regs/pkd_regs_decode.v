// Register block address decode and read join

module pkd_regs_decode #(
    parameter integer BLOCKS = 10
) (
    input wire clk,
    input wire rst_n,

    // Issued transfers
    input wire        reg_wr_issue,
    input wire [15:0] reg_wr_addr,
    input wire [31:0] reg_wr_data,
    input wire [ 3:0] reg_wr_strb,
    input wire        reg_rd_issue,
    input wire [15:0] reg_rd_addr,

    // Groups whose configuration writes are refused
    input wire [2:0] reg_locked,

    // Per-block copies, block b at [b] and [7*b +: 7] and so on
    output wire [   BLOCKS-1:0] reg_wr_en_s2,
    output wire [ 7*BLOCKS-1:0] reg_wr_word_s2,
    output wire [32*BLOCKS-1:0] reg_wr_data_s2,
    output wire [ 4*BLOCKS-1:0] reg_wr_strb_s2,
    output wire [   BLOCKS-1:0] reg_rd_en_s2,
    output wire [ 7*BLOCKS-1:0] reg_rd_word_s2,

    // Registered block words, zero when not addressed
    input wire [32*BLOCKS-1:0] reg_block_rd_data,

    // Responses to the port
    output wire        reg_wr_done,
    output wire [ 1:0] reg_wr_resp,
    output wire        reg_rd_done,
    output reg  [31:0] reg_rd_data,
    output wire [ 1:0] reg_rd_resp
);

  // Shared include files define more names than one module uses
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [6:0] BLOCK_LAST = PKD_BLK_CNT;

  // Register the issued transfers
  reg        reg_wr_valid_s1;
  reg [15:2] reg_wr_addr_s1;
  reg [31:0] reg_wr_data_s1;
  reg [ 3:0] reg_wr_strb_s1;
  reg        reg_rd_valid_s1;
  reg [15:2] reg_rd_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_valid_s1 <= 1'b0;
      reg_rd_valid_s1 <= 1'b0;
    end else begin
      reg_wr_valid_s1 <= reg_wr_issue;
      reg_rd_valid_s1 <= reg_rd_issue;
    end
  end

  always @(posedge clk) begin
    if (reg_wr_issue) begin
      reg_wr_addr_s1 <= reg_wr_addr[15:2];
      reg_wr_data_s1 <= reg_wr_data;
      reg_wr_strb_s1 <= reg_wr_strb;
    end
    if (reg_rd_issue) begin
      reg_rd_addr_s1 <= reg_rd_addr[15:2];
    end
  end

  // Decode the block and its commit group
  function [2:0] reg_block_group;
    input [6:0] block;
    begin
      case (block)
        PKD_BLK_FE, PKD_BLK_DEC, PKD_BLK_MF, PKD_BLK_STR: reg_block_group = 3'b001 << PKD_GRP_FRONT;
        PKD_BLK_FSC, PKD_BLK_DMAP: reg_block_group = 3'b001 << PKD_GRP_FRAME;
        PKD_BLK_SEQ, PKD_BLK_SPAD: reg_block_group = 3'b001 << PKD_GRP_SEQ;
        default: reg_block_group = 3'b000;
      endcase
    end
  endfunction

  wire [6:0] reg_wr_block_s1 = reg_wr_addr_s1[15:9];
  wire [6:0] reg_rd_block_s1 = reg_rd_addr_s1[15:9];
  wire reg_wr_mapped_s1 = (reg_wr_block_s1 <= BLOCK_LAST);
  wire reg_rd_mapped_s1 = (reg_rd_block_s1 <= BLOCK_LAST);
  wire reg_wr_cfg_s1 = !reg_wr_addr_s1[8];

  // Refuse a configuration write while its group is checked or pending
  wire reg_wr_refuse_s1 = reg_wr_cfg_s1 && ((reg_block_group(
      reg_wr_block_s1
  ) & reg_locked) != 3'b000);
  wire [1:0] reg_wr_resp_s1 = !reg_wr_mapped_s1 ? PKD_RESP_DECERR
                            : (reg_wr_refuse_s1 ? PKD_RESP_SLVERR : PKD_RESP_OKAY);
  wire reg_wr_take_s1 = reg_wr_valid_s1 && reg_wr_mapped_s1 && !reg_wr_refuse_s1
                      && (reg_wr_strb_s1 != 4'b0000);

  // Response codes
  reg reg_wr_done_s2;
  reg [1:0] reg_wr_resp_s2;
  reg reg_rd_valid_s2;
  reg [1:0] reg_rd_resp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_done_s2  <= 1'b0;
      reg_wr_resp_s2  <= PKD_RESP_OKAY;
      reg_rd_valid_s2 <= 1'b0;
      reg_rd_resp_s2  <= PKD_RESP_OKAY;
    end else begin
      reg_wr_done_s2  <= reg_wr_valid_s1;
      reg_wr_resp_s2  <= reg_wr_resp_s1;
      reg_rd_valid_s2 <= reg_rd_valid_s1;
      reg_rd_resp_s2  <= reg_rd_mapped_s1 ? PKD_RESP_OKAY : PKD_RESP_DECERR;
    end
  end

  assign reg_wr_done = reg_wr_done_s2;
  assign reg_wr_resp = reg_wr_resp_s2;

  // Per-block copies of the write and read
  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      localparam [6:0] BLOCK = block;
      reg        reg_wr_en_q;
      reg        reg_rd_en_q;
      reg [ 6:0] reg_wr_word_q;
      reg [31:0] reg_wr_data_q;
      reg [ 3:0] reg_wr_strb_q;
      reg [ 6:0] reg_rd_word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_wr_en_q <= 1'b0;
          reg_rd_en_q <= 1'b0;
        end else begin
          reg_wr_en_q <= reg_wr_take_s1 && (reg_wr_block_s1 == BLOCK);
          reg_rd_en_q <= reg_rd_valid_s1 && (reg_rd_block_s1 == BLOCK);
        end
      end

      always @(posedge clk) begin
        if (reg_wr_valid_s1 && (reg_wr_block_s1 == BLOCK)) begin
          reg_wr_word_q <= reg_wr_addr_s1[8:2];
          reg_wr_data_q <= reg_wr_data_s1;
          reg_wr_strb_q <= reg_wr_strb_s1;
        end
        if (reg_rd_valid_s1 && (reg_rd_block_s1 == BLOCK)) begin
          reg_rd_word_q <= reg_rd_addr_s1[8:2];
        end
      end

      assign reg_wr_en_s2[block]          = reg_wr_en_q;
      assign reg_rd_en_s2[block]          = reg_rd_en_q;
      assign reg_wr_word_s2[7*block+:7]   = reg_wr_word_q;
      assign reg_wr_data_s2[32*block+:32] = reg_wr_data_q;
      assign reg_wr_strb_s2[4*block+:4]   = reg_wr_strb_q;
      assign reg_rd_word_s2[7*block+:7]   = reg_rd_word_q;
    end
  endgenerate

  // Join the blocks and answer the read
  reg       reg_rd_valid_s3;
  reg [1:0] reg_rd_resp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_valid_s3 <= 1'b0;
      reg_rd_resp_s3  <= PKD_RESP_OKAY;
    end else begin
      reg_rd_valid_s3 <= reg_rd_valid_s2;
      reg_rd_resp_s3  <= reg_rd_resp_s2;
    end
  end

  integer index;
  always @(*) begin
    reg_rd_data = 32'd0;
    for (index = 0; index < BLOCKS; index = index + 1) begin
      reg_rd_data = reg_rd_data | reg_block_rd_data[32*index+:32];
    end
  end

  assign reg_rd_done = reg_rd_valid_s3;
  assign reg_rd_resp = reg_rd_resp_s3;

  // Byte offset bits of the address
  wire reg_unused = ^{reg_wr_addr[1:0], reg_rd_addr[1:0]};

endmodule
