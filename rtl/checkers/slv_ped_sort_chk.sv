module slv_ped_sort_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ps_clear,
    input wire [ 1:0] ps_ins_valid,
    input wire        ps_pop,
    input wire        ps_rep_valid,
    input wire [23:0] ps_rep_key,
    input wire        ps_head_valid,
    input wire [23:0] ps_head_key,
    input wire [ 3:0] ps_count
);

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  localparam DEPTH = 10;

  wire [4:0] chk_after_ins;

  assign chk_after_ins = (ps_clear ? 5'd0 : {1'b0, ps_count}) + {4'd0, ps_ins_valid[0]} + {4'd0, ps_ins_valid[1]};

  // never more entries than the depth
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !ps_pop |-> chk_after_ins <= DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ps_pop |-> ps_head_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ps_pop |-> ps_ins_valid == 2'b00 && !ps_clear);
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ps_ins_valid[1] |-> ps_ins_valid[0]);

  // a replacement never sorts ahead of the entry it replaces
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ps_pop && ps_rep_valid |-> ps_rep_key >= ps_head_key);

  // pops in a row come out in nondecreasing order
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ps_pop ##1 ps_pop |-> ps_head_key >= $past(
      ps_head_key
  ));

endmodule

bind slv_ped_sort slv_ped_sort_chk u_ped_sort_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ps_clear     (ps_clear),
    .ps_ins_valid (ps_ins_valid),
    .ps_pop       (ps_pop),
    .ps_rep_valid (ps_rep_valid),
    .ps_rep_key   (ps_rep_key),
    .ps_head_valid(ps_head_valid),
    .ps_head_key  (ps_head_key),
    .ps_count     (ps_count)
);
