module nks_cover_admit
  import nks_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  waiting,
    input logic [$clog2(OUT_DEPTH+1)-1:0] credits,
    input logic                  stale,
    input logic                  unmatched,
    input logic                  bound,
    input nks_slot_t             slot
);

  localparam int LAYERS = int'(NKS_CFG.layers);
  localparam int K_MAX = int'(NKS_CFG.k_max);
  localparam int K_HALF = K_MAX / 2;

  logic detected;
  logic [K_W-1:0] k;
  logic [MAX_LAYERS-1:0][MOD_W-1:0] mods;
  logic qpsk_layer;
  logic mixed;

  assign detected = bound && !slot.poisoned;
  assign k = slot.k;
  assign mods = slot.mods;

  always_comb begin
    qpsk_layer = 1'b0;
    mixed = 1'b0;
    for (int l = 0; l < LAYERS; l++) begin
      if (LAYERS_W'(l) < slot.layers) begin
        qpsk_layer = qpsk_layer || mods[l] == MOD_W'(1);
        mixed = mixed || mods[l] != mods[0];
      end
    end
  end

  // admission and binding
  credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && credits == '0);

  stale_closed :
  cover property (@(posedge clk) disable iff (!rst_n) stale);

  unmatched_vector :
  cover property (@(posedge clk) disable iff (!rst_n) unmatched);

  // survivors per level
  k_one :
  cover property (@(posedge clk) disable iff (!rst_n) detected && k == K_W'(1));

  k_two :
  cover property (@(posedge clk) disable iff (!rst_n) detected && k == K_W'(2));

  k_up_to_half :
  cover property (@(posedge clk) disable iff (!rst_n)
    detected && k > K_W'(2) && k <= K_W'(K_HALF));

  k_above_half :
  cover property (@(posedge clk) disable iff (!rst_n)
    detected && k > K_W'(K_HALF) && k < K_W'(K_MAX));

  k_max :
  cover property (@(posedge clk) disable iff (!rst_n) detected && k == K_W'(K_MAX));

  k_above_qpsk_children :
  cover property (@(posedge clk) disable iff (!rst_n) detected && k > K_W'(2) && qpsk_layer);

  // layers and modulations
  fewer_layers :
  cover property (@(posedge clk) disable iff (!rst_n)
    detected && slot.layers < LAYERS_W'(LAYERS));

  mixed_modulations :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mixed);

  pruning_on :
  cover property (@(posedge clk) disable iff (!rst_n) detected && slot.prune);

  layer0_qpsk :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[0] == MOD_W'(1));

  layer0_qam16 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[0] == MOD_W'(2));

  layer0_qam64 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[0] == MOD_W'(3));

  layer0_qam256 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[0] == MOD_W'(4));

  layer1_qpsk :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[1] == MOD_W'(1));

  layer1_qam16 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[1] == MOD_W'(2));

  layer1_qam64 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[1] == MOD_W'(3));

  layer1_qam256 :
  cover property (@(posedge clk) disable iff (!rst_n) detected && mods[1] == MOD_W'(4));

  // Layers 2 and 3 exist in the large build only. The points are written out
  // because covers in a generate loop share one counter.
  if (LAYERS > 2) begin : g_upper
    layer2_qpsk :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[2] == MOD_W'(1));

    layer2_qam16 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[2] == MOD_W'(2));

    layer2_qam64 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[2] == MOD_W'(3));

    layer2_qam256 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[2] == MOD_W'(4));

    layer3_qpsk :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[3] == MOD_W'(1));

    layer3_qam16 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[3] == MOD_W'(2));

    layer3_qam64 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[3] == MOD_W'(3));

    layer3_qam256 :
    cover property (@(posedge clk) disable iff (!rst_n) detected && mods[3] == MOD_W'(4));
  end

endmodule

bind nks_admit nks_cover_admit u_cover_admit (
    .clk(clk),
    .rst_n(rst_n),
    .waiting(filled_q[0]),
    .credits(credits_q),
    .stale(err_stale_o),
    .unmatched(err_unmatched_o),
    .bound(admit && !head.unmatched),
    .slot(slot_i[head.slot])
);
