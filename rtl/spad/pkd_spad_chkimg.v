// Bank image layer checks

module pkd_spad_chkimg #(
    parameter integer ROWS = 32
) (
    spad_chk_count,
    spad_chk_desc,
    spad_chk_k1,
    spad_chk_step,
    spad_chk_layers
);

  `include "pkd_bank.vh"

  localparam integer L = PKD_BANK_LAYERS_MAX;
  localparam integer SUM_W = PKD_BANK_WBASE_W + 1;

  input wire [PKD_BANK_LAYERS_W-1:0] spad_chk_count;
  input wire [PKD_BANK_DESCS_W-1:0] spad_chk_desc;
  input wire [PKD_BANK_K_W-1:0] spad_chk_k1;
  input wire [PKD_BANK_N_W-1:0] spad_chk_step;
  output wire spad_chk_layers;

  wire spad_chk_count_ok = (spad_chk_count != {PKD_BANK_LAYERS_W{1'b0}})
                         && (spad_chk_count <= PKD_BANK_LAYERS_MAX[PKD_BANK_LAYERS_W-1:0]);
  wire [L-1:0] spad_chk_layer_ok;

  genvar layer;
  generate
    for (layer = 0; layer < L; layer = layer + 1) begin : g_layer
      localparam integer LSB = PKD_BANK_DESC_W * layer;
      localparam [PKD_BANK_LAYERS_W-1:0] INDEX = layer;

      // Descriptor fields, activation and shift are not checked
      // verilator lint_off UNUSEDSIGNAL
      wire [PKD_BANK_DESC_W-1:0] desc = spad_chk_desc[LSB+:PKD_BANK_DESC_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [PKD_BANK_K_W-1:0] k = desc[PKD_BANK_K_LSB+:PKD_BANK_K_W];
      wire [PKD_BANK_N_W-1:0] n = desc[PKD_BANK_N_LSB+:PKD_BANK_N_W];
      wire [PKD_BANK_WBASE_W-1:0] wbase = desc[PKD_BANK_WBASE_LSB+:PKD_BANK_WBASE_W];
      wire [SUM_W-1:0] wend = {1'b0, wbase} + {{(SUM_W - PKD_BANK_K_W) {1'b0}}, k};

      // Input count of this layer
      wire [PKD_BANK_K_W-1:0] k_want;
      if (layer == 0) begin : g_first
        assign k_want = spad_chk_k1;
      end else begin : g_chain
        localparam integer PREV = PKD_BANK_DESC_W * (layer - 1);
        assign k_want = {1'b0, spad_chk_desc[PREV+PKD_BANK_N_LSB+:PKD_BANK_N_W]};
      end

      wire used = INDEX < spad_chk_count;
      wire last = INDEX + 1'b1 == spad_chk_count;
      wire ok = (k != {PKD_BANK_K_W{1'b0}}) && (k <= 7'd64)
              && (n != {PKD_BANK_N_W{1'b0}}) && (n <= ROWS[PKD_BANK_N_W-1:0])
              && (wend <= PKD_BANK_WORDS[SUM_W-1:0]) && (k == k_want)
              && (!last || (n == spad_chk_step));
      assign spad_chk_layer_ok[layer] = !used || ok;
    end
  endgenerate

  assign spad_chk_layers = spad_chk_count_ok && (&spad_chk_layer_ok);

endmodule
