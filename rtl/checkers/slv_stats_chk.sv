module slv_stats_chk (
    clk,
    rst_n,
    lane_st_valid,
    lane_st_rec,
    take,
    acc_push,
    hold_full,
    hold_done,
    form_go,
    form_go_set,
    form_busy,
    form_set,
    form_done,
    set_busy,
    set_timer,
    tiles,
    tile_inc,
    erased,
    erase_inc,
    acc_write,
    acc_waddr,
    host_st_rd_word,
    host_st_ack,
    st_rd_data,
    st_ready,
    st_waiting,
    st_seq,
    st_ev_publish,
    st_ev_overrun,
    st_ev_drop,
    st_ev_drop_log,
    st_ev_drop_alloc,
    st_ev_drop_slot
);

  `include "slv_params.vh"
  `include "slv_regs.vh"
  `include "slv_events.vh"
  `include "slv_stats.vh"

  localparam int CntTableW = SLV_NUM_ALLOC * SLV_ST_CNT_W;
  localparam int PosW = SLV_PERM_W / SLV_REAL_LEVELS;

  input wire clk;
  input wire rst_n;
  input wire [SLV_NUM_LANE-1:0] lane_st_valid;
  input wire [SLV_NUM_LANE*SLV_ST_REC_W-1:0] lane_st_rec;
  input wire [SLV_NUM_LANE-1:0] take;
  input wire [SLV_NUM_LANE-1:0] acc_push;
  input wire [SLV_NUM_LANE-1:0] hold_full;
  input wire [SLV_NUM_LANE-1:0] hold_done;
  input wire form_go;
  input wire form_go_set;
  input wire form_busy;
  input wire form_set;
  input wire form_done;
  input wire [SLV_ST_SETS-1:0] set_busy;
  input wire [SLV_ST_SETS*SLV_ST_TIMER_W-1:0] set_timer;
  input wire [SLV_ST_SETS*CntTableW-1:0] tiles;
  input wire [SLV_ST_SETS*CntTableW-1:0] tile_inc;
  input wire [SLV_ST_SETS*CntTableW-1:0] erased;
  input wire [SLV_ST_SETS*CntTableW-1:0] erase_inc;
  input wire acc_write;
  input wire [SLV_ST_ENTRY_AW-1:0] acc_waddr;
  input wire [SLV_ST_WORD_W-1:0] host_st_rd_word;
  input wire host_st_ack;
  input wire [SLV_APB_DW-1:0] st_rd_data;
  input wire st_ready;
  input wire st_waiting;
  input wire [SLV_ST_SEQ_W-1:0] st_seq;
  input wire st_ev_publish;
  input wire st_ev_overrun;
  input wire [SLV_EV_DROP_W-1:0] st_ev_drop;
  input wire st_ev_drop_log;
  input wire [SLV_ALLOC_W-1:0] st_ev_drop_alloc;
  input wire [SLV_SLOT_W-1:0] st_ev_drop_slot;

  // checks start at the first reset
  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  function automatic int timer_of(input logic set);
    timer_of = int'(set_timer[set*SLV_ST_TIMER_W+:SLV_ST_TIMER_W]);
  endfunction

  // any count that would pass 2^16 this cycle
  logic chk_cnt_wrap;

  always_comb begin
    chk_cnt_wrap = 1'b0;
    for (int k = 0; k < SLV_ST_SETS * SLV_NUM_ALLOC; k++) begin
      if (int'(tiles[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]) + int'(tile_inc[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]) >= (1 << SLV_ST_CNT_W))
        chk_cnt_wrap = 1'b1;
      if (int'(erased[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]) + int'(erase_inc[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]) >= (1 << SLV_ST_CNT_W))
        chk_cnt_wrap = 1'b1;
    end
  end

  // records of a cycle, taken or dropped, and the lowest lane's dropped record
  logic [SLV_NUM_LANE-1:0] chk_perm_ok;
  logic [SLV_NUM_LANE-1:0] chk_closed;
  int chk_counted;
  logic chk_dropped;
  logic [SLV_ALLOC_W-1:0] chk_first_alloc;
  logic [SLV_SLOT_W-1:0] chk_first_slot;

  always_comb begin
    chk_counted = 0;
    for (int k = 0; k < SLV_ST_SETS * CntTableW / SLV_ST_CNT_W; k++) begin
      chk_counted += int'(tile_inc[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]) + int'(erase_inc[k*SLV_ST_CNT_W+:SLV_ST_CNT_W]);
    end
    chk_dropped = 1'b0;
    chk_first_alloc = '0;
    chk_first_slot = '0;
    for (int lane = 0; lane < SLV_NUM_LANE; lane++) begin
      logic [SLV_ST_REC_W-1:0] rec;
      logic [SLV_REAL_LEVELS-1:0] seen;
      logic set;
      rec = lane_st_rec[lane*SLV_ST_REC_W+:SLV_ST_REC_W];
      seen = '0;
      for (int j = 0; j < SLV_REAL_LEVELS; j++) seen[rec[SLV_ST_PERM_LSB+j*PosW+:PosW]] = 1'b1;
      chk_perm_ok[lane] = &seen;
      set = rec[SLV_ST_SLOT_LSB];
      chk_closed[lane] = set_busy[set] && timer_of(set) > SLV_ST_DRAIN;
      if (lane_st_valid[lane] && !take[lane] && !chk_dropped) begin
        chk_dropped = 1'b1;
        chk_first_alloc = rec[SLV_ST_ALLOC_LSB+:SLV_ALLOC_W];
        chk_first_slot = rec[SLV_ST_SLOT_LSB+:SLV_SLOT_W];
      end
    end
  end

  int chk_arrived_q;
  logic chk_dropped_q;
  logic [SLV_ALLOC_W-1:0] chk_first_alloc_q;
  logic [SLV_SLOT_W-1:0] chk_first_slot_q;
  logic chk_sent_q;
  logic [SLV_SLOT_W-1:0] chk_sent_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_arrived_q <= 0;
      chk_dropped_q <= 1'b0;
      chk_sent_q <= 1'b0;
    end else begin
      chk_arrived_q <= $countones(lane_st_valid);
      chk_dropped_q <= chk_dropped;
      if (st_ev_drop_log) chk_sent_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    chk_first_alloc_q <= chk_first_alloc;
    chk_first_slot_q <= chk_first_slot;
    if (st_ev_drop_log) chk_sent_slot_q <= st_ev_drop_slot;
  end

  a_perm_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) (lane_st_valid & ~chk_perm_ok) == '0);

  a_drop_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) (take & chk_closed) == '0);

  // every record is counted once, in a tiles or erased count or as a drop
  a_every_record :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      chk_arrived_q == chk_counted + int'(st_ev_drop));

  a_drop_log_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      st_ev_drop_log |-> chk_dropped_q && st_ev_drop_slot == chk_first_slot_q &&
      st_ev_drop_alloc == chk_first_alloc_q && !(chk_sent_q && st_ev_drop_slot == chk_sent_slot_q));

  a_drop_log_repeat :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      chk_dropped_q && !st_ev_drop_log |-> chk_sent_q && chk_first_slot_q == chk_sent_slot_q);

  // records are taken in any cycle: a lane's hold register is free or being emptied
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) (acc_push & hold_full & ~hold_done) == '0);

  a_push_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) (acc_push & ~lane_st_valid) == '0);

  // formation starts 288 cycles after the commit at the earliest, and on a closed set
  a_form_start :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      form_go |-> !form_busy && set_busy[form_go_set] && timer_of(form_go_set) == SLV_ST_FORM_WAIT);

  // no accumulator write reaches a set once its formation may have begun
  a_no_write_forming :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      acc_write |-> !(set_busy[acc_waddr[SLV_ST_ENTRY_AW-1]] && timer_of(acc_waddr[SLV_ST_ENTRY_AW-1]) == SLV_ST_FORM_WAIT));

  a_form_set_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) form_busy |-> set_busy[form_set]);

  a_done_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) form_done |-> form_busy);

  // counts never wrap
  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !chk_cnt_wrap);

  // the front page changes only with a publication
  a_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      !st_ev_publish ##1 $stable(host_st_rd_word) |-> $stable(st_rd_data));

  a_seq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !st_ev_publish |=> $stable(st_seq));

  a_ready_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) !st_ready ##1 st_ready |-> $past(st_ev_publish));

  a_waiting_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) st_waiting |-> st_ready);

  a_overrun_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) st_ev_overrun |-> st_waiting && form_done);

  a_publish_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) st_ev_publish |=> st_ready);

  a_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      host_st_ack && st_ready && !st_waiting && !form_done |=> !st_ready);

