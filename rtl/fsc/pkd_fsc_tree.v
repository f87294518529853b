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

  // Add pairs level by level, each level one bit wider than the one below, which keeps the sum
  // exact. Every second level and the root are registered, so the first register follows two
  // levels of adds.
  generate
    for (lv = 0; lv <= LEVELS; lv = lv + 1) begin : g_lvl
      localparam integer NODE_W = W_IN + lv;
      wire [(N>>lv)*NODE_W-1:0] node;
      if (lv == 0) begin : g_leaf
        assign node = fsc_tree_in;
      end else begin : g_add
        localparam integer CHILD_W = NODE_W - 1;
        wire [(N>>lv)*NODE_W-1:0] sum;
        for (k = 0; k < (N >> lv); k = k + 1) begin : g_pair
          wire [CHILD_W-1:0] left = g_lvl[lv-1].node[CHILD_W*(2*k)+:CHILD_W];
          wire [CHILD_W-1:0] right = g_lvl[lv-1].node[CHILD_W*(2*k+1)+:CHILD_W];
          assign sum[NODE_W*k+:NODE_W] = {left[CHILD_W-1], left} + {right[CHILD_W-1], right};
        end
        if ((lv % 2 == 0) || (lv == LEVELS)) begin : g_reg
          reg [(N>>lv)*NODE_W-1:0] sum_r;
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

  // Sign-extend or wrap the root to the output width
  localparam integer ROOT_W = W_IN + LEVELS;
  wire [ROOT_W-1:0] fsc_tree_root = g_lvl[LEVELS].node;

  generate
    if (W_OUT > ROOT_W) begin : g_extend
      assign fsc_tree_sum = {{(W_OUT - ROOT_W) {fsc_tree_root[ROOT_W-1]}}, fsc_tree_root};
    end else begin : g_wrap
      assign fsc_tree_sum = fsc_tree_root[W_OUT-1:0];
    end
  endgenerate

endmodule
