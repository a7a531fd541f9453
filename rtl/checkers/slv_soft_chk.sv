module slv_soft_chk (
    clk,
    rst_n,
    kb_cand_start,
    kb_cand_best_valid,
    soft_in_layers,
    soft_in_mod,
    soft_in_erase,
    soft_llr_valid,
    soft_llr
);

  `include "slv_params.vh"
  `include "slv_soft.vh"

  input wire clk;
  input wire rst_n;
  input wire kb_cand_start;
  input wire kb_cand_best_valid;
  input wire [SLV_LAYERS_W-1:0] soft_in_layers;
  input wire [SLV_MOD_W-1:0] soft_in_mod;
  input wire soft_in_erase;
  input wire soft_llr_valid;
  input wire [SLV_LLR_VEC_W-1:0] soft_llr;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  localparam LAYER_LLR_W = SLV_BITS_MAX * SLV_LLR_INT_W;

  // window fields delayed to the output
  logic        [SLV_SOFT_LAT-1:0] chk_start_d;
  logic        [SLV_LAYERS_W-1:0] chk_layers_d    [SLV_SOFT_LAT];
  logic        [   SLV_MOD_W-1:0] chk_mod_d       [SLV_SOFT_LAT];
  logic        [SLV_SOFT_LAT-1:0] chk_erase_d;
  int unsigned                    chk_since_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_start_d     <= '0;
      chk_since_start <= SLV_VEC_PERIOD;
    end else begin
      chk_start_d <= {chk_start_d[SLV_SOFT_LAT-2:0], kb_cand_start};
      if (kb_cand_start) chk_since_start <= 1;
      else if (chk_since_start < SLV_VEC_PERIOD) chk_since_start <= chk_since_start + 1;
    end
  end

  always @(posedge clk) begin
    chk_layers_d[0] <= soft_in_layers;
    chk_mod_d[0]    <= soft_in_mod;
    chk_erase_d     <= {chk_erase_d[SLV_SOFT_LAT-2:0], soft_in_erase};
    for (int k = 1; k < SLV_SOFT_LAT; k++) begin
      chk_layers_d[k] <= chk_layers_d[k-1];
      chk_mod_d[k]    <= chk_mod_d[k-1];
    end
  end

  // windows never overlap
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> chk_since_start >= SLV_VEC_PERIOD);

  // the best path is always present
  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) kb_cand_start |-> kb_cand_best_valid);

  // fixed latency in both directions
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) soft_llr_valid == chk_start_d[SLV_SOFT_LAT-1]);

  // inactive layers, unused bits and erased vectors are zero
  genvar l;
  genvar b;
  generate
    for (l = 0; l < SLV_NUM_LAYER; l = l + 1) begin : g_layer
      a_inactive_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
          soft_llr_valid && (l >= chk_layers_d[SLV_SOFT_LAT-1])
          |-> soft_llr[l*LAYER_LLR_W+:LAYER_LLR_W] == '0);

      a_erased_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
          soft_llr_valid && chk_erase_d[SLV_SOFT_LAT-1]
          |-> soft_llr[l*LAYER_LLR_W+:LAYER_LLR_W] == '0);

      for (b = 0; b < SLV_BITS_MAX; b = b + 1) begin : g_bit
        a_unused_zero :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
            soft_llr_valid && (b >= 2 * (chk_mod_d[SLV_SOFT_LAT-1] + 1))
            |-> soft_llr[(l*SLV_BITS_MAX+b)*SLV_LLR_INT_W+:SLV_LLR_INT_W] == '0);

        a_symmetric_clip :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
            soft_llr_valid |-> soft_llr[(l*SLV_BITS_MAX+b)*SLV_LLR_INT_W+:SLV_LLR_INT_W]
                != {1'b1, {(SLV_LLR_INT_W - 1) {1'b0}}});
      end
    end
  endgenerate

endmodule

bind slv_soft slv_soft_chk u_slv_soft_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .kb_cand_start     (kb_cand_start),
    .kb_cand_best_valid(kb_cand_valid[0]),
    .soft_in_layers    (soft_in_layers),
    .soft_in_mod       (soft_in_mod),
    .soft_in_erase     (soft_in_erase),
    .soft_llr_valid    (soft_llr_valid),
    .soft_llr          (soft_llr)
);
