module slv_ingest (
    clk,
    rst_n,
    port_en,
    s_re_tvalid,
    s_re_tready,
    s_re_tdata,
    s_re_tlast,
    s_re_tuser,
    slot_strobe,
    symbol_strobe,
    tm_act_valid,
    tm_pend_valid,
    tm_strobe_seen,
    tm_commit,
    tm_act_slot,
    ing_commit_ok,
    ing_ts_sym,
    tm_ts,
    tm_cycle,
    tm_cycle_ts,
    host_in_deadline,
    host_act_table,
    ing_cs_tile,
    ing_cs_alloc,
    cs_tile_valid,
    cs_nrec,
    ing_tile_desc,
    dsp_can_issue,
    ing_issue,
    ing_tile_y,
    ws_rd_en,
    ws_rd_prb,
    ws_rd_entry,
    ws_rd_valid,
    ing_ev_tlast_missing,
    ing_ev_early_end,
    ing_ev_sym_seq,
    ing_ev_erased,
    ing_ev_sym,
    ing_ev_slot,
    ing_ev_late_input,
    ing_ev_li_cause,
    ing_ev_li_sym,
    ing_ev_li_slot,
    ing_ev_irc_mismatch,
    ing_ev_irc_alloc,
    ing_ev_irc_rnti
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_tile_desc.vh"
  `include "slv_events.vh"
  `include "slv_regs.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_re_tvalid;
  output wire s_re_tready;
  input wire [SLV_AXIS_W-1:0] s_re_tdata;
  input wire s_re_tlast;
  input wire [SLV_SYM_W-1:0] s_re_tuser;
  input wire slot_strobe;
  input wire symbol_strobe;
  input wire tm_act_valid;
  input wire tm_pend_valid;
  input wire [SLV_NUM_SYM-1:0] tm_strobe_seen;
  input wire tm_commit;
  input wire [SLV_SLOT_W-1:0] tm_act_slot;
  output wire ing_commit_ok;
  output wire [SLV_SYM_W-1:0] ing_ts_sym;
  input wire [SLV_TIME_W-1:0] tm_ts;
  input wire [SLV_CYCLE_W-1:0] tm_cycle;
  input wire [SLV_CYCLE_W-1:0] tm_cycle_ts;
  input wire [SLV_IN_DEADLINE_W-1:0] host_in_deadline;
  input wire [SLV_ATABLE_W-1:0] host_act_table;
  output wire [SLV_TILE_W-1:0] ing_cs_tile;
  output wire [SLV_ALLOC_W-1:0] ing_cs_alloc;
  input wire cs_tile_valid;
  input wire [SLV_NREC_W-1:0] cs_nrec;
  output wire [SLV_TD_W-1:0] ing_tile_desc;
  input wire dsp_can_issue;
  output wire ing_issue;
  output reg [SLV_TILE_Y_W-1:0] ing_tile_y;
  output wire ws_rd_en;
  output wire [SLV_WS_AW-1:0] ws_rd_prb;
  input wire [SLV_WS_ENTRY_W-1:0] ws_rd_entry;
  input wire ws_rd_valid;
  output reg ing_ev_tlast_missing;
  output reg ing_ev_early_end;
  output reg ing_ev_sym_seq;
  output reg ing_ev_erased;
  output reg [SLV_SYM_W-1:0] ing_ev_sym;
  output reg [SLV_SLOT_W-1:0] ing_ev_slot;
  output reg ing_ev_late_input;
  output reg ing_ev_li_cause;
  output reg [SLV_SYM_W-1:0] ing_ev_li_sym;
  output reg [SLV_SLOT_W-1:0] ing_ev_li_slot;
  output reg ing_ev_irc_mismatch;
  output reg [SLV_ALLOC_W-1:0] ing_ev_irc_alloc;
  output reg [SLV_RNTI_W-1:0] ing_ev_irc_rnti;

  localparam POS_W = 2;
  localparam [POS_W-1:0] POS_LAST = 2'd3;
  localparam [SLV_SC_W-1:0] SC_LAST = SLV_NUM_SC - 1;
  localparam [SLV_SYM_W-1:0] SYM_LAST = SLV_NUM_SYM - 1;
  localparam [SLV_TILE_VEC-1:0] VMASK_FULL = 4'b1111;
  localparam [SLV_TILE_VEC-1:0] VMASK_ODD = 4'b1010;
  localparam SYM_SPACE = 1 << SLV_SYM_W;
  localparam SYM_PAD = SYM_SPACE - SLV_NUM_SYM;
  localparam PRB_SC_W = 4;
  localparam [PRB_SC_W-1:0] PRB_SC_LAST = SLV_SC_PER_PRB - 1;
  localparam [SLV_PRB_W-1:0] PRB_LAST = SLV_NUM_PRB - 1;
  localparam [SLV_NREC_MANT_W-1:0] NREC_MANT_ONE = 1 << SLV_NREC_MANT_FRAC;

  // active table fields
  wire [ SLV_NUM_ALLOC-1:0] ent_valid;
  wire [    SLV_RNTI_W-1:0] ent_rnti                  [0:SLV_NUM_ALLOC-1];
  wire [     SLV_PRB_W-1:0] ent_start_prb             [0:SLV_NUM_ALLOC-1];
  wire [     SLV_PRB_W-1:0] ent_prb_count             [0:SLV_NUM_ALLOC-1];
  wire [     SLV_SYM_W-1:0] ent_start_sym             [0:SLV_NUM_ALLOC-1];
  wire [     SLV_SYM_W-1:0] ent_sym_count             [0:SLV_NUM_ALLOC-1];
  wire [   SLV_NUM_SYM-1:0] ent_dmrs_mask             [0:SLV_NUM_ALLOC-1];
  wire [ SLV_NUM_ALLOC-1:0] ent_dmrs_mode;
  wire [  SLV_LAYERS_W-1:0] ent_layers                [0:SLV_NUM_ALLOC-1];
  wire [     SLV_MOD_W-1:0] ent_mod                   [0:SLV_NUM_ALLOC-1];
  wire [   SLV_SCALE_W-1:0] ent_scale                 [0:SLV_NUM_ALLOC-1];
  wire [SLV_DEADLINE_W-1:0] ent_deadline              [0:SLV_NUM_ALLOC-1];
  wire [ SLV_NUM_ALLOC-1:0] ent_irc;
  wire [ SLV_NUM_ALLOC-1:0] ent_rel;
  reg  [    SLV_TILE_W-1:0] ent_first_q               [0:SLV_NUM_ALLOC-1];
  reg  [    SLV_TILE_W-1:0] ent_last_q                [0:SLV_NUM_ALLOC-1];

  wire [     SLV_SYM_W-1:0] ing_user_sym = s_re_tuser;

  genvar ent_idx;
  generate
    for (ent_idx = 0; ent_idx < SLV_NUM_ALLOC; ent_idx = ent_idx + 1) begin : g_ent
      wire [SLV_AE_W-1:0] ent = host_act_table[ent_idx*SLV_AE_W+:SLV_AE_W];
      wire [SLV_TILE_W-1:0] ent_start_tiles;
      wire [SLV_TILE_W-1:0] ent_end_tiles;
      wire [SLV_SYM_W:0] ent_end_sym;
      wire [SYM_SPACE-1:0] ent_dmrs_pad;

      assign ent_valid[ent_idx] = ent[SLV_AE_VALID_LSB];
      assign ent_rnti[ent_idx] = ent[SLV_AE_RNTI_LSB+:SLV_RNTI_W];
      assign ent_start_prb[ent_idx] = ent[SLV_AE_START_PRB_LSB+:SLV_PRB_W];
      assign ent_prb_count[ent_idx] = ent[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
      assign ent_start_sym[ent_idx] = ent[SLV_AE_START_SYM_LSB+:SLV_SYM_W];
      assign ent_sym_count[ent_idx] = ent[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];
      assign ent_dmrs_mask[ent_idx] = ent[SLV_AE_DMRS_MASK_LSB+:SLV_NUM_SYM];
      assign ent_dmrs_mode[ent_idx] = ent[SLV_AE_DMRS_MODE_LSB];
      assign ent_layers[ent_idx] = ent[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
      assign ent_mod[ent_idx] = ent[SLV_AE_MOD_LSB+:SLV_MOD_W];
      assign ent_scale[ent_idx] = ent[SLV_AE_SCALE_LSB+:SLV_SCALE_W];
      assign ent_deadline[ent_idx] = ent[SLV_AE_DEADLINE_LSB+:SLV_DEADLINE_W];
      assign ent_irc[ent_idx] = ent[SLV_AE_IRC_LSB];

      // data in the symbol offered at the port
      assign ent_dmrs_pad = {{SYM_PAD{1'b0}}, ent_dmrs_mask[ent_idx]};
      assign ent_end_sym = {1'b0, ent_start_sym[ent_idx]} + {1'b0, ent_sym_count[ent_idx]};
      assign ent_rel[ent_idx] = ent_valid[ent_idx]
          && (ing_user_sym >= ent_start_sym[ent_idx])
          && ({1'b0, ing_user_sym} < ent_end_sym)
          && (ent_dmrs_mode[ent_idx] || !ent_dmrs_pad[ing_user_sym]);

      // tile bounds, three tiles per prb
      assign ent_start_tiles = {ent_start_prb[ent_idx], 1'b0} + {1'b0, ent_start_prb[ent_idx]};
      assign ent_end_tiles = {ent_prb_count[ent_idx], 1'b0} + {1'b0, ent_prb_count[ent_idx]}
          + ent_start_tiles - 1'b1;

      // registered copies lag the table by one cycle, which is safe because a
      // symbol's first tile is planned no earlier than two cycles after a commit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_first_q[ent_idx] <= {SLV_TILE_W{1'b0}};
          ent_last_q[ent_idx]  <= {SLV_TILE_W{1'b0}};
        end else begin
          ent_first_q[ent_idx] <= ent_start_tiles;
          ent_last_q[ent_idx]  <= ent_end_tiles;
        end
      end
    end
  endgenerate

  // framing state
  reg ing_resync_q;
  reg ing_in_sym_q;
  reg ing_erase_q;
  reg [SLV_SC_W-1:0] ing_sc_q;
  reg [SLV_SYM_W-1:0] ing_sym_q;
  reg ing_started_q;
  reg [SLV_SYM_W-1:0] ing_last_sym_q;
  reg ing_flush_q;
  reg [SLV_SYM_W-1:0] ing_flush_sym_q;
  reg [SLV_NUM_ALLOC-1:0] ing_rem_q;

  // tile pipeline state
  reg ing_plan_go_q;
  reg ing_look_go_q;
  reg ing_plan_ok_q;
  reg ing_desc_ok_q;
  reg ing_pl_hit_q;
  reg ing_pl_first_q;
  reg ing_pl_last_q;
  reg [SLV_ALLOC_W-1:0] ing_pl_alloc_q;
  reg [SLV_TILE_W-1:0] ing_pl_tile_q;
  reg [SLV_TD_W-1:0] ing_desc_q;

  wire [POS_W-1:0] ing_pos = ing_sc_q[POS_W-1:0];
  wire [SLV_TILE_W-1:0] ing_tile = ing_sc_q[SLV_SC_W-1:POS_W];
  wire ing_final = (ing_sc_q == SC_LAST);
  wire ing_idle = !ing_in_sym_q && !ing_erase_q;

  // symbol start rule
  // indices 14 and 15 carry no data and start without a strobe, so they cannot stall the port
  wire [SYM_SPACE-1:0] ing_strobe_pad = {{SYM_PAD{1'b1}}, tm_strobe_seen};
  wire ing_strobe_ok = ing_strobe_pad[ing_user_sym];
  // index 0 also waits in a strobe cycle and the cycle after it, because the pending table
  // of a slot strobe shows only two cycles later and the symbol would match the old table
  reg ing_strobe_q;
  wire ing_zero_hold = tm_pend_valid || symbol_strobe || ing_strobe_q;
  wire ing_belongs_act = tm_act_valid && (!ing_started_q || ing_user_sym > ing_last_sym_q)
      && !(ing_user_sym == {SLV_SYM_W{1'b0}} && ing_zero_hold);
  wire ing_flush_drop = ing_flush_q && (ing_user_sym == ing_flush_sym_q);
  wire ing_first_wait = s_re_tvalid && ing_idle && !ing_resync_q && !ing_flush_drop;
  wire [SLV_SYM_W-1:0] ing_seq_sym = ing_started_q ? ing_last_sym_q + 1'b1 : {SLV_SYM_W{1'b0}};

  // port
  reg ing_ready;

  always @(*) begin
    if (ing_resync_q) begin
      ing_ready = 1'b1;
    end else if (ing_in_sym_q) begin
      if (ing_user_sym != ing_sym_q) begin
        ing_ready = 1'b0;
      end else if (ing_pos == POS_LAST) begin
        ing_ready = ing_plan_ok_q && (!ing_pl_hit_q || (ing_desc_ok_q && dsp_can_issue));
      end else begin
        ing_ready = 1'b1;
      end
    end else if (ing_erase_q) begin
      ing_ready = 1'b0;
    end else if (ing_flush_drop) begin
      ing_ready = 1'b1;
    end else begin
      ing_ready = ing_belongs_act && ing_strobe_ok;
    end
  end

  assign s_re_tready = port_en && !tm_commit && ing_ready;

  wire ing_accept = s_re_tvalid && s_re_tready;
  wire ing_start = ing_accept && ing_first_wait;
  wire ing_sym_beat = ing_accept && ing_in_sym_q;
  wire ing_tile_end = ing_sym_beat && (ing_pos == POS_LAST);
  wire ing_end_count = ing_sym_beat && ing_final;
  wire ing_ee_index = s_re_tvalid && ing_in_sym_q && (ing_user_sym != ing_sym_q);
  wire ing_ee_tlast = (ing_sym_beat && !ing_final && s_re_tlast) || (ing_start && s_re_tlast);
  wire ing_early_end = ing_ee_index || ing_ee_tlast;

  wire ing_norm_issue = ing_tile_end && ing_pl_hit_q;
  wire ing_erase_issue = ing_erase_q && ing_desc_ok_q && dsp_can_issue;
  assign ing_issue = ing_norm_issue || ing_erase_issue;
  wire                      ing_alloc_done = ing_issue && ing_pl_last_q;

  // next allocation in prb order
  reg     [SLV_ALLOC_W-1:0] ing_next_alloc;
  integer                   alloc_idx;

  always @(*) begin
    ing_next_alloc = {SLV_ALLOC_W{1'b0}};
    for (alloc_idx = SLV_NUM_ALLOC - 1; alloc_idx >= 0; alloc_idx = alloc_idx - 1) begin
      if (ing_rem_q[alloc_idx]) begin
        ing_next_alloc = alloc_idx[SLV_ALLOC_W-1:0];
      end
    end
  end

  wire                  ing_any = |ing_rem_q;
  wire [SLV_TILE_W-1:0] ing_next_first = ent_first_q[ing_next_alloc];
  wire [SLV_TILE_W-1:0] ing_next_last = ent_last_q[ing_next_alloc];
  wire                  ing_reached = (ing_tile >= ing_next_first);
  wire [SLV_TILE_W-1:0] ing_plan_tile = (ing_erase_q && !ing_reached) ? ing_next_first : ing_tile;
  wire                  ing_plan_hit = ing_any && (ing_erase_q || ing_reached);
  wire                  ing_erase_done = ing_erase_q && ing_plan_go_q && !ing_any;

  assign ing_cs_tile  = ing_plan_tile;
  assign ing_cs_alloc = ing_next_alloc;

  // framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_strobe_q <= 1'b0;
    end else begin
      ing_strobe_q <= symbol_strobe;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_resync_q <= 1'b1;
    end else if (symbol_strobe || (ing_accept && ing_resync_q && s_re_tlast)) begin
      ing_resync_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_sym_q   <= 1'b0;
      ing_erase_q    <= 1'b0;
      ing_sc_q       <= {SLV_SC_W{1'b0}};
      ing_sym_q      <= {SLV_SYM_W{1'b0}};
      ing_last_sym_q <= {SLV_SYM_W{1'b0}};
      ing_rem_q      <= {SLV_NUM_ALLOC{1'b0}};
    end else if (ing_start) begin
      ing_in_sym_q   <= !s_re_tlast;
      ing_erase_q    <= s_re_tlast;
      ing_sc_q       <= {{(SLV_SC_W - 1) {1'b0}}, 1'b1};
      ing_sym_q      <= ing_user_sym;
      ing_last_sym_q <= ing_user_sym;
      ing_rem_q      <= ent_rel;
    end else if (ing_end_count) begin
      ing_in_sym_q <= 1'b0;
      ing_sc_q     <= {SLV_SC_W{1'b0}};
      ing_rem_q    <= {SLV_NUM_ALLOC{1'b0}};
    end else if (ing_sym_beat) begin
      ing_sc_q <= ing_sc_q + 1'b1;
      if (s_re_tlast) begin
        ing_in_sym_q <= 1'b0;
        ing_erase_q  <= 1'b1;
      end
      if (ing_alloc_done) begin
        ing_rem_q[ing_pl_alloc_q] <= 1'b0;
      end
    end else if (ing_ee_index) begin
      ing_in_sym_q <= 1'b0;
      ing_erase_q  <= 1'b1;
    end else if (ing_erase_issue) begin
      ing_sc_q <= {ing_pl_tile_q + 1'b1, {POS_W{1'b0}}};
      if (ing_alloc_done) begin
        ing_rem_q[ing_pl_alloc_q] <= 1'b0;
      end
    end else if (ing_erase_done) begin
      ing_erase_q <= 1'b0;
      ing_sc_q    <= {SLV_SC_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_started_q <= 1'b0;
    end else if (tm_commit) begin
      ing_started_q <= 1'b0;
    end else if (ing_start) begin
      ing_started_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_flush_q     <= 1'b0;
      ing_flush_sym_q <= {SLV_SYM_W{1'b0}};
    end else if (ing_end_count && !s_re_tlast) begin
      ing_flush_q     <= 1'b1;
      ing_flush_sym_q <= ing_sym_q;
    end else if (ing_start || (ing_accept && ing_idle && ing_flush_drop && s_re_tlast)) begin
      ing_flush_q <= 1'b0;
    end
  end

  // tile plan, channel lookup and descriptor
  wire ing_replan = ing_start || (ing_tile_end && !ing_final) || ing_early_end || ing_erase_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_plan_go_q <= 1'b0;
      ing_look_go_q <= 1'b0;
      ing_plan_ok_q <= 1'b0;
      ing_desc_ok_q <= 1'b0;
    end else if (ing_replan) begin
      ing_plan_go_q <= 1'b1;
      ing_look_go_q <= 1'b0;
      ing_plan_ok_q <= 1'b0;
      ing_desc_ok_q <= 1'b0;
    end else if (ing_end_count) begin
      ing_plan_go_q <= 1'b0;
      ing_look_go_q <= 1'b0;
      ing_plan_ok_q <= 1'b0;
      ing_desc_ok_q <= 1'b0;
    end else begin
      ing_plan_go_q <= 1'b0;
      ing_look_go_q <= ing_plan_go_q && ing_plan_hit;
      if (ing_plan_go_q) begin
        ing_plan_ok_q <= 1'b1;
      end
      if (ing_look_go_q) begin
        ing_desc_ok_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pl_hit_q   <= 1'b0;
      ing_pl_first_q <= 1'b0;
      ing_pl_last_q  <= 1'b0;
      ing_pl_alloc_q <= {SLV_ALLOC_W{1'b0}};
      ing_pl_tile_q  <= {SLV_TILE_W{1'b0}};
    end else if (ing_plan_go_q) begin
      ing_pl_hit_q   <= ing_plan_hit;
      ing_pl_first_q <= (ing_plan_tile == ing_next_first);
      ing_pl_last_q  <= (ing_plan_tile == ing_next_last);
      ing_pl_alloc_q <= ing_next_alloc;
      ing_pl_tile_q  <= ing_plan_tile;
    end
  end

  // symbol timestamp
  reg                   ing_time_go_q;
  reg [ SLV_TIME_W-1:0] ing_time_q;
  reg [SLV_CYCLE_W-1:0] ing_cycle_q;

  assign ing_ts_sym = ing_sym_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_time_go_q <= 1'b0;
    end else begin
      ing_time_go_q <= ing_start;
    end
  end

  always @(posedge clk) begin
    if (ing_time_go_q) begin
      ing_time_q  <= tm_ts;
      ing_cycle_q <= tm_cycle_ts;
    end
  end

  // prb in stream, its entry and the next prb's
  reg  [     SLV_PRB_W-1:0] ing_prb_q;
  reg  [      PRB_SC_W-1:0] ing_prb_sc_q;
  reg  [SLV_WS_ENTRY_W-1:0] ing_next_entry_q;
  reg                       ing_next_valid_q;
  reg                       ing_ent_valid_q;
  reg  [   SLV_ALLOC_W-1:0] ing_ent_alloc_q;
  reg  [    SLV_WEXP_W-1:0] ing_ent_exp_q;

  // descriptor
  wire [   SYM_SPACE-1:0] ing_pl_dmrs_mask = {{SYM_PAD{1'b0}}, ent_dmrs_mask[ing_pl_alloc_q]};
  wire                    ing_pl_dmrs = ing_pl_dmrs_mask[ing_sym_q];
  wire [SLV_TILE_VEC-1:0] ing_vmask = ing_pl_dmrs ? VMASK_ODD : VMASK_FULL;

  // irc tile check against the committed descriptor, with the entry that the tile's res carry.
  // a tile whose prb has not started yet finds it in the prefetched entry
  wire                      ing_irc_on = ent_irc[ing_pl_alloc_q];
  wire                      ing_prb_ahead = ing_prb_sc_q == {PRB_SC_W{1'b0}};
  wire                      ing_chk_valid = ing_prb_ahead ? ing_next_valid_q : ing_ent_valid_q;
  wire [   SLV_ALLOC_W-1:0] ing_chk_alloc = ing_prb_ahead ?
      ing_next_entry_q[SLV_WS_ALLOC_LSB+:SLV_ALLOC_W] : ing_ent_alloc_q;
  wire [    SLV_WEXP_W-1:0] ing_chk_exp = ing_prb_ahead ?
      ing_next_entry_q[SLV_WS_EXP_LSB+:SLV_WEXP_W] : ing_ent_exp_q;
  wire                      ing_irc_mismatch = !ing_erase_q
      && (ing_irc_on ? (!ing_chk_valid || ing_chk_alloc != ing_pl_alloc_q) : ing_chk_valid);
  reg                       ing_desc_mm_q;

  // an irc tile's whitened noise has variance 2^(2e)
  wire [SLV_NREC_EXP_W-1:0] ing_irc_nrec_exp = -({ing_chk_exp[SLV_WEXP_W-2:0], 1'b0});
  wire [    SLV_NREC_W-1:0] ing_nrec = ing_irc_on ? {ing_irc_nrec_exp, NREC_MANT_ONE} : cs_nrec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_desc_mm_q <= 1'b0;
    end else if (ing_look_go_q) begin
      ing_desc_mm_q <= ing_irc_mismatch;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_desc_q <= {SLV_TD_W{1'b0}};
    end else if (ing_look_go_q) begin
      ing_desc_q[SLV_TD_ALLOC_LSB+:SLV_ALLOC_W]       <= ing_pl_alloc_q;
      ing_desc_q[SLV_TD_RNTI_LSB+:SLV_RNTI_W]         <= ent_rnti[ing_pl_alloc_q];
      ing_desc_q[SLV_TD_LAYERS_LSB+:SLV_LAYERS_W]     <= ent_layers[ing_pl_alloc_q];
      ing_desc_q[SLV_TD_MOD_LSB+:SLV_MOD_W]           <= ent_mod[ing_pl_alloc_q];
      ing_desc_q[SLV_TD_SCALE_LSB+:SLV_SCALE_W]       <= ent_scale[ing_pl_alloc_q];
      ing_desc_q[SLV_TD_NREC_LSB+:SLV_NREC_W]         <= ing_nrec;
      ing_desc_q[SLV_TD_VMASK_LSB+:SLV_TILE_VEC]      <= ing_vmask;
      ing_desc_q[SLV_TD_FIRST_LSB]                    <= ing_pl_first_q;
      ing_desc_q[SLV_TD_LAST_LSB]                     <= ing_pl_last_q;
      ing_desc_q[SLV_TD_SLOT_LSB+:SLV_SLOT_W]         <= tm_act_slot;
      ing_desc_q[SLV_TD_SYM_LSB+:SLV_SYM_W]           <= ing_sym_q;
      ing_desc_q[SLV_TD_TIME_LSB+:SLV_TIME_W]         <= ing_time_q;
      ing_desc_q[SLV_TD_ERASE_LSB]                    <= ing_erase_q || !cs_tile_valid
          || ing_irc_mismatch;
      ing_desc_q[SLV_TD_DEADLINE_LSB+:SLV_DEADLINE_W] <= ent_deadline[ing_pl_alloc_q];
      ing_desc_q[SLV_TD_CYCLE_LSB+:SLV_TD_CYCLE_W]    <= ing_cycle_q;
      ing_desc_q[SLV_TD_TILE_LSB+:SLV_TILE_W]         <= ing_pl_tile_q;
      ing_desc_q[SLV_TD_IRC_LSB]                      <= ing_irc_on;
      ing_desc_q[SLV_TD_WEXP_LSB+:SLV_WEXP_W]         <= ing_irc_on ? ing_chk_exp : {SLV_WEXP_W{1'b0}};
    end
  end

  assign ing_tile_desc = ing_desc_q;

  // whitening store reads, the next prb's entry while a prb streams and prb 0 between symbols
  reg                  ing_fetch_s1;

  wire ing_re_beat = ing_start || ing_sym_beat;
  wire ing_prb_first = ing_start || (ing_sym_beat && ing_prb_sc_q == {PRB_SC_W{1'b0}});
  wire [SLV_PRB_W-1:0] ing_beat_prb = ing_start ? {SLV_PRB_W{1'b0}} : ing_prb_q;
  wire ing_fetch = ing_prb_first && ing_beat_prb != PRB_LAST;
  wire ing_zero_read = !ing_in_sym_q || ing_end_count;

  assign ws_rd_en  = ing_fetch || ing_zero_read;
  assign ws_rd_prb = ing_fetch ? ing_beat_prb + 1'b1 : {SLV_PRB_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_prb_q    <= {SLV_PRB_W{1'b0}};
      ing_prb_sc_q <= {PRB_SC_W{1'b0}};
    end else if (ing_start) begin
      ing_prb_q    <= {SLV_PRB_W{1'b0}};
      ing_prb_sc_q <= {{(PRB_SC_W - 1) {1'b0}}, 1'b1};
    end else if (ing_sym_beat) begin
      if (ing_prb_sc_q == PRB_SC_LAST) begin
        ing_prb_q    <= ing_prb_q + 1'b1;
        ing_prb_sc_q <= {PRB_SC_W{1'b0}};
      end else begin
        ing_prb_sc_q <= ing_prb_sc_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_fetch_s1     <= 1'b0;
      ing_next_valid_q <= 1'b0;
    end else begin
      ing_fetch_s1 <= ing_fetch;
      if (ing_fetch_s1) begin
        ing_next_valid_q <= ws_rd_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_fetch_s1) begin
      ing_next_entry_q <= ws_rd_entry;
    end
  end

  // a symbol's first re takes prb 0 from the read of the cycle before, which saw the bank
  // that the commit made active
  wire [SLV_WS_ENTRY_W-1:0] ing_load_entry = ing_start ? ws_rd_entry : ing_next_entry_q;
  wire                      ing_load_valid = ing_start ? ws_rd_valid : ing_next_valid_q;

  // entry of the prb in stream, carried with its res

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ent_valid_q <= 1'b0;
      ing_ent_alloc_q <= {SLV_ALLOC_W{1'b0}};
      ing_ent_exp_q   <= {SLV_WEXP_W{1'b0}};
    end else if (ing_prb_first) begin
      ing_ent_valid_q <= ing_load_valid;
      ing_ent_alloc_q <= ing_load_entry[SLV_WS_ALLOC_LSB+:SLV_ALLOC_W];
      ing_ent_exp_q   <= ing_load_entry[SLV_WS_EXP_LSB+:SLV_WEXP_W];
    end
  end


  // re whitening, every re of a symbol through the same two stages
  wire                 ing_white_valid;
  wire [SLV_VEC_W-1:0] ing_white_y;
  wire [    POS_W-1:0] ing_white_pos;

  slv_irc_whiten #(
      .TAG_W(POS_W)
  ) u_whiten (
      .clk         (clk),
      .rst_n       (rst_n),
      .wh_in_valid (ing_re_beat),
      .wh_in_y     (s_re_tdata),
      .wh_in_tag   (ing_start ? {POS_W{1'b0}} : ing_pos),
      .wh_in_load  (ing_prb_first),
      .wh_in_en    (ing_load_valid),
      .wh_in_wm    (ing_load_entry[SLV_WS_WM_LSB+:SLV_WM_FLAT_W]),
      .wh_out_valid(ing_white_valid),
      .wh_out_y    (ing_white_y),
      .wh_out_tag  (ing_white_pos)
  );

  // tile vectors, the tile's last re joins the others as it leaves the whitening
  reg [SLV_VEC_W-1:0] ing_buf_q[0:SLV_TILE_VEC-2];
  reg ing_issue_s1;
  reg ing_issue_s2;
  reg ing_erase_s1;
  reg ing_erase_s2;
  reg [SLV_TILE_VEC-1:0] ing_vmask_s1;
  reg [SLV_TILE_VEC-1:0] ing_vmask_s2;
  wire [SLV_TILE_VEC-1:0] ing_desc_vmask = ing_desc_q[SLV_TD_VMASK_LSB+:SLV_TILE_VEC];

  always @(posedge clk) begin
    if (ing_white_valid && ing_white_pos != POS_LAST) begin
      ing_buf_q[ing_white_pos] <= ing_white_y;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_issue_s1 <= 1'b0;
      ing_issue_s2 <= 1'b0;
    end else begin
      ing_issue_s1 <= ing_issue;
      ing_issue_s2 <= ing_issue_s1;
    end
  end

  always @(posedge clk) begin
    if (ing_issue) begin
      ing_erase_s1 <= ing_erase_issue;
      ing_vmask_s1 <= ing_desc_vmask;
    end
    if (ing_issue_s1) begin
      ing_erase_s2 <= ing_erase_s1;
      ing_vmask_s2 <= ing_vmask_s1;
    end
  end

  always @(posedge clk) begin
    if (ing_issue_s2 && ing_erase_s2) begin
      ing_tile_y <= {SLV_TILE_Y_W{1'b0}};
    end else if (ing_issue_s2) begin
      ing_tile_y <= {
        ing_white_y & {SLV_VEC_W{ing_vmask_s2[3]}},
        ing_buf_q[2] & {SLV_VEC_W{ing_vmask_s2[2]}},
        ing_buf_q[1] & {SLV_VEC_W{ing_vmask_s2[1]}},
        ing_buf_q[0] & {SLV_VEC_W{ing_vmask_s2[0]}}
      };
    end
  end

  // events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ev_tlast_missing <= 1'b0;
      ing_ev_early_end     <= 1'b0;
      ing_ev_sym_seq       <= 1'b0;
      ing_ev_erased        <= 1'b0;
      ing_ev_sym           <= {SLV_SYM_W{1'b0}};
      ing_ev_slot          <= {SLV_SLOT_W{1'b0}};
      ing_ev_irc_mismatch  <= 1'b0;
      ing_ev_irc_alloc     <= {SLV_ALLOC_W{1'b0}};
      ing_ev_irc_rnti      <= {SLV_RNTI_W{1'b0}};
    end else begin
      ing_ev_tlast_missing <= ing_end_count && !s_re_tlast;
      ing_ev_early_end     <= ing_early_end;
      ing_ev_sym_seq       <= ing_start && (ing_user_sym != ing_seq_sym);
      ing_ev_erased        <= ing_issue && ing_desc_q[SLV_TD_ERASE_LSB];
      ing_ev_sym           <= ing_start ? ing_user_sym : ing_sym_q;
      ing_ev_slot          <= tm_act_slot;
      ing_ev_irc_mismatch  <= ing_norm_issue && ing_desc_mm_q;
      ing_ev_irc_alloc     <= ing_pl_alloc_q;
      ing_ev_irc_rnti      <= ent_rnti[ing_pl_alloc_q];
    end
  end

  // late input
  wire ing_checked_user = ing_user_sym <= SYM_LAST;
  wire ing_checked_sym = ing_sym_q <= SYM_LAST;
  wire ing_busy = ing_in_sym_q || (ing_erase_q && ing_any);
  wire ing_strobe_now = slot_strobe || symbol_strobe;
  wire ing_li_late0;

  reg ing_li1_start_q;
  reg ing_li1_busy_q;
  reg [SLV_SYM_W-1:0] ing_li1_sym_q;
  reg [SLV_SLOT_W-1:0] ing_li1_slot_q;
  reg [SLV_CYCLE_W-1:0] ing_li1_cycle_q;
  reg ing_li2_start_q;
  reg ing_li2_busy_q;
  reg [SLV_SYM_W-1:0] ing_li2_sym_q;
  reg [SLV_SLOT_W-1:0] ing_li2_slot_q;
  reg [SLV_CYCLE_W-1:0] ing_li2_elapsed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_li1_start_q <= 1'b0;
      ing_li1_busy_q <= 1'b0;
      ing_li1_sym_q <= {SLV_SYM_W{1'b0}};
      ing_li1_slot_q <= {SLV_SLOT_W{1'b0}};
      ing_li1_cycle_q <= {SLV_CYCLE_W{1'b0}};
      ing_li2_start_q <= 1'b0;
      ing_li2_busy_q <= 1'b0;
      ing_li2_sym_q <= {SLV_SYM_W{1'b0}};
      ing_li2_slot_q <= {SLV_SLOT_W{1'b0}};
      ing_li2_elapsed_q <= {SLV_CYCLE_W{1'b0}};
    end else begin
      ing_li1_start_q <= ing_start && ing_checked_user;
      ing_li1_busy_q <= ing_strobe_now && ing_busy && ing_checked_sym;
      ing_li1_sym_q <= ing_start ? ing_user_sym : ing_sym_q;
      ing_li1_slot_q <= tm_act_slot;
      ing_li1_cycle_q <= tm_cycle;
      ing_li2_start_q <= ing_li1_start_q;
      ing_li2_busy_q <= ing_li1_busy_q;
      ing_li2_sym_q <= ing_li1_sym_q;
      ing_li2_slot_q <= ing_li1_slot_q;
      // tm_cycle_ts is the stamp of ing_sym_q, the symbol just started
      ing_li2_elapsed_q <= ing_li1_cycle_q - tm_cycle_ts;
    end
  end

  assign ing_li_late0 = ing_li2_start_q &&
      (ing_li2_elapsed_q > {{(SLV_CYCLE_W - SLV_IN_DEADLINE_W) {1'b0}}, host_in_deadline});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ev_late_input <= 1'b0;
      ing_ev_li_cause   <= 1'b0;
      ing_ev_li_sym     <= {SLV_SYM_W{1'b0}};
      ing_ev_li_slot    <= {SLV_SLOT_W{1'b0}};
    end else begin
      ing_ev_late_input <= ing_li_late0 || ing_li2_busy_q;
      ing_ev_li_cause   <= ing_li2_busy_q;
      ing_ev_li_sym     <= ing_li2_sym_q;
      ing_ev_li_slot    <= ing_li2_slot_q;
    end
  end

  // commit window
  assign ing_commit_ok = ing_idle && (!tm_act_valid
      || (ing_started_q && ing_last_sym_q == SYM_LAST)
      || (ing_first_wait && !ing_belongs_act));

endmodule