endmodule

module slv_stats_acc_chk (
    clk,
    rst_n,
    ac_u2_q,
    ac_u2_addr_q,
    ac_u2_sq0_q,
    ac_u2_sq1_q,
    ac_u2_shift_q,
    ac_u2_res_q,
    ac_u2_sig_q,
    ac_u3_q,
    ac_u3_addr_q,
    ac_u3_data_q,
    ac_r2_sum,
    ac_res_sum,
    ac_sig_sum,
    acc_clear,
    acc_clear_set
);

  `include "slv_params.vh"
  `include "slv_stats.vh"

  localparam int SqW = 2 * (SLV_R_W - 1);

  input wire clk;
  input wire rst_n;
  input wire ac_u2_q;
  input wire [SLV_ST_ENTRY_AW-1:0] ac_u2_addr_q;
  input wire [SqW-1:0] ac_u2_sq0_q;
  input wire [SqW-1:0] ac_u2_sq1_q;
  input wire [SLV_ST_SHIFT_W-1:0] ac_u2_shift_q;
  input wire [SLV_ST_RPAIR_W-1:0] ac_u2_res_q;
  input wire [SLV_ST_SPAIR_W-1:0] ac_u2_sig_q;
  input wire ac_u3_q;
  input wire [SLV_ST_ENTRY_AW-1:0] ac_u3_addr_q;
  input wire [SLV_ST_ACC_W-1:0] ac_u3_data_q;
  input wire [SLV_ST_R2_W:0] ac_r2_sum;
  input wire [SLV_ST_RACC_W:0] ac_res_sum;
  input wire [SLV_ST_SACC_W:0] ac_sig_sum;
  input wire acc_clear;
  input wire acc_clear_set;

  wire chk_armed;

  slv_chk_arm u_arm (
      .clk     (clk),
      .rst_n   (rst_n),
      .armed   (chk_armed),
      .released()
  );

  // shadow of every entry, written as the macros are, to check every update end to end
  logic [SLV_ST_ACC_W-1:0] chk_shadow[SLV_ST_ENTRIES];
  logic [SLV_ST_ENTRIES-1:0] chk_shadow_valid;
  logic [SLV_ST_R2_W-1:0] chk_upd_r2;
  logic [SLV_ST_RACC_W-1:0] chk_upd_res;
  logic [SLV_ST_SACC_W-1:0] chk_upd_sig;
  logic [SLV_ST_ACC_W-1:0] chk_old;
  logic [SLV_ST_ACC_W-1:0] chk_want;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_shadow_valid <= '0;
    end else begin
      if (ac_u3_q) begin
        chk_shadow[ac_u3_addr_q]       <= ac_u3_data_q;
        chk_shadow_valid[ac_u3_addr_q] <= 1'b1;
      end
      if (acc_clear) begin
        for (int k = 0; k < SLV_ST_ENTRIES; k++) begin
          if (k / (SLV_ST_ENTRIES / SLV_ST_SETS) == int'(acc_clear_set)) chk_shadow_valid[k] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ac_u2_q) begin
      // an irc tile's squares, shifted right by 2e + 12 and rounded half up
      chk_upd_r2  <= SLV_ST_R2_W'(chk_weight(ac_u2_sq0_q, ac_u2_shift_q))
          + SLV_ST_R2_W'(chk_weight(ac_u2_sq1_q, ac_u2_shift_q));
      chk_upd_res <= SLV_ST_RACC_W'(ac_u2_res_q);
      chk_upd_sig <= SLV_ST_SACC_W'(ac_u2_sig_q);
    end
  end

  function automatic logic [SqW-1:0] chk_weight(logic [SqW-1:0] square, logic [SLV_ST_SHIFT_W-1:0] shift);
    logic [SqW:0] rounded;
    if (shift == 0) return square;
    rounded = ({1'b0, square} + ((SqW + 1)'(1) << (shift - 1))) >> shift;
    return rounded[SqW-1:0];
  endfunction

  always_comb begin
    chk_old = chk_shadow_valid[ac_u3_addr_q] ? chk_shadow[ac_u3_addr_q] : '0;
    chk_want[SLV_ST_R2_LSB+:SLV_ST_R2_W] = chk_old[SLV_ST_R2_LSB+:SLV_ST_R2_W] + chk_upd_r2;
    chk_want[SLV_ST_RACC_LSB+:SLV_ST_RACC_W] = chk_old[SLV_ST_RACC_LSB+:SLV_ST_RACC_W] + chk_upd_res;
    chk_want[SLV_ST_SACC_LSB+:SLV_ST_SACC_W] = chk_old[SLV_ST_SACC_LSB+:SLV_ST_SACC_W] + chk_upd_sig;
  end

  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed) ac_u3_q |-> ac_u3_data_q == chk_want);

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      ac_u2_q |-> !ac_r2_sum[SLV_ST_R2_W] && !ac_res_sum[SLV_ST_RACC_W] && !ac_sig_sum[SLV_ST_SACC_W]);

  a_no_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed)
      acc_clear && ac_u3_q |-> ac_u3_addr_q[SLV_ST_ENTRY_AW-1] != acc_clear_set);

