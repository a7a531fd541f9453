module slv_kbest_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       kb_in_valid,
    input wire       kb_cand_start,
    input wire [1:0] kb_cand_valid
);

  `include "slv_params.vh"
  `include "slv_kbest.vh"

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  localparam LAT = SLV_KB_LAT;
  localparam VEC_PERIOD = SLV_VEC_PERIOD;

  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_in_valid |-> ##LAT kb_cand_start);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_cand_start |-> $past(kb_in_valid, LAT));

  // the best path always opens the window
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_cand_start |-> kb_cand_valid[0]);

  // input contract
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) kb_in_valid |=> !kb_in_valid [* VEC_PERIOD - 1]);

endmodule

module slv_kbest_level_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        pop_valid,
    input wire        pop_first,
    input wire [23:0] pop_ped
);

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  // survivors of one vector leave in nondecreasing distance order
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) pop_valid && !pop_first && $past(
      pop_valid
  ) |-> pop_ped >= $past(
      pop_ped
  ));

  // once a level runs out of candidates it stays empty for that vector
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) pop_valid && !pop_first |-> $past(
      pop_valid
  ));

endmodule

bind slv_kbest slv_kbest_chk u_kbest_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kb_in_valid  (kb_in_valid),
    .kb_cand_start(kb_cand_start),
    .kb_cand_valid(kb_cand_valid)
);

bind slv_kbest_level slv_kbest_level_chk u_kbest_level_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pop_valid(lv_pop_valid),
    .pop_first(lv_tl_vld[POP_T]),
    .pop_ped  (lv_pop_ped)
);
