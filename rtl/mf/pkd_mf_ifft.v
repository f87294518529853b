// Inverse transform, transposed pipeline

module pkd_mf_ifft #(
    parameter integer PATHS = 8,
    parameter integer POS_W = 5,
    parameter integer LINE2_EXT = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   POS_W-1:0] mf_pos_in,
    input  wire [PATHS*16-1:0] mf_re_in,
    input  wire [PATHS*16-1:0] mf_im_in,
    output wire [PATHS*32-1:0] mf_line_wr,
    input  wire [PATHS*32-1:0] mf_line_rd,
    output wire [PATHS*32-1:0] mf_line2_wr,
    input  wire [PATHS*32-1:0] mf_line2_rd,
    output wire [   POS_W-1:0] mf_pos_out,
    output wire [PATHS*16-1:0] mf_re_out,
    output wire [PATHS*16-1:0] mf_im_out
);

  localparam integer SHIFT = 0;
  localparam integer NODES = 16;

  wire [   POS_W-1:0] mf_pos[0:NODES-1];
  wire [PATHS*16-1:0] mf_re [0:NODES-1];
  wire [PATHS*16-1:0] mf_im [0:NODES-1];

  // Stages 3 to 8 keep their own lines, so the words entering them are not read here
  // verilator lint_off UNUSEDSIGNAL
  wire [PATHS*32-1:0] mf_local_wr[3:8];
  // verilator lint_on UNUSEDSIGNAL

  // Swap real and imaginary parts at the input
  assign mf_pos[0] = mf_pos_in;
  assign mf_re[0]  = mf_im_in;
  assign mf_im[0]  = mf_re_in;

  // Stage 8, distance 1
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (1),
      .SHIFT(SHIFT)
  ) u_s8 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[0]),
      .mf_re_in  (mf_re[0]),
      .mf_im_in  (mf_im[0]),
      .mf_line_wr(mf_local_wr[8]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[1]),
      .mf_re_out (mf_re[1]),
      .mf_im_out (mf_im[1])
  );

  // W4 after stage 7
  pkd_mf_rot4 #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .BIT_A(0),
      .BIT_B(1)
  ) u_t7 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[1]),
      .mf_re_in  (mf_re[1]),
      .mf_im_in  (mf_im[1]),
      .mf_pos_out(mf_pos[2]),
      .mf_re_out (mf_re[2]),
      .mf_im_out (mf_im[2])
  );

  // Stage 7, distance 2
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (2),
      .SHIFT(SHIFT)
  ) u_s7 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[2]),
      .mf_re_in  (mf_re[2]),
      .mf_im_in  (mf_im[2]),
      .mf_line_wr(mf_local_wr[7]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[3]),
      .mf_re_out (mf_re[3]),
      .mf_im_out (mf_im[3])
  );

  // W32 after stage 6
  pkd_mf_rotc #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .KIND (6)
  ) u_t6 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[3]),
      .mf_re_in  (mf_re[3]),
      .mf_im_in  (mf_im[3]),
      .mf_pos_out(mf_pos[4]),
      .mf_re_out (mf_re[4]),
      .mf_im_out (mf_im[4])
  );

  // Stage 6, distance 4
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (4),
      .SHIFT(SHIFT)
  ) u_s6 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[4]),
      .mf_re_in  (mf_re[4]),
      .mf_im_in  (mf_im[4]),
      .mf_line_wr(mf_local_wr[6]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[5]),
      .mf_re_out (mf_re[5]),
      .mf_im_out (mf_im[5])
  );

  // W8 after stage 5
  pkd_mf_rotc #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .KIND (5)
  ) u_t5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[5]),
      .mf_re_in  (mf_re[5]),
      .mf_im_in  (mf_im[5]),
      .mf_pos_out(mf_pos[6]),
      .mf_re_out (mf_re[6]),
      .mf_im_out (mf_im[6])
  );

  // Stage 5, distance 8
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (8),
      .SHIFT(SHIFT)
  ) u_s5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[6]),
      .mf_re_in  (mf_re[6]),
      .mf_im_in  (mf_im[6]),
      .mf_line_wr(mf_local_wr[5]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[7]),
      .mf_re_out (mf_re[7]),
      .mf_im_out (mf_im[7])
  );

  // W4 after stage 4
  pkd_mf_rot4 #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .BIT_A(3),
      .BIT_B(4)
  ) u_t4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[7]),
      .mf_re_in  (mf_re[7]),
      .mf_im_in  (mf_im[7]),
      .mf_pos_out(mf_pos[8]),
      .mf_re_out (mf_re[8]),
      .mf_im_out (mf_im[8])
  );

  // Stage 4, distance 16
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (16),
      .SHIFT(SHIFT)
  ) u_s4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[8]),
      .mf_re_in  (mf_re[8]),
      .mf_im_in  (mf_im[8]),
      .mf_line_wr(mf_local_wr[4]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[9]),
      .mf_re_out (mf_re[9]),
      .mf_im_out (mf_im[9])
  );

  // W256 between the 8-point and 32-point parts
  pkd_mf_tw256 #(
      .PATHS(PATHS),
      .POS_W(POS_W)
  ) u_t3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[9]),
      .mf_re_in  (mf_re[9]),
      .mf_im_in  (mf_im[9]),
      .mf_pos_out(mf_pos[10]),
      .mf_re_out (mf_re[10]),
      .mf_im_out (mf_im[10])
  );

  // Stage 3, distance 32
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST (32),
      .SHIFT(SHIFT)
  ) u_s3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[10]),
      .mf_re_in  (mf_re[10]),
      .mf_im_in  (mf_im[10]),
      .mf_line_wr(mf_local_wr[3]),
      .mf_line_rd({PATHS * 32{1'b0}}),
      .mf_pos_out(mf_pos[11]),
      .mf_re_out (mf_re[11]),
      .mf_im_out (mf_im[11])
  );

  // W8 after stage 2
  pkd_mf_rotc #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .KIND (2)
  ) u_t2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[11]),
      .mf_re_in  (mf_re[11]),
      .mf_im_in  (mf_im[11]),
      .mf_pos_out(mf_pos[12]),
      .mf_re_out (mf_re[12]),
      .mf_im_out (mf_im[12])
  );

  // Stage 2, distance 64
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST(64),
      .SHIFT(SHIFT),
      .EXT_LINE(LINE2_EXT)
  ) u_s2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[12]),
      .mf_re_in  (mf_re[12]),
      .mf_im_in  (mf_im[12]),
      .mf_line_wr(mf_line2_wr),
      .mf_line_rd(mf_line2_rd),
      .mf_pos_out(mf_pos[13]),
      .mf_re_out (mf_re[13]),
      .mf_im_out (mf_im[13])
  );

  // W4 after stage 1
  pkd_mf_rot4 #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .BIT_A(7),
      .BIT_B(6)
  ) u_t1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[13]),
      .mf_re_in  (mf_re[13]),
      .mf_im_in  (mf_im[13]),
      .mf_pos_out(mf_pos[14]),
      .mf_re_out (mf_re[14]),
      .mf_im_out (mf_im[14])
  );

  // Stage 1, distance 128
  pkd_mf_bfly #(
      .PATHS(PATHS),
      .POS_W(POS_W),
      .DIST(128),
      .SHIFT(SHIFT),
      .EXT_LINE(1)
  ) u_s1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .mf_pos_in (mf_pos[14]),
      .mf_re_in  (mf_re[14]),
      .mf_im_in  (mf_im[14]),
      .mf_line_wr(mf_line_wr),
      .mf_line_rd(mf_line_rd),
      .mf_pos_out(mf_pos[15]),
      .mf_re_out (mf_re[15]),
      .mf_im_out (mf_im[15])
  );

  // Swap again at the output
  assign mf_pos_out = mf_pos[NODES-1];
  assign mf_re_out  = mf_im[NODES-1];
  assign mf_im_out  = mf_re[NODES-1];

endmodule
