// disable iff samples the reset that the design uses asynchronously
/* verilator lint_off SYNCASYNCNET */
module slv_host_chk (
    clk,
    rst_n,
    port_en,
    s_apb_psel,
    s_apb_penable,
    s_apb_pready,
    s_apb_pslverr,
    tm_capture,
    tm_commit,
    host_slot_load,
    irq,
    host_irq_status_q,
    host_irq_mask_q,
    host_alloc_count_q,
    host_act_table,
    host_pend_table,
    s_apb_pwrite,
    s_apb_paddr,
    host_access,
    host_sel_d,
    host_sel_q,
    host_word_q,
    host_st_ack,
    host_pop,
    host_log_valid,
    host_log_level,
    host_log_kept,
    host_log_lost,
    host_log_popped,
    host_head_time,
    host_evlog_lost_q,
    st_ev_drop,
    host_cnt_clear,
    host_cnt
);

  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_events.vh"
  `include "slv_regs.vh"

  localparam NUM_SEL = 19;
  localparam LOST_W = 4;

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire tm_capture;
  input wire tm_commit;
  input wire host_slot_load;
  input wire irq;
  input wire [SLV_NUM_IRQ-1:0] host_irq_status_q;
  input wire [SLV_NUM_IRQ-1:0] host_irq_mask_q;
  input wire [SLV_ALLOC_CNT_W-1:0] host_alloc_count_q;
  input wire [SLV_ATABLE_W-1:0] host_act_table;
  input wire [SLV_ATABLE_W-1:0] host_pend_table;
  input wire s_apb_pwrite;
  input wire [SLV_APB_AW-1:0] s_apb_paddr;
  input wire host_access;
  input wire [NUM_SEL-1:0] host_sel_d;
  input wire [NUM_SEL-1:0] host_sel_q;
  input wire [SLV_ST_WORD_W-1:0] host_word_q;
  input wire host_st_ack;
  input wire host_pop;
  input wire [SLV_LOG_NUM_KIND-1:0] host_log_valid;
  input wire [SLV_ELS_LEVEL_W-1:0] host_log_level;
  input wire [LOST_W-1:0] host_log_kept;
  input wire [LOST_W-1:0] host_log_lost;
  input wire host_log_popped;
  input wire [SLV_TIME_W-1:0] host_head_time;
  input wire host_evlog_lost_q;
  input wire [SLV_EV_DROP_W-1:0] st_ev_drop;
  input wire [SLV_NUM_CNT-1:0] host_cnt_clear;
  input wire [SLV_CNT_SLOTS*SLV_CNT_W-1:0] host_cnt;

  // checks arm at the first reset, because the state before it is random
  wire chk_armed_q;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed_q),
      .released()
  );

  wire [LOST_W-1:0] arrivals = $countones(host_log_valid);
  wire [SLV_ELS_LEVEL_W-1:0] level_after = host_log_level + host_log_kept - host_log_popped;

  // apb requester behaviour
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  // responses
  a_ready_is_port_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) s_apb_pready == port_en);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // timing controller contract
  a_capture_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !(tm_capture && tm_commit));

  a_slot_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_slot_load |=> !host_slot_load);

  // register invariants
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      irq == |(host_irq_status_q & host_irq_mask_q));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_alloc_count_q <= SLV_NUM_ALLOC);

  // registered decode
  a_decode_at_access :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_access |-> host_sel_q == host_sel_d && host_word_q == s_apb_paddr[9:2]);

  a_decode_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) $onehot0(host_sel_q));

  a_stats_ack_in_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_st_ack |-> host_access && s_apb_pwrite && !s_apb_pslverr);

  // event log
  a_log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_log_level <= SLV_LOG_DEPTH);

  a_log_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_log_level == $past(
      level_after
  ));

  a_log_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_log_popped == (host_pop && host_log_level != 0));

  a_log_all_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      arrivals == host_log_kept + host_log_lost);

  a_log_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_log_lost != 0 |-> level_after == SLV_LOG_DEPTH);

  a_log_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_log_lost != 0 |=> host_evlog_lost_q && host_irq_status_q[SLV_IRQ_EVLOG_LOST]);

  a_log_stamps_monotone :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      host_log_popped && host_log_level > 1 |=> host_head_time >= $past(
      host_head_time
  ));

  // dropped statistics records
  wire [SLV_CNT_W-1:0] drop_count = host_cnt[SLV_CNT_STATS_DROPPED*SLV_CNT_W+:SLV_CNT_W];

  a_drop_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      st_ev_drop != 0 |=> host_irq_status_q[SLV_IRQ_STATS_DROPPED]);

  a_drop_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      !host_cnt_clear[SLV_CNT_STATS_DROPPED] && 64'(drop_count) + 64'(st_ev_drop) < 64'hFFFF_FFFF |=>
      drop_count == $past(drop_count) + $past(32'(st_ev_drop)));

  a_drop_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      !host_cnt_clear[SLV_CNT_STATS_DROPPED] && 64'(drop_count) + 64'(st_ev_drop) >= 64'hFFFF_FFFF |=>
      drop_count == 32'hFFFF_FFFF);

  // every active entry passed validation
  genvar entry_idx;
  genvar prev_idx;
  generate
    for (entry_idx = 0; entry_idx < SLV_NUM_ALLOC; entry_idx = entry_idx + 1) begin : g_entry
      wire [SLV_AE_W-1:0] entry = host_act_table[entry_idx*SLV_AE_W+:SLV_AE_W];
      wire [SLV_AE_W-1:0] pend = host_pend_table[entry_idx*SLV_AE_W+:SLV_AE_W];
      wire [SLV_PRB_W-1:0] start_prb = entry[SLV_AE_START_PRB_LSB+:SLV_PRB_W];
      wire [SLV_PRB_W-1:0] pend_start_prb = pend[SLV_AE_START_PRB_LSB+:SLV_PRB_W];
      wire [SLV_LAYERS_W-1:0] layers = entry[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
      wire [SLV_PRB_W:0] prb_end = entry[SLV_AE_START_PRB_LSB+:SLV_PRB_W] +
          entry[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
      wire [SLV_PRB_W:0] pend_end = pend[SLV_AE_START_PRB_LSB+:SLV_PRB_W] +
          pend[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
      wire [SLV_SYM_W:0] sym_end = entry[SLV_AE_START_SYM_LSB+:SLV_SYM_W] +
          entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];

      a_active_entry_valid :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
          entry[SLV_AE_VALID_LSB] |-> layers >= 1 && layers <= SLV_NUM_LAYER &&
          entry[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W] != 0 && prb_end <= SLV_NUM_PRB &&
          entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W] != 0 && sym_end <= SLV_NUM_SYM);

      a_inactive_entry_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !entry[SLV_AE_VALID_LSB] |-> entry == 0);

      // order against every earlier entry, the pending ones valid or not
      for (prev_idx = 0; prev_idx < entry_idx; prev_idx = prev_idx + 1) begin : g_prev
        a_active_sorted :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
            entry[SLV_AE_VALID_LSB] && g_entry[prev_idx].entry[SLV_AE_VALID_LSB] |->
            start_prb >= g_entry[prev_idx].prb_end);

        // the commit is registered here because verilator 5.052 mixes up the state of |=>
        // between instances of a loop whose range follows the outer loop
        reg below_earlier_q;

        always @(posedge clk) begin
          below_earlier_q <= tm_commit && pend[SLV_AE_VALID_LSB] &&
              g_entry[prev_idx].pend[SLV_AE_VALID_LSB] && pend_start_prb < g_entry[prev_idx].pend_end;
        end

        a_commit_refuses_below_earlier :
        assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
            below_earlier_q |-> !entry[SLV_AE_VALID_LSB]);
      end
    end
  endgenerate

endmodule

bind slv_host slv_host_chk u_host_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_en           (port_en),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .tm_capture        (tm_capture),
    .tm_commit         (tm_commit),
    .host_slot_load    (host_slot_load),
    .irq               (irq),
    .host_irq_status_q (host_irq_status_q),
    .host_irq_mask_q   (host_irq_mask_q),
    .host_alloc_count_q(host_alloc_count_q),
    .host_act_table    (host_act_table),
    .host_pend_table   (u_tables.tab_pend),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .host_access       (host_access),
    .host_sel_d        (host_sel_d),
    .host_sel_q        (host_sel_q),
    .host_word_q       (host_word_q),
    .host_st_ack       (host_st_ack),
    .host_pop          (host_pop),
    .host_log_valid    (host_log_valid),
    .host_log_level    (host_log_level),
    .host_log_kept     (host_log_kept),
    .host_log_lost     (host_log_lost),
    .host_log_popped   (host_log_popped),
    .host_head_time    (host_head_time),
    .host_evlog_lost_q (host_evlog_lost_q),
    .st_ev_drop        (st_ev_drop),
    .host_cnt_clear    (host_cnt_clear),
    .host_cnt          (host_cnt)
);
