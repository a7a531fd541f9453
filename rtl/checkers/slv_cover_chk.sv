module slv_cover_chk (
    clk,
    rst_n,
    port_en,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pready,
    s_apb_pslverr,
    s_re_tvalid,
    s_re_tready,
    s_re_tuser,
    s_re_tlast,
    s_ch_tvalid,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tkeep,
    slot_strobe,
    host_act_table,
    tm_pend_valid,
    tm_commit,
    tm_ev_slot_skipped,
    ing_commit_ok,
    ing_start,
    ing_in_sym_q,
    ing_sym_q,
    ing_issue,
    ing_norm_issue,
    ing_erase_issue,
    ing_tile_desc,
    cs_wait,
    cs_pkt_q,
    dsp_beats,
    dsp_beat_ready,
    dsp_side_ready,
    tm_act_slot,
    tm_cycle,
    tm_cycle_ts,
    host_in_deadline,
    ing_ev_late_input,
    ing_ev_li_cause,
    log_valid,
    log_level,
    log_kept,
    log_lost,
    log_popped,
    lane_st_valid,
    lane_st_rec,
    acc_push,
    acc_clear,
    acc_clear_set,
    pg_place,
    host_st_ack,
    st_waiting,
    st_ev_publish,
    st_ev_overrun,
    st_ev_drop,
    st_ev_drop_log,
    ev_pulse,
    host_irc_load_en,
    cs_ws_wr_en,
    cs_ws_clr_en,
    commit_due,
    cs_irc_hold,
    irc_open
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_tile_desc.vh"
  `include "slv_regs.vh"
  `include "slv_events.vh"
  `include "slv_stats.vh"
  /* verilator lint_on UNUSEDPARAM */

  // records of one cycle, at most the seven kinds
  localparam LOG_COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [SLV_APB_AW-1:0] s_apb_paddr;
  input wire [SLV_APB_DW-1:0] s_apb_pwdata;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire s_re_tvalid;
  input wire s_re_tready;
  input wire [SLV_SYM_W-1:0] s_re_tuser;
  input wire s_re_tlast;
  input wire s_ch_tvalid;
  input wire m_llr_tvalid;
  input wire m_llr_tready;
  input wire [SLV_KEEP_W-1:0] m_llr_tkeep;
  input wire slot_strobe;
  input wire [SLV_ATABLE_W-1:0] host_act_table;
  input wire tm_pend_valid;
  input wire tm_commit;
  input wire tm_ev_slot_skipped;
  input wire ing_commit_ok;
  input wire ing_start;
  input wire ing_in_sym_q;
  input wire [SLV_SYM_W-1:0] ing_sym_q;
  input wire ing_issue;
  input wire ing_norm_issue;
  input wire ing_erase_issue;
  input wire [SLV_TD_W-1:0] ing_tile_desc;
  input wire cs_wait;
  input wire cs_pkt_q;
  input wire [SLV_BEATS_W-1:0] dsp_beats;
  input wire dsp_beat_ready;
  input wire dsp_side_ready;
  // byte lane 1 and the slot parity are all that the covers need
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_APB_DW/8-1:0] s_apb_pstrb;
  input wire [SLV_SLOT_W-1:0] tm_act_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_CYCLE_W-1:0] tm_cycle;
  input wire [SLV_CYCLE_W-1:0] tm_cycle_ts;
  input wire [SLV_IN_DEADLINE_W-1:0] host_in_deadline;
  input wire ing_ev_late_input;
  input wire ing_ev_li_cause;
  input wire [SLV_LOG_NUM_KIND-1:0] log_valid;
  input wire [SLV_ELS_LEVEL_W-1:0] log_level;
  input wire [LOG_COUNT_W-1:0] log_kept;
  input wire [LOG_COUNT_W-1:0] log_lost;
  input wire log_popped;
  input wire [SLV_NUM_LANE-1:0] lane_st_valid;
  // only the descriptor fields of the records are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_NUM_LANE*SLV_ST_REC_W-1:0] lane_st_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_NUM_LANE-1:0] acc_push;
  input wire acc_clear;
  input wire acc_clear_set;
  input wire pg_place;
  input wire host_st_ack;
  input wire st_waiting;
  input wire st_ev_publish;
  input wire st_ev_overrun;
  input wire [SLV_EV_DROP_W-1:0] st_ev_drop;
  input wire st_ev_drop_log;
  input wire [SLV_EV_NUM-1:0] ev_pulse;
  input wire host_irc_load_en;
  input wire cs_ws_wr_en;
  input wire cs_ws_clr_en;
  input wire commit_due;
  input wire cs_irc_hold;
  input wire irc_open;

  localparam [SLV_SYM_W-1:0] LAST_SYM = SLV_NUM_SYM - 1;
  localparam [SLV_TILE_VEC-1:0] VMASK_ODD = 4'b1010;
  localparam [SLV_BEATS_W-1:0] FULL_TILE_BEATS = 8;
  localparam [SLV_ELS_LEVEL_W-1:0] LOG_FULL = SLV_LOG_DEPTH;
  localparam [SLV_PERM_W-1:0] PERM_REVERSED = {3'd1, 3'd0, 3'd3, 3'd2, 3'd5, 3'd4, 3'd7, 3'd6};
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] LANE_SPACING = SLV_ISSUE_SPACING;
  localparam DRAIN_W = 9;
  localparam [DRAIN_W-1:0] DRAIN_LAST = SLV_ST_DRAIN;

  wire chk_armed;
  wire chk_on;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  assign chk_on = rst_n && chk_armed;

  // fields of the issued tile
  wire [SLV_LAYERS_W-1:0] tile_layers = ing_tile_desc[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W];
  wire [SLV_MOD_W-1:0] tile_mod = ing_tile_desc[SLV_TD_MOD_LSB+:SLV_MOD_W];
  wire [SLV_ALLOC_W-1:0] tile_alloc = ing_tile_desc[SLV_TD_ALLOC_LSB+:SLV_ALLOC_W];
  wire [SLV_SLOT_W-1:0] tile_slot = ing_tile_desc[SLV_TD_SLOT_LSB+:SLV_SLOT_W];
  wire [SLV_SYM_W-1:0] tile_sym = ing_tile_desc[SLV_TD_SYM_LSB+:SLV_SYM_W];
  wire [SLV_TILE_VEC-1:0] tile_vmask = ing_tile_desc[SLV_TD_VMASK_LSB+:SLV_TILE_VEC];
  wire tile_erase = ing_tile_desc[SLV_TD_ERASE_LSB];
  wire tile_live = ing_issue && !tile_erase;

  // previous detected tile
  reg                    prev_valid_q;
  reg [SLV_LAYERS_W-1:0] prev_layers_q;
  reg [   SLV_MOD_W-1:0] prev_mod_q;
  reg [ SLV_ALLOC_W-1:0] prev_alloc_q;
  reg [  SLV_SLOT_W-1:0] prev_slot_q;
  reg [   SLV_SYM_W-1:0] prev_sym_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (tile_live) begin
      prev_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tile_live) begin
      prev_layers_q <= tile_layers;
      prev_mod_q    <= tile_mod;
      prev_alloc_q  <= tile_alloc;
      prev_slot_q   <= tile_slot;
      prev_sym_q    <= tile_sym;
    end
  end

  wire next_alloc_same_symbol = tile_live && prev_valid_q && tile_alloc != prev_alloc_q &&
      tile_slot == prev_slot_q && tile_sym == prev_sym_q;

  // active entries with a dmrs symbol at the offered index and no data in it
  wire [SLV_NUM_ALLOC-1:0] dmrs_without_data;

  genvar entry_idx;
  generate
    for (entry_idx = 0; entry_idx < SLV_NUM_ALLOC; entry_idx = entry_idx + 1) begin : g_entry
      wire [SLV_AE_W-1:0] entry = host_act_table[entry_idx*SLV_AE_W+:SLV_AE_W];
      wire [SLV_SYM_W-1:0] start_sym = entry[SLV_AE_START_SYM_LSB+:SLV_SYM_W];
      wire [SLV_SYM_W:0] end_sym = start_sym + entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];
      wire [SLV_NUM_SYM-1:0] dmrs_mask = entry[SLV_AE_DMRS_MASK_LSB+:SLV_NUM_SYM];

      assign dmrs_without_data[entry_idx] = entry[SLV_AE_VALID_LSB] && !entry[SLV_AE_DMRS_MODE_LSB] &&
          s_re_tuser >= start_sym && {1'b0, s_re_tuser} < end_sym && |(dmrs_mask >> s_re_tuser);
    end
  endgenerate

  // port and framing state at the last edge before a reset
  reg before_rst_n_q;
  reg before_in_sym_q;
  reg before_in_pkt_q;

  always @(posedge clk) begin
    before_rst_n_q  <= rst_n;
    before_in_sym_q <= ing_in_sym_q;
    before_in_pkt_q <= cs_pkt_q;
  end

  wire reset_edge = !rst_n && before_rst_n_q;

  // deadlines, cycles from the condition of a late input to its pulse
  wire [SLV_CYCLE_W-1:0] li_elapsed = tm_cycle - tm_cycle_ts - SLV_EV_LI_LAT;
  wire [SLV_CYCLE_W-1:0] li_first_late = {{(SLV_CYCLE_W - SLV_IN_DEADLINE_W) {1'b0}}, host_in_deadline} + 1'b1;
  wire re_last_handshake = s_re_tvalid && s_re_tready && s_re_tlast;

  // event log access meeting an arrival or a loss
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr;
  wire lost_clear = apb_done && s_apb_pwrite && s_apb_paddr == SLV_REG_EVLOG_STATUS && s_apb_pstrb[1] &&
      s_apb_pwdata[SLV_ELS_LOST];
  wire page_read = apb_done && !s_apb_pwrite && s_apb_paddr >= SLV_REG_STATS_BASE;

  // statistics record fields per lane
  wire [SLV_NUM_LANE-1:0] rec_set;
  wire [SLV_NUM_LANE-1:0] rec_erase;
  wire [SLV_NUM_LANE-1:0] rec_reversed;
  wire [SLV_NUM_LANE*SLV_ALLOC_W-1:0] rec_alloc;

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < SLV_NUM_LANE; lane_idx = lane_idx + 1) begin : g_lane
      wire [SLV_ST_REC_W-1:0] rec = lane_st_rec[lane_idx*SLV_ST_REC_W+:SLV_ST_REC_W];

      assign rec_set[lane_idx] = rec[SLV_ST_SLOT_LSB];
      assign rec_erase[lane_idx] = rec[SLV_ST_ERASE_LSB];
      assign rec_reversed[lane_idx] = rec[SLV_ST_PERM_LSB+:SLV_PERM_W] == PERM_REVERSED;
      assign rec_alloc[lane_idx*SLV_ALLOC_W+:SLV_ALLOC_W] = rec[SLV_ST_ALLOC_LSB+:SLV_ALLOC_W];
    end
  endgenerate

  // accumulated record of the lowest lane
  reg                   push_any;
  reg [ SLV_LANE_W-1:0] push_lane;
  reg [SLV_ALLOC_W:0]   push_key;
  integer               push_idx;

  always @(*) begin
    push_any  = 1'b0;
    push_lane = {SLV_LANE_W{1'b0}};
    push_key  = {(SLV_ALLOC_W + 1) {1'b0}};
    for (push_idx = SLV_NUM_LANE - 1; push_idx >= 0; push_idx = push_idx - 1) begin
      if (acc_push[push_idx]) begin
        push_any  = 1'b1;
        push_lane = push_idx[SLV_LANE_W-1:0];
        push_key  = {rec_set[push_idx], rec_alloc[push_idx*SLV_ALLOC_W+:SLV_ALLOC_W]};
      end
    end
  end

  // the record before, its lane and entry, and whether it followed its own predecessor the same way
  reg                  last_push_q;
  reg [     GAP_W-1:0] push_gap_q;
  reg [SLV_LANE_W-1:0] last_lane_q;
  reg [SLV_LANE_W-1:0] older_lane_q;
  reg [ SLV_ALLOC_W:0] last_key_q;
  reg                  last_stepped_q;

  wire push_stepped = push_any && last_push_q && push_gap_q == LANE_SPACING && push_key == last_key_q &&
      push_lane != last_lane_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_push_q    <= 1'b0;
      push_gap_q     <= {GAP_W{1'b0}};
      last_stepped_q <= 1'b0;
    end else if (push_any) begin
      last_push_q    <= 1'b1;
      push_gap_q     <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      last_stepped_q <= push_stepped;
    end else if (push_gap_q != {GAP_W{1'b1}}) begin
      push_gap_q <= push_gap_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push_any) begin
      last_lane_q  <= push_lane;
      older_lane_q <= last_lane_q;
      last_key_q   <= push_key;
    end
  end

  // drain after a commit: ending set, cycle count, ending set's records seen
  reg               drain_q;
  reg               drain_set_q;
  reg [DRAIN_W-1:0] drain_count_q;
  reg               drain_ending_q;

  wire push_ending = drain_q && |(acc_push & (drain_set_q ? rec_set : ~rec_set));
  wire push_other = drain_q && |(acc_push & (drain_set_q ? ~rec_set : rec_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q        <= 1'b0;
      drain_set_q    <= 1'b0;
      drain_count_q  <= {DRAIN_W{1'b0}};
      drain_ending_q <= 1'b0;
    end else if (tm_commit) begin
      drain_q        <= 1'b1;
      drain_set_q    <= tm_act_slot[0];
      drain_count_q  <= {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      drain_ending_q <= 1'b0;
    end else if (drain_q) begin
      drain_q        <= drain_count_q != DRAIN_LAST;
      drain_count_q  <= drain_count_q + 1'b1;
      drain_ending_q <= drain_ending_q || push_ending;
    end
  end

  // sets holding accumulated records that no page has cleared yet
  reg [SLV_ST_SETS-1:0] partial_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= {SLV_ST_SETS{1'b0}};
    end else begin
      partial_q[0] <= (partial_q[0] && !(acc_clear && !acc_clear_set)) || |(acc_push & ~rec_set);
      partial_q[1] <= (partial_q[1] && !(acc_clear && acc_clear_set)) || |(acc_push & rec_set);
    end
  end

  // waiting flag of the cycle before
  reg waiting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= st_waiting;
    end
  end

  // log and statistics state at the last edge before a reset
  reg [SLV_ELS_LEVEL_W-1:0] before_log_level_q;
  reg                       before_partial_q;

  always @(posedge clk) begin
    before_log_level_q <= log_level;
    before_partial_q   <= |partial_q;
  end

  // completed write to a shadow table word
  wire shadow_write = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr &&
      s_apb_paddr >= SLV_REG_SHADOW_BASE && s_apb_paddr < SLV_REG_ACTIVE_BASE;

  // layers and modulation of detected tiles
  c_l1_qpsk :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd1 && tile_mod == SLV_MOD_QPSK);

  c_l1_qam16 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd1 && tile_mod == SLV_MOD_QAM16);

  c_l1_qam64 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd1 && tile_mod == SLV_MOD_QAM64);

  c_l1_qam256 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd1 && tile_mod == SLV_MOD_QAM256);

  c_l2_qpsk :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd2 && tile_mod == SLV_MOD_QPSK);

  c_l2_qam16 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd2 && tile_mod == SLV_MOD_QAM16);

  c_l2_qam64 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd2 && tile_mod == SLV_MOD_QAM64);

  c_l2_qam256 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd2 && tile_mod == SLV_MOD_QAM256);

  c_l3_qpsk :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd3 && tile_mod == SLV_MOD_QPSK);

  c_l3_qam16 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd3 && tile_mod == SLV_MOD_QAM16);

  c_l3_qam64 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd3 && tile_mod == SLV_MOD_QAM64);

  c_l3_qam256 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd3 && tile_mod == SLV_MOD_QAM256);

  c_l4_qpsk :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd4 && tile_mod == SLV_MOD_QPSK);

  c_l4_qam16 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd4 && tile_mod == SLV_MOD_QAM16);

  c_l4_qam64 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd4 && tile_mod == SLV_MOD_QAM64);

  c_l4_qam256 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_layers == 3'd4 && tile_mod == SLV_MOD_QAM256);

  c_tile_eight_beats :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && dsp_beats == FULL_TILE_BEATS);

  // adjacent allocations in one symbol
  c_next_alloc_layers :
  cover property (@(posedge clk) disable iff (!chk_on) next_alloc_same_symbol && tile_layers != prev_layers_q);

  c_next_alloc_mod :
  cover property (@(posedge clk) disable iff (!chk_on) next_alloc_same_symbol && tile_mod != prev_mod_q);

  // dmrs symbols
  c_dmrs_mode0 :
  cover property (@(posedge clk) disable iff (!chk_on) ing_start && |dmrs_without_data);

  c_dmrs_mode1 :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && tile_vmask == VMASK_ODD);

  // partial last beats, four, eight and twelve llrs
  c_keep_4 :
  cover property (@(posedge clk) disable iff (!chk_on) m_llr_tvalid && m_llr_tready && m_llr_tkeep == 16'h000f);

  c_keep_8 :
  cover property (@(posedge clk) disable iff (!chk_on) m_llr_tvalid && m_llr_tready && m_llr_tkeep == 16'h00ff);

  c_keep_12 :
  cover property (@(posedge clk) disable iff (!chk_on) m_llr_tvalid && m_llr_tready && m_llr_tkeep == 16'h0fff);

  // erasures
  c_erased_no_estimates :
  cover property (@(posedge clk) disable iff (!chk_on) ing_norm_issue && tile_erase);

  c_erased_early_end :
  cover property (@(posedge clk) disable iff (!chk_on) ing_erase_issue);

  // table commit
  c_shadow_write_at_strobe :
  cover property (@(posedge clk) disable iff (!chk_on) slot_strobe && shadow_write);

  c_commit_deferred_sym13 :
  cover property (@(posedge clk) disable iff (!chk_on)
      tm_pend_valid && !ing_commit_ok && ing_in_sym_q && ing_sym_q == LAST_SYM);

  c_commit_sym0_waiting :
  cover property (@(posedge clk) disable iff (!chk_on) tm_commit && s_re_tvalid && s_re_tuser == '0);

  c_slot_skipped :
  cover property (@(posedge clk) disable iff (!chk_on) tm_ev_slot_skipped);

  // flow control
  c_channel_held_ahead :
  cover property (@(posedge clk) disable iff (!chk_on) port_en && s_ch_tvalid && cs_wait);

  c_credit_stops_re :
  cover property (@(posedge clk) disable iff (!chk_on)
      s_re_tvalid && !s_re_tready && ing_in_sym_q && s_re_tuser == ing_sym_q &&
      !(dsp_beat_ready && dsp_side_ready));

  // late input on its boundary cycles
  c_late_input_after_deadline :
  cover property (@(posedge clk) disable iff (!chk_on)
      ing_ev_late_input && !ing_ev_li_cause && li_elapsed == li_first_late);

  c_late_input_strobe_at_last_beat :
  cover property (@(posedge clk) disable iff (!chk_on)
      ing_ev_late_input && ing_ev_li_cause && $past(re_last_handshake, SLV_EV_LI_LAT));

  // each record kind entering the event log
  c_log_late_input :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_LATE_INPUT-1] && log_lost == '0);

  c_log_late_output :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_LATE_OUTPUT-1] && log_lost == '0);

  c_log_slot_skipped :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_SLOT_SKIPPED-1] && log_lost == '0);

  c_log_late_chan :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_LATE_CHAN-1] && log_lost == '0);

  c_log_tlast_missing :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_TLAST_MISSING-1] && log_lost == '0);

  c_log_early_end :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_EARLY_END-1] && log_lost == '0);

  c_log_sym_seq :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_SYM_SEQ-1] && log_lost == '0);

  c_log_stats_dropped :
  cover property (@(posedge clk) disable iff (!chk_on) log_valid[SLV_LOG_STATS_DROPPED-1] && log_lost == '0);

  // several records of one cycle, the log full, a record lost
  c_log_two_records :
  cover property (@(posedge clk) disable iff (!chk_on) log_kept == 4'd2);

  c_log_three_records :
  cover property (@(posedge clk) disable iff (!chk_on) log_kept == 4'd3);

  c_log_full :
  cover property (@(posedge clk) disable iff (!chk_on) log_level == LOG_FULL);

  c_log_two_for_last_place :
  cover property (@(posedge clk) disable iff (!chk_on) log_kept == 4'd1 && log_lost == 4'd1);

  // accesses meeting an arrival or a loss
  c_log_pop_last_meets_arrival :
  cover property (@(posedge clk) disable iff (!chk_on) log_popped && log_level == 1 && log_kept != '0);

  c_log_pop_full_meets_arrival :
  cover property (@(posedge clk) disable iff (!chk_on) log_popped && log_level == LOG_FULL && log_kept != '0);

  c_log_lost_meets_clear :
  cover property (@(posedge clk) disable iff (!chk_on) lost_clear && log_lost != '0);

  // statistics records
  c_stats_set0_record :
  cover property (@(posedge clk) disable iff (!chk_on) |(acc_push & ~rec_set));

  c_stats_set1_record :
  cover property (@(posedge clk) disable iff (!chk_on) |(acc_push & rec_set));

  c_stats_erased_record :
  cover property (@(posedge clk) disable iff (!chk_on) |(lane_st_valid & rec_erase));

  c_stats_reversed_perm :
  cover property (@(posedge clk) disable iff (!chk_on) |(lane_st_valid & rec_reversed));

  c_stats_three_lanes_one_alloc :
  cover property (@(posedge clk) disable iff (!chk_on)
      push_stepped && last_stepped_q && push_lane != older_lane_q);

  c_stats_drain_next_slot :
  cover property (@(posedge clk) disable iff (!chk_on) push_other && drain_ending_q);

  // statistics pages
  c_stats_publish :
  cover property (@(posedge clk) disable iff (!chk_on) st_ev_publish);

  c_stats_page_waits :
  cover property (@(posedge clk) disable iff (!chk_on) st_waiting && !waiting_q);

  c_stats_overrun :
  cover property (@(posedge clk) disable iff (!chk_on) st_ev_overrun);

  // dropped records
  c_stats_record_dropped :
  cover property (@(posedge clk) disable iff (!chk_on) st_ev_drop != '0);

  c_stats_dropped_same_slot :
  cover property (@(posedge clk) disable iff (!chk_on) st_ev_drop != '0 && !st_ev_drop_log);

  c_stats_release_at_place :
  cover property (@(posedge clk) disable iff (!chk_on) pg_place && host_st_ack);

  c_stats_read_at_place :
  cover property (@(posedge clk) disable iff (!chk_on) pg_place && page_read);

  // interference rejection
  reg prev_irc_q;

  always @(posedge clk) begin
    if (tile_live) begin
      prev_irc_q <= ing_tile_desc[SLV_TD_IRC_LSB];
    end
  end

  c_irc_tile :
  cover property (@(posedge clk) disable iff (!chk_on) tile_live && ing_tile_desc[SLV_TD_IRC_LSB]);

  c_irc_after_plain :
  cover property (@(posedge clk) disable iff (!chk_on)
      tile_live && ing_tile_desc[SLV_TD_IRC_LSB] && prev_valid_q && !prev_irc_q);

  c_irc_loaded_tile :
  cover property (@(posedge clk) disable iff (!chk_on)
      tile_live && ing_tile_desc[SLV_TD_IRC_LSB] && host_irc_load_en);

  c_irc_mismatch :
  cover property (@(posedge clk) disable iff (!chk_on) ev_pulse[SLV_EV_IRC_MISMATCH]);

  c_irc_floor :
  cover property (@(posedge clk) disable iff (!chk_on) ev_pulse[SLV_EV_IRC_FLOOR]);

  c_cov_misplaced :
  cover property (@(posedge clk) disable iff (!chk_on) ev_pulse[SLV_EV_COV_MISPLACED]);

  c_ws_write :
  cover property (@(posedge clk) disable iff (!chk_on) cs_ws_wr_en);

  c_ws_clear :
  cover property (@(posedge clk) disable iff (!chk_on) cs_ws_clr_en);

  // a due commit held by whole prbs, and a commit that abandons a partly taken prb
  c_irc_commit_held :
  cover property (@(posedge clk) disable iff (!chk_on) commit_due && cs_irc_hold);

  c_irc_commit_abandon :
  cover property (@(posedge clk) disable iff (!chk_on) tm_commit && irc_open);

  // resets, counted from the first clock edge in reset
  c_reset_mid_symbol :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_in_sym_q);

  c_reset_mid_packet :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_in_pkt_q);

  c_reset_apb_access :
  cover property (@(posedge clk) disable iff (!chk_armed) !rst_n && s_apb_psel);

  c_reset_with_records :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_log_level_q != '0);

  c_reset_partial_sums :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_partial_q);

endmodule

bind slv_top slv_cover_chk u_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_en           (top_port_en_q),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pstrb       (s_apb_pstrb),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .s_re_tvalid       (s_re_tvalid),
    .s_re_tready       (s_re_tready),
    .s_re_tuser        (s_re_tuser),
    .s_re_tlast        (s_re_tlast),
    .s_ch_tvalid       (s_ch_tvalid),
    .m_llr_tvalid      (m_llr_tvalid),
    .m_llr_tready      (m_llr_tready),
    .m_llr_tkeep       (m_llr_tkeep),
    .slot_strobe       (slot_strobe),
    .host_act_table    (host_act_table),
    .tm_pend_valid     (tm_pend_valid),
    .tm_commit         (tm_commit),
    .tm_ev_slot_skipped(tm_ev_slot_skipped),
    .ing_commit_ok     (ing_commit_ok),
    .ing_start         (u_ingest.ing_start),
    .ing_in_sym_q      (u_ingest.ing_in_sym_q),
    .ing_sym_q         (u_ingest.ing_sym_q),
    .ing_issue         (ing_issue),
    .ing_norm_issue    (u_ingest.ing_norm_issue),
    .ing_erase_issue   (u_ingest.ing_erase_issue),
    .ing_tile_desc     (ing_tile_desc),
    .cs_wait           (u_chan_store.cs_wait),
    .cs_pkt_q          (u_chan_store.cs_pkt_q),
    .dsp_beats         (u_dispatch.dsp_beats),
    .dsp_beat_ready    (u_dispatch.dsp_beat_ready),
    .dsp_side_ready    (u_dispatch.dsp_side_ready),
    .tm_act_slot       (tm_act_slot),
    .tm_cycle          (tm_cycle),
    .tm_cycle_ts       (tm_cycle_ts),
    .host_in_deadline  (host_in_deadline),
    .ing_ev_late_input (ing_ev_late_input),
    .ing_ev_li_cause   (ing_ev_li_cause),
    .log_valid         (u_host.u_evlog.log_valid),
    .log_level         (u_host.u_evlog.log_level),
    .log_kept          (u_host.u_evlog.log_kept),
    .log_lost          (u_host.u_evlog.log_lost),
    .log_popped        (u_host.u_evlog.log_popped),
    .lane_st_valid     (lane_st_valid),
    .lane_st_rec       (lane_st_rec),
    .acc_push          (u_stats.u_acc.acc_push),
    .acc_clear         (u_stats.u_acc.acc_clear),
    .acc_clear_set     (u_stats.u_acc.acc_clear_set),
    .pg_place          (u_stats.u_page.pg_place),
    .host_st_ack       (host_st_ack),
    .st_waiting        (st_waiting),
    .st_ev_publish     (st_ev_publish),
    .st_ev_overrun     (st_ev_overrun),
    .st_ev_drop        (st_ev_drop),
    .st_ev_drop_log    (st_ev_drop_log),
    .ev_pulse          (ev_pulse),
    .host_irc_load_en  (host_irc_load_en),
    .cs_ws_wr_en       (cs_ws_wr_en),
    .cs_ws_clr_en      (cs_ws_clr_en),
    .commit_due        (tm_commit_due),
    .cs_irc_hold       (cs_irc_hold),
    .irc_open          (u_chan_store.u_irc.irc_open)
);
