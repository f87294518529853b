// Pipelined adder tree

module pkd_fsc_tree (
    clk,
    fsc_tree_in,
    fsc_tree_sum
);

  parameter integer N = 128;
  parameter integer W_IN = 12;
  parameter integer W_OUT = 19;

  localparam integer LEVELS = $clog2(N);

  input wire clk;
  input wire [N*W_IN-1:0] fsc_tree_in;
  output wire [W_OUT-1:0] fsc_tree_sum;

  genvar lv;
  genvar k;

  // Sign-extend the leaves
  wire [N*W_OUT-1:0] fsc_tree_leaf;

  generate
    for (k = 0; k < N; k = k + 1) begin : g_leaf
      assign fsc_tree_leaf[W_OUT*k+:W_OUT] = {
        {(W_OUT - W_IN) {fsc_tree_in[W_IN*k+W_IN-1]}}, fsc_tree_in[W_IN*k+:W_IN]
      };
    end
  endgenerate

  // Add pairs level by level, registering every second level and the root, so the first
  // register follows two levels of adds
  generate
    for (lv = 0; lv <= LEVELS; lv = lv + 1) begin : g_lvl
      wire [(N>>lv)*W_OUT-1:0] node;
      if (lv == 0) begin : g_leaf
        assign node = fsc_tree_leaf;
      end else begin : g_add
        wire [(N>>lv)*W_OUT-1:0] sum;
        for (k = 0; k < (N >> lv); k = k + 1) begin : g_pair
          assign sum[W_OUT*k+:W_OUT] = g_lvl[lv-1].node[W_OUT*(2*k)+:W_OUT]
              + g_lvl[lv-1].node[W_OUT*(2*k+1)+:W_OUT];
        end
        if ((lv % 2 == 0) || (lv == LEVELS)) begin : g_reg
          reg [(N>>lv)*W_OUT-1:0] sum_r;
          always @(posedge clk) begin
            sum_r <= sum;
          end
          assign node = sum_r;
        end else begin : g_comb
          assign node = sum;
        end
      end
    end
  endgenerate

  assign fsc_tree_sum = g_lvl[LEVELS].node;

endmodule
