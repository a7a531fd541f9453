module slv_chan_store (
    clk,
    rst_n,
    port_en,
    s_ch_tvalid,
    s_ch_tready,
    s_ch_tdata,
    s_ch_tlast,
    s_ch_tuser,
    tm_wr_slot,
    tm_wr_retag,
    tm_commit_due,
    tm_commit,
    ing_cs_tile,
    ing_cs_alloc,
    cs_tile_valid,
    cs_nrec,
    dsp_cs_rd,
    dsp_cs_tile,
    cs_h,
    cs_ev_late_chan,
    cs_ev_alloc,
    cs_ev_slot,
    host_irc_load_en,
    host_irc_load_shift,
    cs_ws_wr_en,
    cs_ws_wr_prb,
    cs_ws_wr_entry,
    cs_ws_clr_en,
    cs_ws_clr_prb,
    cs_ev_irc_floor,
    cs_ev_cov_misplaced,
    cs_irc_hold,
    cs_act_bank,
    cs_wr_bank
);

  // the shared parameter files are larger than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_ch_tvalid;
  output wire s_ch_tready;
  input wire [SLV_AXIS_W-1:0] s_ch_tdata;
  input wire s_ch_tlast;
  input wire [SLV_CH_USER_W-1:0] s_ch_tuser;
  input wire [SLV_SLOT_W-1:0] tm_wr_slot;
  input wire tm_wr_retag;
  input wire tm_commit_due;
  input wire tm_commit;
  input wire [SLV_TILE_W-1:0] ing_cs_tile;
  input wire [SLV_ALLOC_W-1:0] ing_cs_alloc;
  output reg cs_tile_valid;
  output reg [SLV_NREC_W-1:0] cs_nrec;
  input wire dsp_cs_rd;
  input wire [SLV_TILE_W-1:0] dsp_cs_tile;
  output wire [SLV_H_W-1:0] cs_h;
  output reg cs_ev_late_chan;
  output reg [SLV_ALLOC_W-1:0] cs_ev_alloc;
  output reg [SLV_SLOT_W-1:0] cs_ev_slot;
  input wire host_irc_load_en;
  input wire [SLV_IRC_LOAD_SHIFT_W-1:0] host_irc_load_shift;
  output wire cs_ws_wr_en;
  output wire [SLV_WS_AW-1:0] cs_ws_wr_prb;
  output wire [SLV_WS_ENTRY_W-1:0] cs_ws_wr_entry;
  output wire cs_ws_clr_en;
  output wire [SLV_WS_AW-1:0] cs_ws_clr_prb;
  output wire cs_ev_irc_floor;
  output wire cs_ev_cov_misplaced;
  output wire cs_irc_hold;
  output wire [SLV_BANK_W-1:0] cs_act_bank;
  output wire [SLV_BANK_W-1:0] cs_wr_bank;

  localparam NUM_DEPTH = 4;
  localparam NUM_HALF = 2;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_AW = 8;
  localparam HALF_W = SLV_H_W / NUM_HALF;
  localparam ROW_W = 2;
  localparam DEPTH_W = SLV_TILE_W - MACRO_AW;
  localparam NUM_MACRO = SLV_NUM_BANK * NUM_DEPTH * NUM_HALF;
  localparam TILE_SPACE = 1 << SLV_TILE_W;
  localparam NREC_TAG_W = SLV_BANK_W + SLV_ALLOC_W;
  localparam [SLV_TILE_W-1:0] LAST_TILE = SLV_NUM_TILE - 1;
  localparam [ROW_W-1:0] ROW_LAST = 2'd3;
  localparam integer LAST_BANK = SLV_NUM_BANK - 1;

  // admission by slot tag
  wire [SLV_ALLOC_W-1:0] cs_user_alloc = s_ch_tuser[SLV_CU_ALLOC_LSB+:SLV_ALLOC_W];
  wire [ SLV_TILE_W-1:0] cs_user_tile = s_ch_tuser[SLV_CU_TILE_LSB+:SLV_TILE_W];
  wire [ SLV_NVAR_W-1:0] cs_user_nvar = s_ch_tuser[SLV_CU_NVAR_LSB+:SLV_NVAR_W];
  wire [ SLV_SLOT_W-1:0] cs_user_slot = s_ch_tuser[SLV_CU_SLOT_LSB+:SLV_SLOT_W];
  wire                   cs_user_sop = s_ch_tuser[SLV_CU_SOP_LSB];
  wire                   cs_user_cov = s_ch_tuser[SLV_CU_COV_LSB];

  wire [ SLV_SLOT_W-1:0] cs_slot_diff = cs_user_slot - tm_wr_slot;
  wire                   cs_match = (cs_slot_diff == {SLV_SLOT_W{1'b0}});
  wire                   cs_late = cs_slot_diff[SLV_SLOT_W-1];

  reg                    cs_pkt_q;
  reg                    cs_pkt_irc_q;
  reg                    cs_late_seen_q;
  reg  [ SLV_BANK_W-1:0] cs_act_bank_q;

  wire                   cs_in_pkt = cs_user_sop || cs_pkt_q;
  wire                   cs_pkt_irc = cs_user_sop ? cs_user_cov : cs_pkt_irc_q;

  // bank roles of both stores, the write bank is the one after the active bank
  assign cs_act_bank = cs_act_bank_q;
  assign cs_wr_bank = (cs_act_bank_q == LAST_BANK[SLV_BANK_W-1:0]) ? {SLV_BANK_W{1'b0}}
      : cs_act_bank_q + 1'b1;

  // admission, late beats of a covariance packet stop here
  wire cs_wait = cs_in_pkt && !cs_match && !cs_late;
  wire cs_pass = !(cs_in_pkt && cs_late && cs_pkt_irc);
  wire cs_open = port_en && !tm_commit_due && !tm_wr_retag && !cs_wait;
  wire irc_in_ready;

  assign s_ch_tready = cs_open && (!cs_pass || irc_in_ready);
  wire cs_accept = s_ch_tvalid && s_ch_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_pkt_q       <= 1'b0;
      cs_pkt_irc_q   <= 1'b0;
      cs_late_seen_q <= 1'b0;
    end else if (cs_accept && cs_in_pkt) begin
      cs_pkt_q       <= !s_ch_tlast;
      cs_pkt_irc_q   <= cs_pkt_irc;
      cs_late_seen_q <= cs_late || (cs_late_seen_q && !cs_user_sop);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_ev_late_chan <= 1'b0;
      cs_ev_alloc     <= {SLV_ALLOC_W{1'b0}};
      cs_ev_slot      <= {SLV_SLOT_W{1'b0}};
    end else begin
      cs_ev_late_chan <= cs_accept && cs_in_pkt && cs_late && (cs_user_sop || !cs_late_seen_q);
      cs_ev_alloc     <= cs_user_alloc;
      cs_ev_slot      <= cs_user_slot;
    end
  end

  // covariance unit, plain beats pass in the same cycle
  wire                     cs_bank_change = tm_commit || tm_wr_retag;
  wire                     irc_out_valid;
  wire                     irc_out_ready = port_en && !tm_commit && !tm_wr_retag;
  wire [   SLV_AXIS_W-1:0] irc_out_data;
  wire [SLV_CH_USER_W-1:0] irc_out_user;
  wire                     irc_out_last;
  wire                     irc_out_keep;
  wire                     irc_ws_wr_en;
  wire                     irc_ws_clr_en;
  wire                     irc_whole;
  wire [   SLV_SLOT_W-1:0] irc_drain_slot;

  slv_irc u_irc (
      .clk             (clk),
      .rst_n           (rst_n),
      .irc_in_valid    (s_ch_tvalid && cs_open && cs_pass),
      .irc_in_ready    (irc_in_ready),
      .irc_in_data     (s_ch_tdata),
      .irc_in_user     (s_ch_tuser),
      .irc_in_last     (s_ch_tlast),
      .irc_load_en     (host_irc_load_en),
      .irc_load_shift  (host_irc_load_shift),
      .irc_abandon     (cs_bank_change),
      .irc_out_valid   (irc_out_valid),
      .irc_out_ready   (irc_out_ready),
      .irc_out_data    (irc_out_data),
      .irc_out_user    (irc_out_user),
      .irc_out_last    (irc_out_last),
      .irc_out_keep    (irc_out_keep),
      .irc_whole       (irc_whole),
      .irc_drain_slot  (irc_drain_slot),
      .ws_wr_en        (irc_ws_wr_en),
      .ws_wr_prb       (cs_ws_wr_prb),
      .ws_wr_entry     (cs_ws_wr_entry),
      .ws_clr_en       (irc_ws_clr_en),
      .ws_clr_prb      (cs_ws_clr_prb),
      .irc_ev_floor    (cs_ev_irc_floor),
      .irc_ev_misplaced(cs_ev_cov_misplaced)
  );

  // a commit or retag ends the write bank claim of the whole prb in the drain, whose slot tag a
  // retag with the same number leaves matching
  reg cs_claim_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_claim_lost_q <= 1'b0;
    end else if (!irc_whole) begin
      cs_claim_lost_q <= 1'b0;
    end else if (cs_bank_change) begin
      cs_claim_lost_q <= 1'b1;
    end
  end

  // commit hold from the drain record, so the channel tuser never reaches the commit
  assign cs_irc_hold = irc_whole && !cs_claim_lost_q && (irc_drain_slot == tm_wr_slot);

  // write side framing, the slot tag judged again
  wire [SLV_TILE_W-1:0] cs_out_tile = irc_out_user[SLV_CU_TILE_LSB+:SLV_TILE_W];
  wire [SLV_SLOT_W-1:0] cs_out_slot = irc_out_user[SLV_CU_SLOT_LSB+:SLV_SLOT_W];
  wire                  cs_out_sop = irc_out_user[SLV_CU_SOP_LSB];
  wire                  cs_claim_lost = irc_whole && cs_claim_lost_q;
  wire                  cs_out_match = (cs_out_slot == tm_wr_slot) && !cs_claim_lost;
  wire                  cs_out_accept = irc_out_valid && irc_out_ready;

  reg                   cs_out_pkt_q;
  reg  [     ROW_W-1:0] cs_row_q;
  reg  [SLV_TILE_W-1:0] cs_tile_q;
  reg                   cs_over_q;
  reg                   cs_tile_ok_q;

  wire                  cs_out_in_pkt = cs_out_sop || cs_out_pkt_q;
  wire [     ROW_W-1:0] cs_row = cs_out_sop ? {ROW_W{1'b0}} : cs_row_q;
  wire [SLV_TILE_W-1:0] cs_tile = cs_out_sop ? cs_out_tile : cs_tile_q;
  wire                  cs_over = cs_out_sop ? (cs_out_tile > LAST_TILE) : cs_over_q;
  wire                  cs_beat_ok = cs_out_in_pkt && cs_out_match && !cs_over && irc_out_keep;
  wire                  cs_tile_ok = cs_beat_ok && (cs_row == {ROW_W{1'b0}} || cs_tile_ok_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_out_pkt_q <= 1'b0;
      cs_row_q     <= {ROW_W{1'b0}};
      cs_tile_q    <= {SLV_TILE_W{1'b0}};
      cs_over_q    <= 1'b0;
    end else if (cs_out_accept && cs_out_in_pkt) begin
      cs_out_pkt_q <= !irc_out_last;
      cs_row_q     <= cs_row + 1'b1;
      if (cs_row == ROW_LAST) begin
        cs_tile_q <= cs_tile + 1'b1;
        cs_over_q <= cs_over || (cs_tile == LAST_TILE);
      end else begin
        cs_tile_q <= cs_tile;
        cs_over_q <= cs_over;
      end
    end
  end

  // a tile caught by a swap or retag can no longer become valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_tile_ok_q <= 1'b0;
    end else if (cs_bank_change) begin
      cs_tile_ok_q <= 1'b0;
    end else if (cs_out_accept && cs_out_in_pkt) begin
      cs_tile_ok_q <= cs_tile_ok;
    end
  end

  // whitening store writes land only with a beat that is written to the same bank
  wire cs_out_written = cs_out_accept && cs_out_match;

  assign cs_ws_wr_en  = irc_ws_wr_en && cs_out_written;
  assign cs_ws_clr_en = irc_ws_clr_en && cs_out_written;

  // half assembly
  reg [SLV_AXIS_W-1:0] cs_hold_q;

  always @(posedge clk) begin
    if (cs_out_accept && !cs_row[0]) begin
      cs_hold_q <= irc_out_data;
    end
  end

  reg                  cs_wr_s1;
  reg                  cs_wr_half_s1;
  reg [SLV_TILE_W-1:0] cs_wr_tile_s1;
  reg [SLV_BANK_W-1:0] cs_wr_bank_s1;
  reg [    HALF_W-1:0] cs_wr_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_wr_s1 <= 1'b0;
    end else begin
      cs_wr_s1 <= cs_out_accept && cs_row[0] && cs_tile_ok;
    end
  end

  always @(posedge clk) begin
    cs_wr_half_s1 <= cs_row[1];
    cs_wr_tile_s1 <= cs_tile;
    cs_wr_bank_s1 <= cs_wr_bank;
    cs_wr_data_s1 <= {irc_out_data, cs_hold_q};
  end

  // bank swap and valid bits, a rewrite of the first half drops the old valid bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_act_bank_q <= {SLV_BANK_W{1'b0}};
    end else if (tm_commit) begin
      cs_act_bank_q <= cs_wr_bank;
    end
  end

  reg     [SLV_NUM_TILE-1:0] cs_valid_q[0:SLV_NUM_BANK-1];
  reg     [SLV_NUM_BANK-1:0] cs_clear;
  integer                    bank_idx;

  // the swap clears the old active bank, which becomes the write bank
  always @(*) begin
    for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
      cs_clear[bank_idx] = (tm_commit && cs_act_bank_q == bank_idx[SLV_BANK_W-1:0])
          || (tm_wr_retag && cs_wr_bank == bank_idx[SLV_BANK_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
        cs_valid_q[bank_idx] <= {SLV_NUM_TILE{1'b0}};
      end
    end else begin
      for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin
        if (cs_clear[bank_idx]) begin
          cs_valid_q[bank_idx] <= {SLV_NUM_TILE{1'b0}};
        end else if (cs_wr_s1 && cs_wr_bank_s1 == bank_idx[SLV_BANK_W-1:0]) begin
          cs_valid_q[bank_idx][cs_wr_tile_s1] <= cs_wr_half_s1;
        end
      end
    end
  end

  // noise reciprocal, at the admission of a packet's first beat
  wire cs_nrec_go = cs_accept && cs_user_sop && cs_match && !(cs_user_tile > LAST_TILE);

  wire cs_nrec_valid;
  wire [SLV_NREC_W-1:0] cs_nrec_value;
  wire [NREC_TAG_W-1:0] cs_nrec_tag;

  slv_nrec #(
      .TAG_W(NREC_TAG_W)
  ) u_nrec (
      .clk           (clk),
      .rst_n         (rst_n),
      .nrec_in_valid (cs_nrec_go),
      .nrec_in_var   (cs_user_nvar),
      .nrec_in_tag   ({cs_wr_bank, cs_user_alloc}),
      .nrec_out_valid(cs_nrec_valid),
      .nrec_out      (cs_nrec_value),
      .nrec_out_tag  (cs_nrec_tag)
  );

  reg [SLV_NREC_W-1:0] cs_nrec_mem_q[0:SLV_NUM_BANK*SLV_NUM_ALLOC-1];

  always @(posedge clk) begin
    if (cs_nrec_valid) begin
      cs_nrec_mem_q[cs_nrec_tag] <= cs_nrec_value;
    end
  end

  // lookup for the ingest, tiles past 818 read as invalid
  wire [TILE_SPACE-1:0] cs_act_valid = {
    {(TILE_SPACE - SLV_NUM_TILE) {1'b0}}, cs_valid_q[cs_act_bank_q]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_tile_valid <= 1'b0;
    end else begin
      cs_tile_valid <= cs_act_valid[ing_cs_tile];
    end
  end

  always @(posedge clk) begin
    cs_nrec <= cs_nrec_mem_q[{cs_act_bank_q, ing_cs_alloc}];
  end

  // read for issue
  reg                          cs_rd_s1;
  reg [        SLV_TILE_W-1:0] cs_rd_tile_s1;
  reg [SLV_BANK_W+DEPTH_W-1:0] cs_rd_sel_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_rd_s1 <= 1'b0;
    end else begin
      cs_rd_s1 <= dsp_cs_rd;
    end
  end

  always @(posedge clk) begin
    cs_rd_tile_s1 <= dsp_cs_tile;
    cs_rd_sel_s2  <= {cs_act_bank_q, cs_rd_tile_s1[SLV_TILE_W-1-:DEPTH_W]};
  end

  // macros, index (bank * 4 + depth) * 2 + half
  wire [NUM_MACRO*HALF_W-1:0] cs_rdata;

  genvar macro_idx;
  generate
    for (macro_idx = 0; macro_idx < NUM_MACRO; macro_idx = macro_idx + 1) begin : g_macro
      localparam integer MACRO_HALF = macro_idx % NUM_HALF;
      localparam integer MACRO_DEPTH_SEL = (macro_idx / NUM_HALF) % NUM_DEPTH;
      localparam integer MACRO_BANK = macro_idx / (NUM_HALF * NUM_DEPTH);

      wire cs_rd_hit = cs_rd_s1 && (cs_act_bank_q == MACRO_BANK[SLV_BANK_W-1:0])
          && (cs_rd_tile_s1[SLV_TILE_W-1-:DEPTH_W] == MACRO_DEPTH_SEL[DEPTH_W-1:0]);
      wire cs_wr_hit = cs_wr_s1 && (cs_wr_bank_s1 == MACRO_BANK[SLV_BANK_W-1:0])
          && (cs_wr_tile_s1[SLV_TILE_W-1-:DEPTH_W] == MACRO_DEPTH_SEL[DEPTH_W-1:0])
          && (cs_wr_half_s1 == MACRO_HALF[0]);

      slv_ram_sp #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(HALF_W),
          .AW   (MACRO_AW)
      ) u_ram (
          .clk  (clk),
          .ce   (cs_rd_hit || cs_wr_hit),
          .we   (cs_wr_hit),
          .addr (cs_wr_hit ? cs_wr_tile_s1[MACRO_AW-1:0] : cs_rd_tile_s1[MACRO_AW-1:0]),
          .wdata(cs_wr_data_s1),
          .rdata(cs_rdata[macro_idx*HALF_W+:HALF_W])
      );
    end
  endgenerate

  assign cs_h = cs_rdata[cs_rd_sel_s2*SLV_H_W+:SLV_H_W];

endmodule
