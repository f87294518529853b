// Decimation chain

module pkd_dec (
    clk,
    rst_n,
    fe_smp_cnt,
    fe_smp_i,
    fe_smp_q,
    fe_smp_tag,
    reg_dec_cfg,
    dec_smp_cnt,
    dec_smp_i,
    dec_smp_q,
    dec_smp_tag,
    dec_map_from,
    dec_map_base,
    dec_map_stages
);

  parameter integer LANES = 4;

  // Shared tables are included whole, so most of their names go unused here
  // verilator lint_off UNUSEDPARAM
  `include "pkd_defs.vh"
  `include "pkd_dec_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer SMP_W = PKD_SMP_W;
  localparam integer STAGES = PKD_DEC_STAGE_N;
  localparam [PKD_DEC_STAGES_W-1:0] STAGES_MAX = STAGES[PKD_DEC_STAGES_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CNT_W-1:0] fe_smp_cnt;
  input wire [SMP_W*LANES-1:0] fe_smp_i;
  input wire [SMP_W*LANES-1:0] fe_smp_q;
  input wire [LANES-1:0] fe_smp_tag;
  // Only the stage count is defined in the word
  // verilator lint_off UNUSEDSIGNAL
  input wire [32*PKD_DEC_CFG_WORDS-1:0] reg_dec_cfg;
  // verilator lint_on UNUSEDSIGNAL
  output reg [CNT_W-1:0] dec_smp_cnt;
  output reg [SMP_W*LANES-1:0] dec_smp_i;
  output reg [SMP_W*LANES-1:0] dec_smp_q;
  output reg [LANES-1:0] dec_smp_tag;
  output reg [PKD_REF_IDX_W-1:0] dec_map_from;
  output reg [PKD_REF_IDX_W-1:0] dec_map_base;
  output reg [PKD_DEC_STAGES_W-1:0] dec_map_stages;

  wire [PKD_DEC_STAGES_W-1:0] cfg_stages = reg_dec_cfg[PKD_DEC_STAGES_LSB+:PKD_DEC_STAGES_W];
  wire [PKD_DEC_STAGES_W-1:0] dec_use = (cfg_stages > STAGES_MAX) ? STAGES_MAX : cfg_stages;

  // Stream after each stage, index 0 the input
  wire dec_st_valid[0:STAGES];
  wire [CNT_W-1:0] dec_st_cnt[0:STAGES];
  wire [SMP_W*LANES-1:0] dec_st_i[0:STAGES];
  wire [SMP_W*LANES-1:0] dec_st_q[0:STAGES];
  wire [LANES-1:0] dec_st_tag[0:STAGES];

  assign dec_st_valid[0] = fe_smp_cnt != {CNT_W{1'b0}};
  assign dec_st_cnt[0] = fe_smp_cnt;
  assign dec_st_i[0] = fe_smp_i;
  assign dec_st_q[0] = fe_smp_q;
  assign dec_st_tag[0] = fe_smp_tag;

  // Halfband stages, each at half the rate of the one before
  genvar gs;
  generate
    for (gs = 0; gs < STAGES; gs = gs + 1) begin : g_stage
      localparam integer IN_N = ((LANES >> gs) > 1) ? (LANES >> gs) : 1;
      localparam integer OUT_N = (IN_N > 1) ? IN_N / 2 : 1;

      wire out_valid;
      wire [SMP_W*OUT_N-1:0] out_i;
      wire [SMP_W*OUT_N-1:0] out_q;
      wire [OUT_N-1:0] out_tag;

      pkd_dec_hb #(
          .IN_N(IN_N)
      ) u_hb (
          .clk             (clk),
          .rst_n           (rst_n),
          .dec_hb_in_valid (dec_st_valid[gs]),
          .dec_hb_in_i     (dec_st_i[gs][SMP_W*IN_N-1:0]),
          .dec_hb_in_q     (dec_st_q[gs][SMP_W*IN_N-1:0]),
          .dec_hb_in_tag   (dec_st_tag[gs][IN_N-1:0]),
          .dec_hb_out_valid(out_valid),
          .dec_hb_out_i    (out_i),
          .dec_hb_out_q    (out_q),
          .dec_hb_out_tag  (out_tag)
      );

      assign dec_st_valid[gs+1] = out_valid;
      assign dec_st_cnt[gs+1]   = out_valid ? OUT_N[CNT_W-1:0] : {CNT_W{1'b0}};

      if (OUT_N < LANES) begin : g_pad
        assign dec_st_i[gs+1]   = {{(SMP_W * (LANES - OUT_N)) {1'b0}}, out_i};
        assign dec_st_q[gs+1]   = {{(SMP_W * (LANES - OUT_N)) {1'b0}}, out_q};
        assign dec_st_tag[gs+1] = {{(LANES - OUT_N) {1'b0}}, out_tag};
      end else begin : g_full
        assign dec_st_i[gs+1]   = out_i;
        assign dec_st_q[gs+1]   = out_q;
        assign dec_st_tag[gs+1] = out_tag;
      end
    end
  endgenerate

  // Output register after the selected stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_smp_cnt <= {CNT_W{1'b0}};
      dec_smp_tag <= {LANES{1'b0}};
    end else begin
      dec_smp_cnt <= dec_st_cnt[dec_use];
      dec_smp_tag <= dec_st_tag[dec_use];
    end
  end

  // Front-end index map of the output stream
  // Every stage runs from reset, so output m of stage s is centred on front-end sample
  // 2^s * m - 6 * (2^s - 1). The map is renewed at each change of the stage count and gives the
  // front-end index of output sample dec_map_from, the later ones following at a step of 2^S.
  localparam integer IDX_W = PKD_REF_IDX_W;
  reg [IDX_W-1:0] dec_st_count[0:STAGES];
  reg [IDX_W-1:0] dec_out_count;
  reg [IDX_W-1:0] dec_centre[0:STAGES];
  integer s;

  always @(*) begin
    for (s = 0; s <= STAGES; s = s + 1) begin
      dec_centre[s] = (dec_st_count[s] << s) - PKD_REF_HB_CENTRE[IDX_W-1:0] * ((16'd1 << s) - 16'd1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s <= STAGES; s = s + 1) begin
        dec_st_count[s] <= {IDX_W{1'b0}};
      end
      dec_out_count  <= {IDX_W{1'b0}};
      dec_map_from   <= {IDX_W{1'b0}};
      dec_map_base   <= {IDX_W{1'b0}};
      dec_map_stages <= {PKD_DEC_STAGES_W{1'b0}};
    end else begin
      for (s = 0; s <= STAGES; s = s + 1) begin
        dec_st_count[s] <= dec_st_count[s] + {{(IDX_W - CNT_W) {1'b0}}, dec_st_cnt[s]};
      end
      dec_out_count <= dec_out_count + {{(IDX_W - CNT_W) {1'b0}}, dec_st_cnt[dec_use]};
      if (dec_use != dec_map_stages) begin
        dec_map_from   <= dec_out_count;
        dec_map_base   <= dec_centre[dec_use];
        dec_map_stages <= dec_use;
      end
    end
  end

  always @(posedge clk) begin
    dec_smp_i <= dec_st_i[dec_use];
    dec_smp_q <= dec_st_q[dec_use];
  end

endmodule
