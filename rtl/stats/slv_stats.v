module slv_stats (
    clk,
    rst_n,
    lane_st_valid,
    lane_st_rec,
    tm_commit,
    tm_act_slot,
    host_act_table,
    host_st_rd_word,
    host_st_ack,
    st_rd_data,
    st_ready,
    st_waiting,
    st_front_slot,
    st_seq,
    st_ev_publish,
    st_ev_overrun,
    st_ev_drop,
    st_ev_drop_log,
    st_ev_drop_alloc,
    st_ev_drop_slot
);

  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_regs.vh"
  `include "slv_events.vh"
  `include "slv_stats.vh"

  input wire clk;
  input wire rst_n;
  input wire [SLV_NUM_LANE-1:0] lane_st_valid;
  input wire [SLV_NUM_LANE*SLV_ST_REC_W-1:0] lane_st_rec;
  input wire tm_commit;
  input wire [SLV_SLOT_W-1:0] tm_act_slot;
  // only valid, rnti and layers of each entry are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_ATABLE_W-1:0] host_act_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_ST_WORD_W-1:0] host_st_rd_word;
  input wire host_st_ack;
  output wire [SLV_APB_DW-1:0] st_rd_data;
  output wire st_ready;
  output wire st_waiting;
  output wire [SLV_SLOT_W-1:0] st_front_slot;
  output wire [SLV_ST_SEQ_W-1:0] st_seq;
  output wire st_ev_publish;
  output wire st_ev_overrun;
  output wire [SLV_EV_DROP_W-1:0] st_ev_drop;
  output wire st_ev_drop_log;
  output wire [SLV_ALLOC_W-1:0] st_ev_drop_alloc;
  output wire [SLV_SLOT_W-1:0] st_ev_drop_slot;

  localparam INFO_RNTI_LSB = 0;
  localparam INFO_LAYERS_LSB = INFO_RNTI_LSB + SLV_RNTI_W;
  localparam INFO_VALID_LSB = INFO_LAYERS_LSB + SLV_LAYERS_W;
  localparam INFO_W = INFO_VALID_LSB + 1;
  localparam INFO_TABLE_W = SLV_NUM_ALLOC * INFO_W;
  localparam CNT_TABLE_W = SLV_NUM_ALLOC * SLV_ST_CNT_W;
  localparam NREC_TABLE_W = SLV_NUM_ALLOC * SLV_NREC_W;
  localparam PG_WORD_W = 4;
  localparam [SLV_ST_TIMER_W-1:0] TIMER_DRAIN = SLV_ST_DRAIN;
  localparam [SLV_ST_TIMER_W-1:0] TIMER_FORM = SLV_ST_FORM_WAIT;

  integer lane;
  integer set;
  integer alloc;

  // record fields
  wire [SLV_NUM_LANE-1:0] st_rec_set;
  wire [SLV_NUM_LANE-1:0] st_rec_erase;
  wire [SLV_NUM_LANE*SLV_ALLOC_W-1:0] st_rec_alloc;
  wire [SLV_NUM_LANE*SLV_SLOT_W-1:0] st_rec_slot;
  wire [SLV_NUM_LANE*SLV_NREC_W-1:0] st_rec_nrec;

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < SLV_NUM_LANE; lane_g = lane_g + 1) begin : g_rec
      assign st_rec_set[lane_g] = lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_SLOT_LSB];
      assign st_rec_erase[lane_g] = lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_ERASE_LSB];
      assign st_rec_alloc[lane_g*SLV_ALLOC_W+:SLV_ALLOC_W] = lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_ALLOC_LSB+:SLV_ALLOC_W];
      assign st_rec_slot[lane_g*SLV_SLOT_W+:SLV_SLOT_W] = lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_SLOT_LSB+:SLV_SLOT_W];
      // an irc tile's 2^(-2e) is in its accumulated squares already
      assign st_rec_nrec[lane_g*SLV_NREC_W+:SLV_NREC_W] = lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_IRC_LSB] ?
          SLV_ST_IRC_NREC : lane_st_rec[lane_g*SLV_ST_REC_W+SLV_ST_NREC_LSB+:SLV_NREC_W];
    end
  endgenerate

  // set states: open, drain (timer up to 256), closed (until the page is placed)
  reg                      st_busy_q      [0:SLV_ST_SETS-1];
  reg [SLV_ST_TIMER_W-1:0] st_timer_q     [0:SLV_ST_SETS-1];
  reg [    SLV_SLOT_W-1:0] st_end_slot_q  [0:SLV_ST_SETS-1];
  reg                      st_stale_q     [0:SLV_ST_SETS-1];
  reg [    SLV_SLOT_W-1:0] st_stale_slot_q[0:SLV_ST_SETS-1];
  reg [  INFO_TABLE_W-1:0] st_info_q      [0:SLV_ST_SETS-1];
  reg                      st_older_q;

  // acceptance on arrival
  reg [  SLV_NUM_LANE-1:0] st_take;
  reg [  SLV_NUM_LANE-1:0] st_drop;
  reg                      st_open;
  reg                      st_drain;
  reg [    SLV_SLOT_W-1:0] st_slot;

  always @(*) begin
    for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
      st_slot = st_rec_slot[lane*SLV_SLOT_W+:SLV_SLOT_W];
      st_open = ~st_busy_q[st_rec_set[lane]]
          & ~(st_stale_q[st_rec_set[lane]] & (st_slot == st_stale_slot_q[st_rec_set[lane]]));
      st_drain = st_busy_q[st_rec_set[lane]] & (st_timer_q[st_rec_set[lane]] <= TIMER_DRAIN)
          & (st_slot == st_end_slot_q[st_rec_set[lane]]);
      st_take[lane] = lane_st_valid[lane] & (st_open | st_drain);
      st_drop[lane] = lane_st_valid[lane] & ~(st_open | st_drain);
    end
  end

  // dropped records: all counted, the lowest lane's reported to the log once per slot
  reg  [SLV_EV_DROP_W-1:0] st_drop_count;
  reg  [  SLV_ALLOC_W-1:0] st_drop_alloc;
  reg  [   SLV_SLOT_W-1:0] st_drop_slot;
  wire                     st_drop_new;
  reg  [SLV_EV_DROP_W-1:0] st_drop_count_q;
  reg                      st_drop_log_q;
  reg                      st_drop_sent_q;
  reg  [  SLV_ALLOC_W-1:0] st_drop_alloc_q;
  reg  [   SLV_SLOT_W-1:0] st_drop_slot_q;

  always @(*) begin
    st_drop_count = {SLV_EV_DROP_W{1'b0}};
    st_drop_alloc = {SLV_ALLOC_W{1'b0}};
    st_drop_slot  = {SLV_SLOT_W{1'b0}};
    for (lane = SLV_NUM_LANE - 1; lane >= 0; lane = lane - 1) begin
      st_drop_count = st_drop_count + {{(SLV_EV_DROP_W - 1) {1'b0}}, st_drop[lane]};
      if (st_drop[lane]) begin
        st_drop_alloc = st_rec_alloc[lane*SLV_ALLOC_W+:SLV_ALLOC_W];
        st_drop_slot  = st_rec_slot[lane*SLV_SLOT_W+:SLV_SLOT_W];
      end
    end
  end

  assign st_drop_new = (|st_drop) & (~st_drop_sent_q | (st_drop_slot != st_drop_slot_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_drop_count_q <= {SLV_EV_DROP_W{1'b0}};
      st_drop_log_q   <= 1'b0;
      st_drop_sent_q  <= 1'b0;
      st_drop_alloc_q <= {SLV_ALLOC_W{1'b0}};
      st_drop_slot_q  <= {SLV_SLOT_W{1'b0}};
    end else begin
      st_drop_count_q <= st_drop_count;
      st_drop_log_q   <= st_drop_new;
      if (st_drop_new) begin
        st_drop_sent_q  <= 1'b1;
        st_drop_alloc_q <= st_drop_alloc;
        st_drop_slot_q  <= st_drop_slot;
      end
    end
  end

  assign st_ev_drop = st_drop_count_q;
  assign st_ev_drop_log = st_drop_log_q;
  assign st_ev_drop_alloc = st_drop_alloc_q;
  assign st_ev_drop_slot = st_drop_slot_q;

  // commit of the ending slot
  reg  [INFO_TABLE_W-1:0] st_table_info;
  wire                    st_cm_set;
  wire                    st_cm_any;
  wire                    st_cm_form;
  wire                    st_cm_skip;

  always @(*) begin
    for (alloc = 0; alloc < SLV_NUM_ALLOC; alloc = alloc + 1) begin
      st_table_info[alloc*INFO_W+INFO_RNTI_LSB+:SLV_RNTI_W] =
          host_act_table[alloc*SLV_AE_W+SLV_AE_RNTI_LSB+:SLV_RNTI_W];
      st_table_info[alloc*INFO_W+INFO_LAYERS_LSB+:SLV_LAYERS_W] =
          host_act_table[alloc*SLV_AE_W+SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
      st_table_info[alloc*INFO_W+INFO_VALID_LSB] = host_act_table[alloc*SLV_AE_W+SLV_AE_VALID_LSB];
    end
  end

  assign st_cm_set  = tm_act_slot[0];
  assign st_cm_any  = |(st_table_info &{SLV_NUM_ALLOC{{1'b1}, {(INFO_W - 1) {1'b0}}}});
  assign st_cm_form = tm_commit & st_cm_any & ~st_busy_q[st_cm_set];
  assign st_cm_skip = tm_commit & st_cm_any & st_busy_q[st_cm_set];

  // formation engine handshake
  wire form_busy;
  wire form_set;
  wire form_done;
  reg  st_ready_set[0:SLV_ST_SETS-1];
  wire form_go;
  wire form_go_set;

  always @(*) begin
    for (set = 0; set < SLV_ST_SETS; set = set + 1) begin
      st_ready_set[set] = st_busy_q[set] & (st_timer_q[set] == TIMER_FORM) & ~(form_busy & (form_set == set[0]));
    end
  end

  assign form_go = ~form_busy & (st_ready_set[0] | st_ready_set[1]);
  assign form_go_set = (st_ready_set[0] & st_ready_set[1]) ? st_older_q : st_ready_set[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_older_q <= 1'b0;
      for (set = 0; set < SLV_ST_SETS; set = set + 1) begin
        st_busy_q[set]       <= 1'b0;
        st_timer_q[set]      <= {SLV_ST_TIMER_W{1'b0}};
        st_end_slot_q[set]   <= {SLV_SLOT_W{1'b0}};
        st_stale_q[set]      <= 1'b0;
        st_stale_slot_q[set] <= {SLV_SLOT_W{1'b0}};
      end
    end else begin
      if (st_cm_form) begin
        st_older_q <= st_busy_q[~st_cm_set] ? ~st_cm_set : st_cm_set;
      end
      for (set = 0; set < SLV_ST_SETS; set = set + 1) begin
        if (st_cm_form && st_cm_set == set[0]) begin
          st_busy_q[set]     <= 1'b1;
          st_timer_q[set]    <= {{(SLV_ST_TIMER_W - 1) {1'b0}}, 1'b1};
          st_end_slot_q[set] <= tm_act_slot;
          st_stale_q[set]    <= 1'b0;
        end else if (form_done && form_set == set[0]) begin
          st_busy_q[set] <= 1'b0;
        end else if (st_busy_q[set] && st_timer_q[set] != TIMER_FORM) begin
          st_timer_q[set] <= st_timer_q[set] + 1'b1;
        end
        if (st_cm_skip && st_cm_set == set[0]) begin
          st_stale_q[set]      <= 1'b1;
          st_stale_slot_q[set] <= tm_act_slot;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (st_cm_form) begin
      st_info_q[st_cm_set] <= st_table_info;
    end
  end

  // tile and erased counts, noise reciprocal, per set and allocation, one cycle after arrival
  reg [            SLV_NUM_LANE-1:0] st_cnt_take_q;
  reg [            SLV_NUM_LANE-1:0] st_cnt_set_q;
  reg [            SLV_NUM_LANE-1:0] st_cnt_erase_q;
  reg [SLV_NUM_LANE*SLV_ALLOC_W-1:0] st_cnt_alloc_q;
  reg [ SLV_NUM_LANE*SLV_NREC_W-1:0] st_cnt_nrec_q;

  // entry decoded on arrival, one bit per set and allocation
  localparam CNT_ENTRIES = SLV_ST_SETS * SLV_NUM_ALLOC;

  reg                                    st_match;
  reg     [SLV_NUM_LANE*CNT_ENTRIES-1:0] st_hit_tile;
  reg     [SLV_NUM_LANE*CNT_ENTRIES-1:0] st_hit_erase;
  reg     [SLV_NUM_LANE*CNT_ENTRIES-1:0] st_hit_tile_q;
  reg     [SLV_NUM_LANE*CNT_ENTRIES-1:0] st_hit_erase_q;
  integer                                entry;

  always @(*) begin
    for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
      for (entry = 0; entry < CNT_ENTRIES; entry = entry + 1) begin
        st_match = st_take[lane]
            & ({st_rec_set[lane], st_rec_alloc[lane*SLV_ALLOC_W+:SLV_ALLOC_W]} == entry[SLV_ALLOC_W:0]);
        st_hit_tile[lane*CNT_ENTRIES+entry] = st_match & ~st_rec_erase[lane];
        st_hit_erase[lane*CNT_ENTRIES+entry] = st_match & st_rec_erase[lane];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_cnt_take_q  <= {SLV_NUM_LANE{1'b0}};
      st_hit_tile_q  <= {(SLV_NUM_LANE * CNT_ENTRIES) {1'b0}};
      st_hit_erase_q <= {(SLV_NUM_LANE * CNT_ENTRIES) {1'b0}};
    end else begin
      st_cnt_take_q  <= st_take;
      st_hit_tile_q  <= st_hit_tile;
      st_hit_erase_q <= st_hit_erase;
    end
  end

  always @(posedge clk) begin
    st_cnt_set_q   <= st_rec_set;
    st_cnt_erase_q <= st_rec_erase;
    st_cnt_alloc_q <= st_rec_alloc;
    st_cnt_nrec_q  <= st_rec_nrec;
  end

  reg [SLV_ST_SETS*CNT_TABLE_W-1:0] st_tiles_q;
  reg [SLV_ST_SETS*CNT_TABLE_W-1:0] st_erased_q;
  reg [SLV_ST_SETS*NREC_TABLE_W-1:0] st_nrec_q;
  reg [CNT_TABLE_W-1:0] st_tile_inc[0:SLV_ST_SETS-1];
  reg [CNT_TABLE_W-1:0] st_erase_inc[0:SLV_ST_SETS-1];

  always @(*) begin
    for (set = 0; set < SLV_ST_SETS; set = set + 1) begin
      st_tile_inc[set]  = {CNT_TABLE_W{1'b0}};
      st_erase_inc[set] = {CNT_TABLE_W{1'b0}};
      for (alloc = 0; alloc < SLV_NUM_ALLOC; alloc = alloc + 1) begin
        for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
          st_tile_inc[set][alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W] = st_tile_inc[set][alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W]
              + {{(SLV_ST_CNT_W - 1) {1'b0}}, st_hit_tile_q[lane*CNT_ENTRIES+set*SLV_NUM_ALLOC+alloc]};
          st_erase_inc[set][alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W] = st_erase_inc[set][alloc*SLV_ST_CNT_W+:SLV_ST_CNT_W]
              + {{(SLV_ST_CNT_W - 1) {1'b0}}, st_hit_erase_q[lane*CNT_ENTRIES+set*SLV_NUM_ALLOC+alloc]};
        end
      end
    end
  end

  genvar set_g;
  genvar alloc_g;
  generate
    for (set_g = 0; set_g < SLV_ST_SETS; set_g = set_g + 1) begin : g_count_set
      for (alloc_g = 0; alloc_g < SLV_NUM_ALLOC; alloc_g = alloc_g + 1) begin : g_count_alloc
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            st_tiles_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W]  <= {SLV_ST_CNT_W{1'b0}};
            st_erased_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W] <= {SLV_ST_CNT_W{1'b0}};
          end else if (form_done && form_set == set_g) begin
            st_tiles_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W]  <= {SLV_ST_CNT_W{1'b0}};
            st_erased_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W] <= {SLV_ST_CNT_W{1'b0}};
          end else begin
            st_tiles_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W] <=
                st_tiles_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W]
                + st_tile_inc[set_g][alloc_g*SLV_ST_CNT_W+:SLV_ST_CNT_W];
            st_erased_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W] <=
                st_erased_q[(set_g*SLV_NUM_ALLOC+alloc_g)*SLV_ST_CNT_W+:SLV_ST_CNT_W]
                + st_erase_inc[set_g][alloc_g*SLV_ST_CNT_W+:SLV_ST_CNT_W];
          end
        end
      end
    end
  endgenerate

  // the highest lane's reciprocal is written last
  always @(posedge clk) begin
    for (lane = 0; lane < SLV_NUM_LANE; lane = lane + 1) begin
      if (st_cnt_take_q[lane] && !st_cnt_erase_q[lane]) begin
        st_nrec_q[{st_cnt_set_q[lane], st_cnt_alloc_q[lane*SLV_ALLOC_W+:SLV_ALLOC_W]}*SLV_NREC_W+:SLV_NREC_W] <=
            st_cnt_nrec_q[lane*SLV_NREC_W+:SLV_NREC_W];
      end
    end
  end

  // accumulators
  wire                       form_rd;
  wire [SLV_ST_ENTRY_AW-1:0] form_raddr;
  wire [   SLV_ST_ACC_W-1:0] form_rdata;

  slv_stats_acc u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_push     (st_take & ~st_rec_erase),
      .lane_st_rec  (lane_st_rec),
      .form_rd      (form_rd),
      .form_raddr   (form_raddr),
      .form_rdata   (form_rdata),
      .acc_clear    (form_done),
      .acc_clear_set(form_set)
  );

  // formation
  wire                   pg_we;
  wire [SLV_ALLOC_W-1:0] pg_alloc;
  wire [  PG_WORD_W-1:0] pg_word;
  wire [ SLV_APB_DW-1:0] pg_data;

  slv_stats_form u_form (
      .clk        (clk),
      .rst_n      (rst_n),
      .form_go    (form_go),
      .form_go_set(form_go_set),
      .form_info  (st_info_q[form_set]),
      .form_tiles (st_tiles_q[form_set*CNT_TABLE_W+:CNT_TABLE_W]),
      .form_erased(st_erased_q[form_set*CNT_TABLE_W+:CNT_TABLE_W]),
      .form_nrec  (st_nrec_q[form_set*NREC_TABLE_W+:NREC_TABLE_W]),
      .form_rd    (form_rd),
      .form_raddr (form_raddr),
      .form_rdata (form_rdata),
      .form_busy  (form_busy),
      .form_set   (form_set),
      .form_done  (form_done),
      .pg_we      (pg_we),
      .pg_alloc   (pg_alloc),
      .pg_word    (pg_word),
      .pg_data    (pg_data)
  );

  // pages
  slv_stats_page u_page (
      .clk            (clk),
      .rst_n          (rst_n),
      .pg_we          (pg_we),
      .pg_alloc       (pg_alloc),
      .pg_word        (pg_word),
      .pg_data        (pg_data),
      .pg_place       (form_done),
      .pg_place_slot  (st_end_slot_q[form_set]),
      .host_st_rd_word(host_st_rd_word),
      .host_st_ack    (host_st_ack),
      .st_rd_data     (st_rd_data),
      .st_ready       (st_ready),
      .st_waiting     (st_waiting),
      .st_front_slot  (st_front_slot),
      .st_seq         (st_seq),
      .st_ev_publish  (st_ev_publish),
      .st_ev_overrun  (st_ev_overrun)
  );

endmodule
