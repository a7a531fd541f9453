module slv_ingest_chk (
    clk,
    rst_n,
    port_en,
    s_re_tvalid,
    s_re_tready,
    s_re_tdata,
    s_re_tlast,
    s_re_tuser,
    tm_commit,
    ing_commit_ok,
    dsp_can_issue,
    ing_issue,
    ing_tile_desc,
    ing_tile_y,
    ing_ev_erased,
    ing_in_sym_q,
    ing_erase_q,
    ing_resync_q,
    ing_sc_q,
    ing_sym_q,
    ing_plan_ok_q,
    ing_desc_ok_q,
    ing_pl_hit_q,
    ing_erase_issue,
    ing_early_end,
    ws_rd_en,
    ws_rd_prb,
    ing_start,
    ing_prb_first,
    ing_fetch_s1,
    ing_issue_s2,
    ing_erase_s2,
    ing_white_valid,
    ing_white_pos
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_tile_desc.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_re_tvalid;
  input wire s_re_tready;
  input wire [SLV_AXIS_W-1:0] s_re_tdata;
  input wire s_re_tlast;
  input wire [SLV_SYM_W-1:0] s_re_tuser;
  input wire tm_commit;
  input wire ing_commit_ok;
  input wire dsp_can_issue;
  input wire ing_issue;
  input wire [SLV_TD_W-1:0] ing_tile_desc;
  input wire [SLV_TILE_Y_W-1:0] ing_tile_y;
  input wire ing_ev_erased;
  input wire ing_in_sym_q;
  input wire ing_erase_q;
  input wire ing_resync_q;
  input wire [SLV_SC_W-1:0] ing_sc_q;
  input wire [SLV_SYM_W-1:0] ing_sym_q;
  input wire ing_plan_ok_q;
  input wire ing_desc_ok_q;
  input wire ing_pl_hit_q;
  input wire ing_erase_issue;
  input wire ing_early_end;
  input wire ws_rd_en;
  input wire [SLV_WS_AW-1:0] ws_rd_prb;
  input wire ing_start;
  input wire ing_prb_first;
  input wire ing_fetch_s1;
  input wire ing_issue_s2;
  input wire ing_erase_s2;
  input wire ing_white_valid;
  input wire [1:0] ing_white_pos;

  localparam SC_LAST = SLV_NUM_SC - 1;
  localparam TILE_LAST = SLV_NUM_TILE - 1;

  // checks start one edge after the first reset ends
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (),
      .released(chk_released)
  );

  // stream rules on the input
  a_re_hold :
  assert property (@(posedge clk) disable iff (!chk_released)
      s_re_tvalid && !s_re_tready |=> s_re_tvalid && $stable(
      s_re_tdata
  ) && $stable(
      s_re_tuser
  ) && $stable(
      s_re_tlast
  ));

  a_re_guard :
  assert property (@(posedge clk) disable iff (!chk_released) !port_en |-> !s_re_tready);

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!chk_released) tm_commit |-> !s_re_tready && !ing_issue);

  // issue rules
  a_issue_allowed :
  assert property (@(posedge clk) disable iff (!chk_released) ing_issue |-> dsp_can_issue && ing_desc_ok_q);

  a_issue_source :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_issue |-> (s_re_tvalid && s_re_tready && ing_in_sym_q && ing_sc_q[1:0] == 2'd3)
      || ing_erase_q);

  a_issue_per_tile :
  assert property (@(posedge clk) disable iff (!chk_released)
      s_re_tvalid && s_re_tready && ing_in_sym_q && ing_sc_q[1:0] == 2'd3 && ing_pl_hit_q
      |-> ing_issue);

  a_erase_no_beat :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_erase_issue |-> !(s_re_tvalid && s_re_tready));

  a_issue_fields :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_issue |-> ing_tile_desc[SLV_TD_TILE_LSB+:SLV_TILE_W] <= TILE_LAST
      && ing_tile_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC] != 0);

  a_erased_event :
  assert property (@(posedge clk) disable iff (!chk_released) ing_ev_erased |-> $past(ing_issue));

  // the plan and the descriptor are ready before a completing beat can arrive
  a_plan_in_time :
  assert property (@(posedge clk) disable iff (!chk_released)
      s_re_tvalid && ing_in_sym_q && ing_sc_q[1:0] == 2'd3 && s_re_tuser == ing_sym_q
      |-> ing_plan_ok_q && (!ing_pl_hit_q || ing_desc_ok_q));

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_desc_ok_q && !ing_issue && !ing_early_end |=> $stable(
      ing_tile_desc
  ));

  // the vectors load as the tile's last re leaves the whitening, two cycles after the issue
  a_y_held :
  assert property (@(posedge clk) disable iff (!chk_released) !ing_issue_s2 |=> $stable(ing_tile_y));

  a_y_last_re :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_issue_s2 && !ing_erase_s2 |-> ing_white_valid && ing_white_pos == 2'd3);

  // a prb's entry is back from the store before its first re
  a_zero_read :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_start |-> $past(ws_rd_en && ws_rd_prb == '0));

  a_fetch_back :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_prb_first && !ing_start |-> !ing_fetch_s1);

  a_read_range :
  assert property (@(posedge clk) disable iff (!chk_released) ws_rd_en |-> ws_rd_prb < SLV_NUM_PRB);

  // framing state
  a_modes :
  assert property (@(posedge clk) disable iff (!chk_released)
      !(ing_in_sym_q && ing_erase_q) && !(ing_resync_q && (ing_in_sym_q || ing_erase_q)));

  a_count_range :
  assert property (@(posedge clk) disable iff (!chk_released) ing_in_sym_q |-> ing_sc_q <= SC_LAST);

  a_commit_between :
  assert property (@(posedge clk) disable iff (!chk_released)
      ing_commit_ok |-> !ing_in_sym_q && !ing_erase_q);

endmodule

bind slv_ingest slv_ingest_chk u_ingest_chk (.*);
