`include "../checkers/slv_chk_arm.sv"

module slv_cover_chk (
    clk,
    rst_n,
    port_en,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pready,
    s_apb_pslverr,
    s_re_tvalid,
    s_re_tready,
    s_re_tuser,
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
    dsp_side_ready
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_tile_desc.vh"
  `include "slv_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [SLV_APB_AW-1:0] s_apb_paddr;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire s_re_tvalid;
  input wire s_re_tready;
  input wire [SLV_SYM_W-1:0] s_re_tuser;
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

  localparam [SLV_SYM_W-1:0] LAST_SYM = SLV_NUM_SYM - 1;
  localparam [SLV_TILE_VEC-1:0] VMASK_ODD = 4'b1010;
  localparam [SLV_BEATS_W-1:0] FULL_TILE_BEATS = 8;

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

  // resets, counted from the first clock edge in reset
  c_reset_mid_symbol :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_in_sym_q);

  c_reset_mid_packet :
  cover property (@(posedge clk) disable iff (!chk_armed) reset_edge && before_in_pkt_q);

  c_reset_apb_access :
  cover property (@(posedge clk) disable iff (!chk_armed) !rst_n && s_apb_psel);

endmodule

bind slv_top slv_cover_chk u_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_en           (top_port_en_q),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .s_re_tvalid       (s_re_tvalid),
    .s_re_tready       (s_re_tready),
    .s_re_tuser        (s_re_tuser),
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
    .dsp_side_ready    (u_dispatch.dsp_side_ready)
);
