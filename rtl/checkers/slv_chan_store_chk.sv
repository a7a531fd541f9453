module slv_chan_store_chk (
    clk,
    rst_n,
    port_en,
    s_ch_tvalid,
    s_ch_tready,
    s_ch_tdata,
    s_ch_tlast,
    s_ch_tuser,
    tm_commit_due,
    tm_commit,
    tm_wr_retag,
    tm_wr_slot,
    cs_irc_hold,
    cs_act_bank_q,
    cs_wr_s1,
    cs_wr_bank_s1,
    cs_wr_half_s1,
    cs_wr_tile_s1,
    cs_nrec_go,
    cs_nrec_valid,
    cs_valid_q,
    irc_out_valid,
    irc_out_ready,
    irc_out_data,
    irc_out_user,
    irc_out_last,
    irc_out_keep,
    cs_out_accept,
    cs_ws_wr_en,
    cs_ws_clr_en,
    cs_out_match,
    irc_whole,
    irc_drain_slot,
    irc_ws_wr_en
);

  // the shared parameter files are larger than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  `include "slv_irc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAIT_W = 8;
  localparam EPOCH_W = 8;

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_ch_tvalid;
  input wire s_ch_tready;
  input wire [SLV_AXIS_W-1:0] s_ch_tdata;
  input wire s_ch_tlast;
  input wire [SLV_CH_USER_W-1:0] s_ch_tuser;
  input wire tm_commit_due;
  input wire tm_commit;
  input wire tm_wr_retag;
  input wire [SLV_SLOT_W-1:0] tm_wr_slot;
  input wire cs_irc_hold;
  input wire [SLV_BANK_W-1:0] cs_act_bank_q;
  input wire cs_wr_s1;
  input wire [SLV_BANK_W-1:0] cs_wr_bank_s1;
  input wire cs_wr_half_s1;
  input wire [SLV_TILE_W-1:0] cs_wr_tile_s1;
  input wire cs_nrec_go;
  input wire cs_nrec_valid;
  input wire [SLV_NUM_TILE-1:0] cs_valid_q[0:SLV_NUM_BANK-1];
  input wire irc_out_valid;
  input wire irc_out_ready;
  input wire [SLV_AXIS_W-1:0] irc_out_data;
  input wire [SLV_CH_USER_W-1:0] irc_out_user;
  input wire irc_out_last;
  input wire irc_out_keep;
  input wire cs_out_accept;
  input wire cs_ws_wr_en;
  input wire cs_ws_clr_en;
  input wire cs_out_match;
  input wire irc_whole;
  input wire [SLV_SLOT_W-1:0] irc_drain_slot;
  input wire irc_ws_wr_en;

  // checks start one edge after the first reset ends
  wire chk_released;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (),
      .released(chk_released)
  );

  // stream rules on the input
  a_ch_hold :
  assert property (@(posedge clk) disable iff (!chk_released)
      s_ch_tvalid && !s_ch_tready |=> s_ch_tvalid && $stable(
      s_ch_tdata
  ) && $stable(
      s_ch_tuser
  ) && $stable(
      s_ch_tlast
  ));

  // no beat while the commit is due, the rule that the hold relies on and the guard below implies
  a_due_no_beat :
  assert property (@(posedge clk) disable iff (!chk_released)
      s_ch_tvalid && s_ch_tready |-> !tm_commit_due);

  a_ch_guard :
  assert property (@(posedge clk) disable iff (!chk_released)
      !port_en || tm_commit_due || tm_wr_retag |-> !s_ch_tready);

  // hold formed here from the drain record and a count of the commits and retags since the
  // whole prb entered the drain
  reg [EPOCH_W-1:0] bank_epoch_q;
  reg [EPOCH_W-1:0] whole_epoch_q;
  reg               whole_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_epoch_q <= {EPOCH_W{1'b0}};
      whole_q      <= 1'b0;
    end else begin
      if (tm_commit || tm_wr_retag) begin
        bank_epoch_q <= bank_epoch_q + 1'b1;
      end
      whole_q <= irc_whole;
    end
  end

  always @(posedge clk) begin
    if (irc_whole && !whole_q) begin
      whole_epoch_q <= bank_epoch_q;
    end
  end

  wire whole_same_epoch = !whole_q || (whole_epoch_q == bank_epoch_q);
  wire whole_claim = irc_whole && whole_same_epoch && (irc_drain_slot == tm_wr_slot);

  a_commit_due :
  assert property (@(posedge clk) disable iff (!chk_released)
      tm_commit == (tm_commit_due && !whole_claim));

  reg [WAIT_W-1:0] due_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_wait_q <= {WAIT_W{1'b0}};
    end else if (!tm_commit_due || tm_commit) begin
      due_wait_q <= {WAIT_W{1'b0}};
    end else if (due_wait_q != {WAIT_W{1'b1}}) begin
      due_wait_q <= due_wait_q + 1'b1;
    end
  end

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!chk_released)
      tm_commit_due && !tm_commit |-> due_wait_q < SLV_IRC_COMMIT_HOLD_MAX);

  // a whole prb reaches the whitening store exactly when its claim on the write bank holds
  a_ws_write_kept :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_ws_wr_en && whole_claim |-> cs_ws_wr_en);

  a_ws_write_claimed :
  assert property (@(posedge clk) disable iff (!chk_released) cs_ws_wr_en |-> whole_claim);

  // writes reach the write bank only
  a_write_bank :
  assert property (@(posedge clk) disable iff (!chk_released) cs_wr_s1 |-> cs_wr_bank_s1 != cs_act_bank_q);

  a_write_tile :
  assert property (@(posedge clk) disable iff (!chk_released) cs_wr_s1 |-> cs_wr_tile_s1 < SLV_NUM_TILE);

  // reciprocal ready three cycles after the packet start
  a_nrec_latency :
  assert property (@(posedge clk) disable iff (!chk_released) cs_nrec_go |-> ##3 cs_nrec_valid);

  // covariance unit output held until taken
  a_irc_out_hold :
  assert property (@(posedge clk) disable iff (!chk_released)
      irc_out_valid && !irc_out_ready |=> irc_out_valid && $stable(
      irc_out_data
  ) && $stable(
      irc_out_user
  ) && $stable(
      irc_out_last
  ) && $stable(
      irc_out_keep
  ));

  // whitening store writes come with a written beat of the same slot, never in a swap
  a_ws_with_beat :
  assert property (@(posedge clk) disable iff (!chk_released)
      cs_ws_wr_en || cs_ws_clr_en |-> cs_out_accept && cs_out_match && !tm_commit);

  // valid bits rise only with the write of a tile's second half
  reg [SLV_NUM_TILE-1:0] prev_valid_q[0:SLV_NUM_BANK-1];
  reg                    prev_set_q;
  reg [  SLV_BANK_W-1:0] prev_bank_q;
  reg [  SLV_TILE_W-1:0] prev_tile_q;

  always @(posedge clk) begin
    prev_valid_q <= cs_valid_q;
    prev_set_q   <= cs_wr_s1 && cs_wr_half_s1;
    prev_bank_q  <= cs_wr_bank_s1;
    prev_tile_q  <= cs_wr_tile_s1;
  end

  genvar bank_idx;
  generate
    for (bank_idx = 0; bank_idx < SLV_NUM_BANK; bank_idx = bank_idx + 1) begin : g_bank
      wire [SLV_NUM_TILE-1:0] risen = cs_valid_q[bank_idx] & ~prev_valid_q[bank_idx];

      a_valid_rise :
      assert property (@(posedge clk) disable iff (!chk_released) $past(
          chk_released
      ) |-> risen == '0 ||
          (prev_set_q && prev_bank_q == bank_idx && risen == (SLV_NUM_TILE'(1) << prev_tile_q)));
    end
  endgenerate

endmodule

bind slv_chan_store slv_chan_store_chk u_chan_store_chk (.*);
