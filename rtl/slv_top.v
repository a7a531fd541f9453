module slv_top (
    input  wire         clk,
    input  wire         rst_n,

    input  wire         s_apb_psel,
    input  wire         s_apb_penable,
    input  wire         s_apb_pwrite,
    input  wire [11:0]  s_apb_paddr,
    input  wire [31:0]  s_apb_pwdata,
    input  wire [3:0]   s_apb_pstrb,
    input  wire [2:0]   s_apb_pprot,
    output wire [31:0]  s_apb_prdata,
    output wire         s_apb_pready,
    output wire         s_apb_pslverr,

    input  wire         s_re_tvalid,
    output wire         s_re_tready,
    input  wire [127:0] s_re_tdata,
    input  wire         s_re_tlast,
    input  wire [3:0]   s_re_tuser,

    input  wire         s_ch_tvalid,
    output wire         s_ch_tready,
    input  wire [127:0] s_ch_tdata,
    input  wire         s_ch_tlast,
    input  wire [45:0]  s_ch_tuser,

    output wire         m_llr_tvalid,
    input  wire         m_llr_tready,
    output wire [127:0] m_llr_tdata,
    output wire [15:0]  m_llr_tkeep,
    output wire         m_llr_tlast,
    output wire [92:0]  m_llr_tuser,

    input  wire         slot_strobe,
    input  wire         symbol_strobe,
    input  wire [63:0]  time_count,

    output wire         irq
);