endmodule

bind slv_stats slv_stats_chk u_stats_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_st_valid  (lane_st_valid),
    .lane_st_rec    (lane_st_rec),
    .take           (st_take),
    .acc_push       (st_take & ~st_rec_erase),
    .hold_full      (u_acc.ac_full_q),
    .hold_done      (u_acc.ac_done_mask),
    .form_go        (form_go),
    .form_go_set    (form_go_set),
    .form_busy      (form_busy),
    .form_set       (form_set),
    .form_done      (form_done),
    .set_busy       ({st_busy_q[1], st_busy_q[0]}),
    .set_timer      ({st_timer_q[1], st_timer_q[0]}),
    .tiles          (st_tiles_q),
    .tile_inc       ({st_tile_inc[1], st_tile_inc[0]}),
    .erased         (st_erased_q),
    .erase_inc      ({st_erase_inc[1], st_erase_inc[0]}),
    .acc_write      (u_acc.ac_u3_q),
    .acc_waddr      (u_acc.ac_u3_addr_q),
    .host_st_rd_word(host_st_rd_word),
    .host_st_ack    (host_st_ack),
    .st_rd_data     (st_rd_data),
    .st_ready       (st_ready),
    .st_waiting     (st_waiting),
    .st_seq         (st_seq),
    .st_ev_publish  (st_ev_publish),
    .st_ev_overrun  (st_ev_overrun),
    .st_ev_drop     (st_ev_drop),
    .st_ev_drop_log (st_ev_drop_log),
    .st_ev_drop_alloc(st_ev_drop_alloc),
    .st_ev_drop_slot(st_ev_drop_slot)
);

bind slv_stats_acc slv_stats_acc_chk u_stats_acc_chk (.*);
