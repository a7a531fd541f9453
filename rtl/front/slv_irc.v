module slv_irc (
    clk,
    rst_n,
    irc_in_valid,
    irc_in_ready,
    irc_in_data,
    irc_in_user,
    irc_in_last,
    irc_load_en,
    irc_load_shift,
    irc_abandon,
    irc_out_valid,
    irc_out_ready,
    irc_out_data,
    irc_out_user,
    irc_out_last,
    irc_out_keep,
    irc_whole,
    irc_drain_slot,
    ws_wr_en,
    ws_wr_prb,
    ws_wr_entry,
    ws_clr_en,
    ws_clr_prb,
    irc_ev_floor,
    irc_ev_misplaced
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire irc_in_valid;
  output wire irc_in_ready;
  input wire [SLV_AXIS_W-1:0] irc_in_data;
  input wire [SLV_CH_USER_W-1:0] irc_in_user;
  input wire irc_in_last;
  input wire irc_load_en;
  input wire [SLV_IRC_LOAD_SHIFT_W-1:0] irc_load_shift;
  input wire irc_abandon;
  output wire irc_out_valid;
  input wire irc_out_ready;
  output wire [SLV_AXIS_W-1:0] irc_out_data;
  output wire [SLV_CH_USER_W-1:0] irc_out_user;
  output wire irc_out_last;
  output wire irc_out_keep;
  output wire irc_whole;
  output wire [SLV_SLOT_W-1:0] irc_drain_slot;
  output wire ws_wr_en;
  output wire [SLV_WS_AW-1:0] ws_wr_prb;
  output wire [SLV_WS_ENTRY_W-1:0] ws_wr_entry;
  output wire ws_clr_en;
  output wire [SLV_WS_AW-1:0] ws_clr_prb;
  output wire irc_ev_floor;
  output wire irc_ev_misplaced;


  localparam PRB_BEATS = SLV_TILES_PER_PRB * SLV_NUM_ANT;
  localparam BEAT_W = 4;
  localparam ROW_W = 2;
  localparam RUN_W = 2;
  localparam CELL_W = SLV_CPLX_W;
  localparam COL_W = SLV_NUM_ANT * CELL_W;
  localparam DIV3_MUL = 683;
  localparam DIV3_SHIFT = 11;
  localparam DIV3_W = SLV_TILE_W + DIV3_SHIFT;
  localparam [RUN_W-1:0] RUN_PAIR = 2'd2;
  localparam [RUN_W-1:0] RUN_MAX = 2'd3;
  localparam [BEAT_W-1:0] BEAT_LAST = PRB_BEATS - 1;
  localparam [BEAT_W-1:0] BEAT_FULL = PRB_BEATS;
  localparam [ROW_W-1:0] ROW_LAST = 2'd3;
  localparam [1:0] PHASE_LAST = 2'd2;
  localparam [SLV_PRB_W-1:0] LAST_PRB = SLV_NUM_PRB - 1;
  localparam NAME_W = SLV_TILE_W + 2;
  localparam [NAME_W-1:0] NAME_STEP = SLV_TILES_PER_PRB;

  // beat fields
  wire irc_in_sop = irc_in_user[SLV_CU_SOP_LSB];
  wire irc_in_cov = irc_in_user[SLV_CU_COV_LSB];
  wire [SLV_TILE_W-1:0] irc_in_tile = irc_in_user[SLV_CU_TILE_LSB+:SLV_TILE_W];
  wire [SLV_CEXP_W-1:0] irc_in_cexp = irc_in_user[SLV_CU_CEXP_LSB+:SLV_CEXP_W];

  // first prb of a packet, tile / 3 by a constant multiply that is exact below 1024
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIV3_W-1:0] irc_tile_scaled = irc_in_tile * DIV3_MUL[DIV3_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLV_PRB_W-1:0] irc_sop_prb = irc_tile_scaled[DIV3_SHIFT+:SLV_PRB_W];
  wire [1:0] irc_sop_phase = irc_in_tile[1:0] - irc_sop_prb[1:0] - {irc_sop_prb[0], 1'b0};
  wire irc_sop_over = (irc_sop_prb > LAST_PRB);

  // input side state
  reg irc_pkt_q;
  reg irc_plain_q;
  reg [RUN_W-1:0] irc_run_q;
  reg [BEAT_W-1:0] irc_beats_q;
  reg irc_bad_q;
  reg irc_eng_q;
  reg irc_first_q;
  reg irc_skew_q;
  reg [SLV_PRB_W-1:0] irc_prb_q;
  reg irc_over_q;
  reg [ROW_W-1:0] irc_row_q;
  reg [1:0] irc_phase_q;
  reg [SLV_CH_USER_W-1:0] irc_pkt_user_q;
  reg [SLV_TILES_PER_PRB-1:0] irc_free_q;
  reg irc_eng_pend_q;
  reg [NAME_W-1:0] irc_expect_q;
  reg irc_discard_q;
  reg irc_spoil_q;

  // drain side state
  reg irc_drain_q;
  reg irc_taken_q;
  reg irc_rec_bad_q;
  reg irc_rec_first_q;
  reg irc_rec_last_q;
  reg irc_rec_over_q;
  reg [SLV_PRB_W-1:0] irc_rec_prb_q;
  reg [SLV_CH_USER_W-1:0] irc_rec_user_q;
  reg [BEAT_W-1:0] irc_issue_q;
  reg [BEAT_W-1:0] irc_wb_q;
  reg [BEAT_W-1:0] irc_emit_q;

  // covariance beats name their prb by its first tile. The expected first tile is kept wider
  // than the tile field and stops past 2047, so a name never wraps round to a later prb.
  wire [NAME_W-1:0] irc_name = {{(NAME_W - SLV_TILE_W) {1'b0}}, irc_in_tile};
  wire irc_name_before = (irc_name < irc_expect_q);
  wire irc_name_after = (irc_name >= irc_expect_q + NAME_STEP);
  wire irc_name_exact = (irc_name == irc_expect_q);

  // a tile beat carries its own tile, the expected first tile plus the tiles taken before it
  wire [NAME_W-1:0] irc_tile_expect = irc_expect_q + {{(NAME_W - 2) {1'b0}}, irc_beats_q[BEAT_W-1:ROW_W]};
  wire irc_tile_wrong = (irc_name != irc_tile_expect);

  // beat classes
  wire irc_open = (irc_run_q != {RUN_W{1'b0}}) || (irc_beats_q != {BEAT_W{1'b0}});
  wire irc_mid = (irc_beats_q != {BEAT_W{1'b0}});
  wire irc_in_irc = irc_in_sop ? irc_in_cov : irc_pkt_q;
  wire irc_pass = !irc_in_irc && !irc_open;
  wire irc_skip = irc_pkt_q && !irc_in_sop && irc_in_cov && !irc_mid && irc_name_after;
  wire irc_cut = (irc_pkt_q && (irc_in_sop ? irc_open : (irc_in_cov && irc_mid))) || irc_skip;
  wire irc_cov_beat = irc_in_irc && irc_in_cov && !irc_cut;
  wire irc_tile_beat = irc_in_irc && !irc_in_cov && !irc_cut;
  wire irc_stray = irc_in_sop ? 1'b0 : (irc_in_cov ? irc_name_before : irc_discard_q);

  // a prb is good with exactly one covariance pair that names it, in an aligned packet
  wire irc_pair_ok = (irc_run_q == RUN_PAIR) && !irc_skew_q && !irc_spoil_q;
  wire irc_tile_first = !irc_mid;
  wire irc_eng_start_want = irc_tile_beat && !irc_stray && irc_tile_first && irc_pair_ok;
  wire [SLV_TILES_PER_PRB:0] irc_free_pad = {1'b0, irc_free_q};
  wire irc_slot_free = irc_free_pad[irc_beats_q[BEAT_W-1:ROW_W]];
  wire irc_close_beat = irc_in_last || (irc_beats_q == BEAT_LAST);

  // readiness by beat class, closing a prb waits for a free drain record
  reg irc_take;

  always @(*) begin
    if (irc_cov_beat || (irc_tile_beat && irc_stray)) begin
      irc_take = !irc_in_last || !irc_drain_q;
    end else if (irc_tile_beat) begin
      irc_take = irc_slot_free && (!irc_eng_start_want || !irc_eng_pend_q)
          && (!irc_close_beat || !irc_drain_q);
    end else begin
      irc_take = 1'b0;
    end
  end

  assign irc_in_ready = irc_pass ? (irc_out_ready && !irc_drain_q) : irc_take;

  wire irc_acc = irc_in_valid && irc_in_ready;
  wire irc_acc_pass = irc_acc && irc_pass;
  wire irc_acc_cov = irc_acc && irc_cov_beat && !irc_stray;
  wire irc_acc_tile = irc_acc && irc_tile_beat && !irc_stray;
  wire irc_acc_stray = irc_acc && !irc_pass && irc_stray;
  wire irc_eng_start = irc_acc_tile && irc_eng_start_want;

  // a prb closes at a cut or a skip, which leave the beat waiting, at its twelfth tile beat or
  // at tlast
  wire irc_close_cut = irc_in_valid && irc_cut && !irc_drain_q;
  wire irc_close_take = ((irc_acc_cov || irc_acc_stray) && irc_in_last)
      || (irc_acc_tile && irc_close_beat);
  wire irc_close = irc_close_cut || irc_close_take;
  wire irc_close_good = irc_acc_tile && !irc_tile_first && !irc_bad_q && !irc_tile_wrong
      && (irc_beats_q == BEAT_LAST);
  wire irc_close_bad = !irc_close_good;

  // packet framing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_pkt_q   <= 1'b0;
      irc_plain_q <= 1'b0;
      irc_skew_q  <= 1'b0;
      irc_first_q <= 1'b0;
    end else begin
      if (irc_acc_pass) begin
        irc_pkt_q   <= 1'b0;
        irc_plain_q <= (irc_in_sop || irc_plain_q) && !irc_in_last;
      end else if (irc_acc && irc_in_sop) begin
        irc_pkt_q   <= !irc_in_last;
        irc_plain_q <= 1'b0;
        irc_skew_q  <= (irc_sop_phase != 2'd0);
      end else if (irc_acc && irc_in_last) begin
        irc_pkt_q <= 1'b0;
      end
      if (irc_acc && irc_in_sop && !irc_pass) begin
        irc_first_q <= 1'b1;
      end else if (irc_close) begin
        irc_first_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (irc_acc && irc_in_sop && !irc_pass) begin
      irc_pkt_user_q <= irc_in_user;
    end
  end

  wire [SLV_NVAR_W-1:0] irc_pkt_nvar = irc_pkt_user_q[SLV_CU_NVAR_LSB+:SLV_NVAR_W];

  // first tile of the expected prb, and the beats discarded after a covariance beat that names
  // a prb already emitted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_expect_q  <= {NAME_W{1'b0}};
      irc_discard_q <= 1'b0;
    end else begin
      if (irc_acc && irc_in_sop && !irc_pass) begin
        irc_expect_q <= irc_name;
      end else if (irc_close && !irc_expect_q[NAME_W-1]) begin
        irc_expect_q <= irc_expect_q + NAME_STEP;
      end
      if (irc_acc && !irc_pass && irc_in_cov) begin
        irc_discard_q <= irc_stray;
      end
    end
  end

  // covariance run and tile beats of the open prb
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_run_q   <= {RUN_W{1'b0}};
      irc_beats_q <= {BEAT_W{1'b0}};
      irc_bad_q   <= 1'b0;
      irc_eng_q   <= 1'b0;
      irc_spoil_q <= 1'b0;
    end else if (irc_close) begin
      irc_run_q   <= {RUN_W{1'b0}};
      irc_beats_q <= {BEAT_W{1'b0}};
      irc_bad_q   <= 1'b0;
      irc_eng_q   <= 1'b0;
      irc_spoil_q <= 1'b0;
    end else if (irc_acc_cov) begin
      irc_run_q   <= (irc_run_q == RUN_MAX) ? RUN_MAX : irc_run_q + 1'b1;
      irc_spoil_q <= irc_spoil_q || (!irc_in_sop && !irc_name_exact);
    end else if (irc_acc_tile) begin
      irc_beats_q <= irc_beats_q + 1'b1;
      if (irc_tile_first) begin
        irc_bad_q <= !irc_pair_ok || irc_tile_wrong;
        irc_eng_q <= irc_eng_start;
      end else begin
        irc_bad_q <= irc_bad_q || irc_tile_wrong;
      end
    end else if (irc_abandon && irc_open) begin
      irc_bad_q   <= 1'b1;
      irc_spoil_q <= 1'b1;
    end
  end

  // prb index, shared by the irc prbs and the tiles of a plain packet
  wire irc_plain_beat = irc_acc_pass && (irc_in_sop || irc_plain_q);
  wire [ROW_W-1:0] irc_row = irc_in_sop ? {ROW_W{1'b0}} : irc_row_q;
  wire [1:0] irc_phase = irc_in_sop ? irc_sop_phase : irc_phase_q;
  wire [SLV_PRB_W-1:0] irc_prb = irc_in_sop ? irc_sop_prb : irc_prb_q;
  wire irc_over = irc_in_sop ? irc_sop_over : irc_over_q;
  wire irc_plain_next_prb = (irc_row == ROW_LAST) && (irc_phase == PHASE_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_prb_q   <= {SLV_PRB_W{1'b0}};
      irc_over_q  <= 1'b0;
      irc_row_q   <= {ROW_W{1'b0}};
      irc_phase_q <= 2'd0;
    end else if (irc_plain_beat) begin
      irc_row_q <= irc_row + 1'b1;
      if (irc_row == ROW_LAST) begin
        irc_phase_q <= (irc_phase == PHASE_LAST) ? 2'd0 : irc_phase + 1'b1;
      end else begin
        irc_phase_q <= irc_phase;
      end
      if (irc_plain_next_prb) begin
        irc_prb_q  <= irc_prb + 1'b1;
        irc_over_q <= irc_over || (irc_prb == LAST_PRB);
      end else begin
        irc_prb_q  <= irc_prb;
        irc_over_q <= irc_over;
      end
    end else if (irc_acc && irc_in_sop && !irc_pass) begin
      irc_prb_q  <= irc_sop_prb;
      irc_over_q <= irc_sop_over;
    end else if (irc_close) begin
      irc_prb_q  <= irc_prb_q + 1'b1;
      irc_over_q <= irc_over_q || (irc_prb_q == LAST_PRB);
    end
  end

  // covariance of the open prb, and the loading fields as they stand at its second beat
  reg [      SLV_COV_FLAT_W-1:0] irc_cov_q;
  reg [          SLV_CEXP_W-1:0] irc_cexp_q;
  reg                            irc_load_en_q;
  reg [SLV_IRC_LOAD_SHIFT_W-1:0] irc_load_shift_q;

  always @(posedge clk) begin
    if (irc_acc_cov) begin
      if (irc_run_q == {RUN_W{1'b0}}) begin
        irc_cov_q[0+:SLV_AXIS_W] <= irc_in_data;
        irc_cexp_q               <= irc_in_cexp;
      end else begin
        irc_cov_q[SLV_AXIS_W+:SLV_AXIS_W] <= irc_in_data;
        irc_load_en_q                     <= irc_load_en;
        irc_load_shift_q                  <= irc_load_shift;
      end
    end
  end

  // factorization
  wire                     irc_eng_busy;
  wire [SLV_WM_FLAT_W-1:0] irc_eng_wm;
  wire [   SLV_WEXP_W-1:0] irc_eng_wexp;
  wire                     irc_eng_floor;

  slv_irc_chol u_chol (
      .clk            (clk),
      .rst_n          (rst_n),
      .chol_start     (irc_eng_start),
      .chol_cov       (irc_cov_q),
      .chol_cexp      (irc_cexp_q),
      .chol_nvar      (irc_pkt_nvar),
      .chol_load_en   (irc_load_en_q),
      .chol_load_shift(irc_load_shift_q),
      .chol_busy      (irc_eng_busy),
      .chol_wm        (irc_eng_wm),
      .chol_wexp      (irc_eng_wexp),
      .chol_floor     (irc_eng_floor)
  );

  // only a good prb takes a result, every good prb has started the factorization
  wire irc_take_result = irc_drain_q && !irc_rec_bad_q && !irc_taken_q && !irc_eng_busy;

  // The result stays reserved while the engine runs or the open prb has started it, and is
  // released in the first idle cycle after that. A good prb in the drain takes it in that same
  // cycle, while a dropped prb never waits for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_eng_pend_q <= 1'b0;
    end else if (irc_eng_start) begin
      irc_eng_pend_q <= 1'b1;
    end else if (!irc_eng_busy && !irc_eng_q) begin
      irc_eng_pend_q <= 1'b0;
    end
  end

  // drain, with the result for a good prb, whitening in place and twelve output beats
  wire irc_go = irc_drain_q && (irc_taken_q || irc_rec_bad_q);
  wire irc_issue_fire = irc_go && !irc_rec_bad_q && (irc_issue_q != BEAT_FULL);
  wire [1:0] irc_emit_tile = irc_emit_q[BEAT_W-1:ROW_W];
  wire irc_emit_ready = irc_rec_bad_q || (irc_wb_q > {irc_emit_tile, ROW_LAST});
  wire irc_emit_valid = irc_go && irc_emit_ready;
  wire irc_emit_fire = irc_emit_valid && irc_out_ready;
  wire irc_emit_done = irc_emit_fire && (irc_emit_q == BEAT_LAST);
  wire irc_wcol_valid;
  wire [BEAT_W-1:0] irc_wcol_tag;
  wire [COL_W-1:0] irc_wcol_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_taken_q <= 1'b0;
      irc_issue_q <= {BEAT_W{1'b0}};
      irc_wb_q    <= {BEAT_W{1'b0}};
      irc_emit_q  <= {BEAT_W{1'b0}};
    end else if (irc_emit_done) begin
      irc_taken_q <= 1'b0;
      irc_issue_q <= {BEAT_W{1'b0}};
      irc_wb_q    <= {BEAT_W{1'b0}};
      irc_emit_q  <= {BEAT_W{1'b0}};
    end else begin
      if (irc_take_result) begin
        irc_taken_q <= 1'b1;
      end
      if (irc_issue_fire) begin
        irc_issue_q <= irc_issue_q + 1'b1;
      end
      if (irc_wcol_valid) begin
        irc_wb_q <= irc_wb_q + 1'b1;
      end
      if (irc_emit_fire) begin
        irc_emit_q <= irc_emit_q + 1'b1;
      end
    end
  end

  // prb record handed to the drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_drain_q     <= 1'b0;
      irc_rec_bad_q   <= 1'b0;
      irc_rec_first_q <= 1'b0;
      irc_rec_last_q  <= 1'b0;
      irc_rec_over_q  <= 1'b0;
    end else if (irc_close) begin
      irc_drain_q     <= 1'b1;
      irc_rec_bad_q   <= irc_close_bad;
      irc_rec_first_q <= irc_first_q || (irc_in_sop && !irc_close_cut);
      irc_rec_last_q  <= irc_close_take && irc_in_last;
      irc_rec_over_q  <= irc_over_q;
    end else if (irc_emit_done) begin
      irc_drain_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (irc_close) begin
      irc_rec_prb_q  <= irc_prb_q;
      irc_rec_user_q <= (irc_in_sop && !irc_close_cut) ? irc_in_user : irc_pkt_user_q;
    end
  end

  // store entry, also the w that the column unit uses
  reg [SLV_WS_ENTRY_W-1:0] irc_entry_q;

  always @(posedge clk) begin
    if (irc_take_result) begin
      irc_entry_q <= {irc_rec_user_q[SLV_CU_ALLOC_LSB+:SLV_ALLOC_W], irc_eng_wexp, irc_eng_wm};
    end
  end

  // tile slots, filled by the open prb and released by the drain after each fourth row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_free_q <= {SLV_TILES_PER_PRB{1'b1}};
    end else if (irc_close) begin
      irc_free_q <= {SLV_TILES_PER_PRB{1'b0}};
    end else if (irc_emit_fire && (irc_emit_q[ROW_W-1:0] == ROW_LAST)) begin
      irc_free_q[irc_emit_tile] <= 1'b1;
    end
  end

  // Beat ring of one prb, cell (slot, layer) of 32 bits, read over sixteen slots. Slots 12 to 15
  // read as zero, because the column issue reaches tile 3 once all twelve columns are issued. A
  // twelve-slot port with a guard for that read synthesized to more cells.
  localparam RING_SLOTS = 1 << BEAT_W;

  wire [RING_SLOTS*SLV_AXIS_W-1:0] irc_ring;

  assign irc_ring[RING_SLOTS*SLV_AXIS_W-1:PRB_BEATS*SLV_AXIS_W] = {
    ((RING_SLOTS - PRB_BEATS) * SLV_AXIS_W) {1'b0}
  };

  genvar slot_idx;
  genvar layer_idx;
  generate
    for (slot_idx = 0; slot_idx < PRB_BEATS; slot_idx = slot_idx + 1) begin : g_slot
      localparam [BEAT_W-1:0] SLOT = slot_idx;
      localparam integer SLOT_ROW = slot_idx % SLV_NUM_ANT;

      wire irc_in_hit = irc_acc_tile && (irc_beats_q == SLOT);
      wire irc_wb_hit = irc_wcol_valid && (irc_wcol_tag[BEAT_W-1:ROW_W] == SLOT[BEAT_W-1:ROW_W]);

      for (layer_idx = 0; layer_idx < SLV_NUM_LAYER; layer_idx = layer_idx + 1) begin : g_cell
        localparam [ROW_W-1:0] LAYER = layer_idx;

        reg [CELL_W-1:0] irc_cell_q;

        always @(posedge clk) begin
          if (irc_in_hit) begin
            irc_cell_q <= irc_in_data[layer_idx*CELL_W+:CELL_W];
          end else if (irc_wb_hit && (irc_wcol_tag[ROW_W-1:0] == LAYER)) begin
            irc_cell_q <= irc_wcol_col[SLOT_ROW*CELL_W+:CELL_W];
          end
        end

        assign irc_ring[slot_idx*SLV_AXIS_W+layer_idx*CELL_W+:CELL_W] = irc_cell_q;
      end
    end
  endgenerate

  // column of a tile for the column unit, element r = antenna r
  wire [1:0] irc_issue_tile = irc_issue_q[BEAT_W-1:ROW_W];
  wire [ROW_W-1:0] irc_issue_layer = irc_issue_q[ROW_W-1:0];
  reg [COL_W-1:0] irc_issue_col;
  integer row_idx;

  always @(*) begin
    for (row_idx = 0; row_idx < SLV_NUM_ANT; row_idx = row_idx + 1) begin
      irc_issue_col[row_idx*CELL_W+:CELL_W] =
          irc_ring[{irc_issue_tile, row_idx[ROW_W-1:0]}*SLV_AXIS_W+irc_issue_layer*CELL_W+:CELL_W];
    end
  end

  slv_irc_wcol u_wcol (
      .clk           (clk),
      .rst_n         (rst_n),
      .wcol_in_valid (irc_issue_fire),
      .wcol_in_tag   (irc_issue_q),
      .wcol_in_col   (irc_issue_col),
      .wcol_wm       (irc_entry_q[SLV_WS_WM_LSB+:SLV_WM_FLAT_W]),
      .wcol_out_valid(irc_wcol_valid),
      .wcol_out_tag  (irc_wcol_tag),
      .wcol_out_col  (irc_wcol_col)
  );

  // output from the drain while it holds a prb, otherwise the input unchanged
  reg [SLV_CH_USER_W-1:0] irc_emit_user;

  always @(*) begin
    irc_emit_user = irc_rec_user_q;
    irc_emit_user[SLV_CU_SOP_LSB] = irc_rec_first_q && (irc_emit_q == {BEAT_W{1'b0}});
    irc_emit_user[SLV_CU_COV_LSB] = 1'b0;
    irc_emit_user[SLV_CU_CEXP_LSB+:SLV_CEXP_W] = {SLV_CEXP_W{1'b0}};
  end

  assign irc_out_valid = irc_drain_q ? irc_emit_valid : (irc_in_valid && irc_pass);
  assign irc_out_data  = irc_drain_q ? irc_ring[irc_emit_q*SLV_AXIS_W+:SLV_AXIS_W] : irc_in_data;
  assign irc_out_user  = irc_drain_q ? irc_emit_user : irc_in_user;
  assign irc_out_last  = irc_drain_q ? (irc_rec_last_q && (irc_emit_q == BEAT_LAST)) : irc_in_last;
  assign irc_out_keep  = !irc_drain_q || !irc_rec_bad_q;

  // store write with a good prb's last beat, clear with the first row of each prb that a plain
  // packet enters, both in the cycle of the output handshake
  reg irc_ev_misplaced_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irc_ev_misplaced_q <= 1'b0;
    end else begin
      irc_ev_misplaced_q <= irc_close && irc_close_bad;
    end
  end

  assign ws_wr_en = irc_emit_done && !irc_rec_bad_q && !irc_rec_over_q;
  assign ws_wr_prb = irc_rec_prb_q;
  assign ws_wr_entry = irc_entry_q;
  assign ws_clr_en = irc_plain_beat && (irc_row == {ROW_W{1'b0}})
      && (irc_in_sop || irc_phase == 2'd0) && !irc_over;
  assign ws_clr_prb = irc_prb;
  assign irc_ev_floor = irc_eng_floor;
  assign irc_ev_misplaced = irc_ev_misplaced_q;

  // a prb taken whole that the stores will keep, which a commit must wait for
  assign irc_whole = irc_drain_q && !irc_rec_bad_q && !irc_rec_over_q;

  // slot tag of the prb in the drain, from its record and never from the input
  assign irc_drain_slot = irc_rec_user_q[SLV_CU_SLOT_LSB+:SLV_SLOT_W];

endmodule