`include "slv_params.vh"
`include "slv_alloc.vh"
`include "slv_tile_desc.vh"
`include "slv_events.vh"
`include "slv_regs.vh"
`include "slv_stats.vh"
`include "slv_irc.vh"

  // reset and port guard
  wire top_rst_n;
  reg  top_port_en_q;

  slv_sync_reset u_sync_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(top_rst_n)
  );

  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_port_en_q <= 1'b0;
    end else begin
      top_port_en_q <= 1'b1;
    end
  end

  // host and timing
  wire                    tm_capture;
  wire                    tm_commit;
  wire                    tm_commit_due;
  wire                    tm_pend_valid;
  wire                    tm_act_valid;
  wire                    tm_deferred;
  wire [SLV_SLOT_W-1:0]   tm_slot_next;
  wire [SLV_SLOT_W-1:0]   tm_pend_slot;
  wire [SLV_SLOT_W-1:0]   tm_act_slot;
  wire [SLV_NUM_SYM-1:0]  tm_strobe_seen;
  wire [SLV_TIME_W-1:0]   tm_ts;
  wire [SLV_CYCLE_W-1:0]  tm_cycle;
  wire [SLV_CYCLE_W-1:0]  tm_cycle_ts;
  wire [SLV_SLOT_W-1:0]   tm_wr_slot;
  wire                    tm_wr_retag;
  wire                    tm_ev_slot_skipped;
  wire                    host_armed;
  wire                    host_slot_load;
  wire [SLV_SLOT_W-1:0]   host_slot_value;
  wire [SLV_ATABLE_W-1:0] host_act_table;
  wire [SLV_EV_NUM-1:0]   ev_pulse;
  wire [SLV_IN_DEADLINE_W-1:0] host_in_deadline;

  // ingest, channel store, dispatcher
  wire                    ing_commit_ok;
  wire [SLV_SYM_W-1:0]    ing_ts_sym;
  wire [SLV_TILE_W-1:0]   ing_cs_tile;
  wire [SLV_ALLOC_W-1:0]  ing_cs_alloc;
  wire [SLV_TD_W-1:0]     ing_tile_desc;
  wire                    ing_issue;
  wire [SLV_TILE_Y_W-1:0] ing_tile_y;
  wire                    ing_ev_tlast_missing;
  wire                    ing_ev_early_end;
  wire                    ing_ev_sym_seq;
  wire                    ing_ev_erased;
  wire [SLV_SYM_W-1:0]    ing_ev_sym;
  wire [SLV_SLOT_W-1:0]   ing_ev_slot;
  wire                    ing_ev_late_input;
  wire                    ing_ev_li_cause;
  wire [SLV_SYM_W-1:0]    ing_ev_li_sym;
  wire [SLV_SLOT_W-1:0]   ing_ev_li_slot;
  wire                    cs_tile_valid;
  wire [SLV_NREC_W-1:0]   cs_nrec;
  wire [SLV_H_W-1:0]      cs_h;
  wire                    cs_ev_late_chan;
  wire [SLV_ALLOC_W-1:0]  cs_ev_alloc;
  wire [SLV_SLOT_W-1:0]   cs_ev_slot;
  wire                    dsp_can_issue;
  wire                    dsp_cs_rd;
  wire [SLV_TILE_W-1:0]   dsp_cs_tile;
  wire [SLV_NUM_LANE-1:0] dsp_lane_start;
  wire [SLV_H_W-1:0]      dsp_lane_h;
  wire [SLV_TILE_Y_W-1:0] dsp_lane_y;
  wire [SLV_TD_W-1:0]     dsp_lane_desc;
  wire                    dsp_ev_tile;

  // interference rejection
  wire                          host_irc_load_en;
  wire [SLV_IRC_LOAD_SHIFT_W-1:0] host_irc_load_shift;
  wire                          cs_ws_wr_en;
  wire [SLV_WS_AW-1:0]          cs_ws_wr_prb;
  wire [SLV_WS_ENTRY_W-1:0]     cs_ws_wr_entry;
  wire                          cs_ws_clr_en;
  wire [SLV_WS_AW-1:0]          cs_ws_clr_prb;
  wire                          cs_ev_irc_floor;
  wire                          cs_ev_cov_misplaced;
  wire                          cs_irc_hold;
  wire [SLV_BANK_W-1:0]         cs_act_bank;
  wire [SLV_BANK_W-1:0]         cs_wr_bank;

  wire                          ing_ws_rd_en;
  wire [SLV_WS_AW-1:0]          ing_ws_rd_prb;
  wire [SLV_WS_ENTRY_W-1:0]     ws_rd_entry;
  wire                          ws_rd_valid;
  wire                          ing_ev_irc_mismatch;
  wire [SLV_ALLOC_W-1:0]        ing_ev_irc_alloc;
  wire [SLV_RNTI_W-1:0]         ing_ev_irc_rnti;

  // lanes and output
  wire [SLV_NUM_LANE-1:0]               lane_llr_valid;
  wire [SLV_NUM_LANE*SLV_LLR_VEC_W-1:0] lane_llr;
  wire                                  out_beat_ret;
  wire                                  out_tile_ret;

  // quality statistics
  wire [SLV_NUM_LANE-1:0]              lane_st_valid;
  wire [SLV_NUM_LANE*SLV_ST_REC_W-1:0] lane_st_rec;
  wire [SLV_ST_WORD_W-1:0]             host_st_rd_word;
  wire                                 host_st_ack;
  wire [SLV_APB_DW-1:0]                st_rd_data;
  wire                                 st_ready;
  wire                                 st_waiting;
  wire [SLV_SLOT_W-1:0]                st_front_slot;
  wire [SLV_ST_SEQ_W-1:0]              st_seq;
  wire                                 st_ev_publish;
  wire                                 st_ev_overrun;
  wire [SLV_EV_DROP_W-1:0]             st_ev_drop;
  wire                                 st_ev_drop_log;
  wire [SLV_ALLOC_W-1:0]               st_ev_drop_alloc;
  wire [SLV_SLOT_W-1:0]                st_ev_drop_slot;
  wire                                  out_ev_late_output;
  wire [SLV_ALLOC_W-1:0]                out_ev_alloc;
  wire [SLV_RNTI_W-1:0]                 out_ev_rnti;
  wire [SLV_SLOT_W-1:0]                 out_ev_slot;
  wire [SLV_SYM_W-1:0]                  out_ev_sym;

  assign ev_pulse[SLV_EV_SLOT_SKIPPED]  = tm_ev_slot_skipped;
  assign ev_pulse[SLV_EV_LATE_CHAN]     = cs_ev_late_chan;
  assign ev_pulse[SLV_EV_TLAST_MISSING] = ing_ev_tlast_missing;
  assign ev_pulse[SLV_EV_EARLY_END]     = ing_ev_early_end;
  assign ev_pulse[SLV_EV_SYM_SEQ]       = ing_ev_sym_seq;
  assign ev_pulse[SLV_EV_ERASED_TILE]   = ing_ev_erased;
  assign ev_pulse[SLV_EV_TILE_ISSUED]   = dsp_ev_tile;
  assign ev_pulse[SLV_EV_LATE_INPUT]    = ing_ev_late_input;
  assign ev_pulse[SLV_EV_LATE_OUTPUT]   = out_ev_late_output;
  assign ev_pulse[SLV_EV_IRC_FLOOR]     = cs_ev_irc_floor;
  assign ev_pulse[SLV_EV_IRC_MISMATCH]  = ing_ev_irc_mismatch;
  assign ev_pulse[SLV_EV_COV_MISPLACED] = cs_ev_cov_misplaced;

  slv_host u_host (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .port_en        (top_port_en_q),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .tm_capture     (tm_capture),
      .tm_commit      (tm_commit),
      .tm_pend_valid  (tm_pend_valid),
      .tm_act_valid   (tm_act_valid),
      .tm_deferred    (tm_deferred),
      .tm_slot_next   (tm_slot_next),
      .tm_pend_slot   (tm_pend_slot),
      .tm_act_slot    (tm_act_slot),
      .host_armed     (host_armed),
      .host_slot_load (host_slot_load),
      .host_slot_value(host_slot_value),
      .host_act_table (host_act_table),
      .ev_pulse       (ev_pulse),
      .time_count     (time_count),
      .ing_ev_sym     (ing_ev_sym),
      .ing_ev_slot    (ing_ev_slot),
      .ing_ev_li_cause(ing_ev_li_cause),
      .ing_ev_li_sym  (ing_ev_li_sym),
      .ing_ev_li_slot (ing_ev_li_slot),
      .cs_ev_alloc    (cs_ev_alloc),
      .cs_ev_slot     (cs_ev_slot),
      .out_ev_alloc   (out_ev_alloc),
      .out_ev_rnti    (out_ev_rnti),
      .out_ev_slot    (out_ev_slot),
      .out_ev_sym     (out_ev_sym),
      .host_in_deadline(host_in_deadline),
      .host_st_rd_word(host_st_rd_word),
      .host_st_ack    (host_st_ack),
      .st_rd_data     (st_rd_data),
      .st_ready       (st_ready),
      .st_waiting     (st_waiting),
      .st_front_slot  (st_front_slot),
      .st_seq         (st_seq),
      .st_ev_publish  (st_ev_publish),
      .st_ev_overrun  (st_ev_overrun),
      .st_ev_drop     (st_ev_drop),
      .st_ev_drop_log (st_ev_drop_log),
      .st_ev_drop_alloc(st_ev_drop_alloc),
      .st_ev_drop_slot(st_ev_drop_slot),
      .ing_ev_irc_alloc(ing_ev_irc_alloc),
      .ing_ev_irc_rnti(ing_ev_irc_rnti),
      .host_irc_load_en(host_irc_load_en),
      .host_irc_load_shift(host_irc_load_shift),
      .irq            (irq)
  );

  slv_timing u_timing (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .slot_strobe       (slot_strobe),
      .symbol_strobe     (symbol_strobe),
      .time_count        (time_count),
      .host_armed        (host_armed),
      .host_slot_load    (host_slot_load),
      .host_slot_value   (host_slot_value),
      .tm_capture        (tm_capture),
      .tm_commit         (tm_commit),
      .tm_commit_due     (tm_commit_due),
      .tm_pend_valid     (tm_pend_valid),
      .tm_act_valid      (tm_act_valid),
      .tm_deferred       (tm_deferred),
      .tm_slot_next      (tm_slot_next),
      .tm_pend_slot      (tm_pend_slot),
      .tm_act_slot       (tm_act_slot),
      .ing_commit_ok     (ing_commit_ok),
      .cs_irc_hold       (cs_irc_hold),
      .tm_strobe_seen    (tm_strobe_seen),
      .ing_ts_sym        (ing_ts_sym),
      .tm_ts             (tm_ts),
      .tm_cycle          (tm_cycle),
      .tm_cycle_ts       (tm_cycle_ts),
      .tm_wr_slot        (tm_wr_slot),
      .tm_wr_retag       (tm_wr_retag),
      .tm_ev_slot_skipped(tm_ev_slot_skipped)
  );

  slv_ingest u_ingest (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .port_en             (top_port_en_q),
      .s_re_tvalid         (s_re_tvalid),
      .s_re_tready         (s_re_tready),
      .s_re_tdata          (s_re_tdata),
      .s_re_tlast          (s_re_tlast),
      .s_re_tuser          (s_re_tuser),
      .slot_strobe         (slot_strobe),
      .symbol_strobe       (symbol_strobe),
      .tm_act_valid        (tm_act_valid),
      .tm_pend_valid       (tm_pend_valid),
      .tm_strobe_seen      (tm_strobe_seen),
      .tm_commit           (tm_commit),
      .tm_act_slot         (tm_act_slot),
      .ing_commit_ok       (ing_commit_ok),
      .ing_ts_sym          (ing_ts_sym),
      .tm_ts               (tm_ts),
      .tm_cycle            (tm_cycle),
      .tm_cycle_ts         (tm_cycle_ts),
      .host_in_deadline    (host_in_deadline),
      .host_act_table      (host_act_table),
      .ing_cs_tile         (ing_cs_tile),
      .ing_cs_alloc        (ing_cs_alloc),
      .cs_tile_valid       (cs_tile_valid),
      .cs_nrec             (cs_nrec),
      .ing_tile_desc       (ing_tile_desc),
      .dsp_can_issue       (dsp_can_issue),
      .ing_issue           (ing_issue),
      .ing_tile_y          (ing_tile_y),
      .ws_rd_en            (ing_ws_rd_en),
      .ws_rd_prb           (ing_ws_rd_prb),
      .ws_rd_entry         (ws_rd_entry),
      .ws_rd_valid         (ws_rd_valid),
      .ing_ev_tlast_missing(ing_ev_tlast_missing),
      .ing_ev_early_end    (ing_ev_early_end),
      .ing_ev_sym_seq      (ing_ev_sym_seq),
      .ing_ev_erased       (ing_ev_erased),
      .ing_ev_sym          (ing_ev_sym),
      .ing_ev_slot         (ing_ev_slot),
      .ing_ev_late_input   (ing_ev_late_input),
      .ing_ev_li_cause     (ing_ev_li_cause),
      .ing_ev_li_sym       (ing_ev_li_sym),
      .ing_ev_li_slot      (ing_ev_li_slot),
      .ing_ev_irc_mismatch (ing_ev_irc_mismatch),
      .ing_ev_irc_alloc    (ing_ev_irc_alloc),
      .ing_ev_irc_rnti     (ing_ev_irc_rnti)
  );

  slv_chan_store u_chan_store (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .port_en        (top_port_en_q),
      .s_ch_tvalid    (s_ch_tvalid),
      .s_ch_tready    (s_ch_tready),
      .s_ch_tdata     (s_ch_tdata),
      .s_ch_tlast     (s_ch_tlast),
      .s_ch_tuser     (s_ch_tuser),
      .tm_wr_slot     (tm_wr_slot),
      .tm_wr_retag    (tm_wr_retag),
      .tm_commit_due  (tm_commit_due),
      .tm_commit      (tm_commit),
      .ing_cs_tile    (ing_cs_tile),
      .ing_cs_alloc   (ing_cs_alloc),
      .cs_tile_valid  (cs_tile_valid),
      .cs_nrec        (cs_nrec),
      .dsp_cs_rd      (dsp_cs_rd),
      .dsp_cs_tile    (dsp_cs_tile),
      .cs_h           (cs_h),
      .cs_ev_late_chan(cs_ev_late_chan),
      .cs_ev_alloc    (cs_ev_alloc),
      .cs_ev_slot     (cs_ev_slot),
      .host_irc_load_en(host_irc_load_en),
      .host_irc_load_shift(host_irc_load_shift),
      .cs_ws_wr_en    (cs_ws_wr_en),
      .cs_ws_wr_prb   (cs_ws_wr_prb),
      .cs_ws_wr_entry (cs_ws_wr_entry),
      .cs_ws_clr_en   (cs_ws_clr_en),
      .cs_ws_clr_prb  (cs_ws_clr_prb),
      .cs_ev_irc_floor(cs_ev_irc_floor),
      .cs_ev_cov_misplaced(cs_ev_cov_misplaced),
      .cs_irc_hold    (cs_irc_hold),
      .cs_act_bank    (cs_act_bank),
      .cs_wr_bank     (cs_wr_bank)
  );

  // whitening store, its bank roles are the channel store's
  slv_irc_store u_irc_store (
      .clk        (clk),
      .rst_n      (top_rst_n),
      .ws_act_bank(cs_act_bank),
      .ws_wr_bank (cs_wr_bank),
      .ws_swap    (tm_commit),
      .ws_retag   (tm_wr_retag),
      .ws_wr_en   (cs_ws_wr_en),
      .ws_wr_prb  (cs_ws_wr_prb),
      .ws_wr_entry(cs_ws_wr_entry),
      .ws_clr_en  (cs_ws_clr_en),
      .ws_clr_prb (cs_ws_clr_prb),
      .ws_rd_en   (ing_ws_rd_en),
      .ws_rd_prb  (ing_ws_rd_prb),
      .ws_rd_entry(ws_rd_entry),
      .ws_rd_valid(ws_rd_valid)
  );

  slv_dispatch u_dispatch (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .ing_tile_desc (ing_tile_desc),
      .dsp_can_issue (dsp_can_issue),
      .ing_issue     (ing_issue),
      .ing_tile_y    (ing_tile_y),
      .dsp_cs_rd     (dsp_cs_rd),
      .dsp_cs_tile   (dsp_cs_tile),
      .cs_h          (cs_h),
      .dsp_lane_start(dsp_lane_start),
      .dsp_lane_h    (dsp_lane_h),
      .dsp_lane_y    (dsp_lane_y),
      .dsp_lane_desc (dsp_lane_desc),
      .out_beat_ret  (out_beat_ret),
      .out_tile_ret  (out_tile_ret),
      .dsp_ev_tile   (dsp_ev_tile)
  );

  // detection lanes
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < SLV_NUM_LANE; lane_idx = lane_idx + 1) begin : g_lane
      slv_lane u_lane (
          .clk           (clk),
          .rst_n         (top_rst_n),
          .lane_start    (dsp_lane_start[lane_idx]),
          .lane_h        (dsp_lane_h),
          .lane_y        (dsp_lane_y),
          .lane_desc     (dsp_lane_desc),
          .lane_llr_valid(lane_llr_valid[lane_idx]),
          .lane_llr      (lane_llr[lane_idx*SLV_LLR_VEC_W+:SLV_LLR_VEC_W]),
          .lane_st_valid (lane_st_valid[lane_idx]),
          .lane_st_rec   (lane_st_rec[lane_idx*SLV_ST_REC_W+:SLV_ST_REC_W])
      );
    end
  endgenerate

  slv_output u_output (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .port_en       (top_port_en_q),
      .dsp_lane_start(dsp_lane_start),
      .dsp_lane_desc (dsp_lane_desc),
      .lane_llr_valid(lane_llr_valid),
      .lane_llr      (lane_llr),
      .m_llr_tvalid  (m_llr_tvalid),
      .m_llr_tready  (m_llr_tready),
      .m_llr_tdata   (m_llr_tdata),
      .m_llr_tkeep   (m_llr_tkeep),
      .m_llr_tlast   (m_llr_tlast),
      .m_llr_tuser   (m_llr_tuser),
      .out_beat_ret  (out_beat_ret),
      .out_tile_ret  (out_tile_ret),
      .tm_cycle      (tm_cycle),
      .out_ev_late_output(out_ev_late_output),
      .out_ev_alloc  (out_ev_alloc),
      .out_ev_rnti   (out_ev_rnti),
      .out_ev_slot   (out_ev_slot),
      .out_ev_sym    (out_ev_sym)
  );

  slv_stats u_stats (
      .clk            (clk),
      .rst_n          (top_rst_n),
      .lane_st_valid  (lane_st_valid),
      .lane_st_rec    (lane_st_rec),
      .tm_commit      (tm_commit),
      .tm_act_slot    (tm_act_slot),
      .host_act_table (host_act_table),
      .host_st_rd_word(host_st_rd_word),
      .host_st_ack    (host_st_ack),
      .st_rd_data     (st_rd_data),
      .st_ready       (st_ready),
      .st_waiting     (st_waiting),
      .st_front_slot  (st_front_slot),
      .st_seq         (st_seq),
      .st_ev_publish  (st_ev_publish),
      .st_ev_overrun  (st_ev_overrun),
      .st_ev_drop     (st_ev_drop),
      .st_ev_drop_log (st_ev_drop_log),
      .st_ev_drop_alloc(st_ev_drop_alloc),
      .st_ev_drop_slot(st_ev_drop_slot)
  );

endmodule
