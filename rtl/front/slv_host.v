module slv_host (
    clk,
    rst_n,
    port_en,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    tm_capture,
    tm_commit,
    tm_pend_valid,
    tm_act_valid,
    tm_deferred,
    tm_slot_next,
    tm_pend_slot,
    tm_act_slot,
    host_armed,
    host_slot_load,
    host_slot_value,
    host_act_table,
    ev_pulse,
    time_count,
    ing_ev_sym,
    ing_ev_slot,
    ing_ev_li_cause,
    ing_ev_li_sym,
    ing_ev_li_slot,
    cs_ev_alloc,
    cs_ev_slot,
    out_ev_alloc,
    out_ev_rnti,
    out_ev_slot,
    out_ev_sym,
    host_in_deadline,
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
    st_ev_drop_slot,
    ing_ev_irc_alloc,
    ing_ev_irc_rnti,
    host_irc_load_en,
    host_irc_load_shift,
    irq
);

  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_events.vh"
  `include "slv_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [SLV_APB_AW-1:0] s_apb_paddr;
  input wire [SLV_APB_DW-1:0] s_apb_pwdata;
  input wire [SLV_APB_DW/8-1:0] s_apb_pstrb;
  // protection attributes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SLV_APB_DW-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  input wire tm_capture;
  input wire tm_commit;
  input wire tm_pend_valid;
  input wire tm_act_valid;
  input wire tm_deferred;
  input wire [SLV_SLOT_W-1:0] tm_slot_next;
  input wire [SLV_SLOT_W-1:0] tm_pend_slot;
  input wire [SLV_SLOT_W-1:0] tm_act_slot;
  output wire host_armed;
  output wire host_slot_load;
  output wire [SLV_SLOT_W-1:0] host_slot_value;
  output wire [SLV_ATABLE_W-1:0] host_act_table;
  input wire [SLV_EV_NUM-1:0] ev_pulse;
  input wire [SLV_TIME_W-1:0] time_count;
  input wire [SLV_SYM_W-1:0] ing_ev_sym;
  input wire [SLV_SLOT_W-1:0] ing_ev_slot;
  input wire ing_ev_li_cause;
  input wire [SLV_SYM_W-1:0] ing_ev_li_sym;
  input wire [SLV_SLOT_W-1:0] ing_ev_li_slot;
  input wire [SLV_ALLOC_W-1:0] cs_ev_alloc;
  input wire [SLV_SLOT_W-1:0] cs_ev_slot;
  input wire [SLV_ALLOC_W-1:0] out_ev_alloc;
  input wire [SLV_RNTI_W-1:0] out_ev_rnti;
  input wire [SLV_SLOT_W-1:0] out_ev_slot;
  input wire [SLV_SYM_W-1:0] out_ev_sym;
  output wire [SLV_IN_DEADLINE_W-1:0] host_in_deadline;
  output wire [SLV_ST_WORD_W-1:0] host_st_rd_word;
  output wire host_st_ack;
  input wire [SLV_APB_DW-1:0] st_rd_data;
  input wire st_ready;
  input wire st_waiting;
  input wire [SLV_SLOT_W-1:0] st_front_slot;
  input wire [SLV_ST_SEQ_W-1:0] st_seq;
  input wire st_ev_publish;
  input wire st_ev_overrun;
  input wire [SLV_EV_DROP_W-1:0] st_ev_drop;
  input wire st_ev_drop_log;
  input wire [SLV_ALLOC_W-1:0] st_ev_drop_alloc;
  input wire [SLV_SLOT_W-1:0] st_ev_drop_slot;
  input wire [SLV_ALLOC_W-1:0] ing_ev_irc_alloc;
  input wire [SLV_RNTI_W-1:0] ing_ev_irc_rnti;
  output wire host_irc_load_en;
  output wire [SLV_IRC_LOAD_SHIFT_W-1:0] host_irc_load_shift;
  output wire irq;


  localparam HOST_STRB_W = SLV_APB_DW / 8;
  localparam HOST_WORD_BYTES = SLV_APB_DW / 8;
  localparam HOST_TABLE_BYTES = SLV_NUM_ALLOC * SLV_DW_PER_ENTRY * HOST_WORD_BYTES;
  localparam HOST_CNT_BYTES = SLV_NUM_CNT * HOST_WORD_BYTES;
  localparam HOST_STATS_BYTES = SLV_NUM_ALLOC * SLV_ST_WORDS_PER_ALLOC * HOST_WORD_BYTES;
  localparam HOST_CNT_IDX_W = 4;
  localparam HOST_CNT_INC_W = SLV_ALLOC_CNT_W;
  localparam [SLV_ALLOC_CNT_W-1:0] HOST_COUNT_MAX = SLV_NUM_ALLOC;
  localparam HOST_WORD_LSB = 2;
  localparam HOST_TAB_ENTRY_LSB = 2;
  localparam [1:0] HOST_EVLOG_LAST_WORD = 2'd3;
  localparam HOST_LOST_W = 4;
  localparam HOST_ALIGN = SLV_EVLOG_LAT - SLV_EV_LAT;

  // register selects
  localparam HOST_SEL_ID = 0;
  localparam HOST_SEL_SLOT = 1;
  localparam HOST_SEL_COUNT = 2;
  localparam HOST_SEL_ARM = 3;
  localparam HOST_SEL_STATUS = 4;
  localparam HOST_SEL_IRQ_STATUS = 5;
  localparam HOST_SEL_IRQ_MASK = 6;
  localparam HOST_SEL_CNT_CLEAR = 7;
  localparam HOST_SEL_IN_DEADLINE = 8;
  localparam HOST_SEL_EVLOG_STATUS = 9;
  localparam HOST_SEL_STATS_STATUS = 10;
  localparam HOST_SEL_STATS_ACK = 11;
  localparam HOST_SEL_EVLOG_DATA = 12;
  localparam HOST_SEL_CNT = 13;
  localparam HOST_SEL_SHADOW = 14;
  localparam HOST_SEL_ACT = 15;
  localparam HOST_SEL_PEND = 16;
  localparam HOST_SEL_STATS = 17;
  localparam HOST_SEL_IRC_CTRL = 18;
  localparam HOST_NUM_SEL = 19;
  localparam [HOST_NUM_SEL-1:0] HOST_READ_ONLY = (1 << HOST_SEL_ID) | (1 << HOST_SEL_STATUS) |
      (1 << HOST_SEL_STATS_STATUS) | (1 << HOST_SEL_EVLOG_DATA) | (1 << HOST_SEL_CNT) |
      (1 << HOST_SEL_ACT) | (1 << HOST_SEL_PEND) | (1 << HOST_SEL_STATS);

  // address decode
  wire                     host_access;
  wire                     host_setup;
  wire                     host_aligned;
  wire [ HOST_NUM_SEL-1:0] host_sel_d;
  reg  [ HOST_NUM_SEL-1:0] host_sel_q;
  reg  [SLV_ST_WORD_W-1:0] host_word_q;

  assign host_access = s_apb_psel && s_apb_penable && port_en;
  assign host_setup = s_apb_psel && !host_access;
  assign host_aligned = s_apb_paddr[1:0] == 2'b00;

  assign host_sel_d[HOST_SEL_ID] = host_aligned && s_apb_paddr == SLV_REG_ID;
  assign host_sel_d[HOST_SEL_SLOT] = host_aligned && s_apb_paddr == SLV_REG_SLOT_NEXT;
  assign host_sel_d[HOST_SEL_COUNT] = host_aligned && s_apb_paddr == SLV_REG_ALLOC_COUNT;
  assign host_sel_d[HOST_SEL_ARM] = host_aligned && s_apb_paddr == SLV_REG_ARM;
  assign host_sel_d[HOST_SEL_STATUS] = host_aligned && s_apb_paddr == SLV_REG_STATUS;
  assign host_sel_d[HOST_SEL_IRQ_STATUS] = host_aligned && s_apb_paddr == SLV_REG_IRQ_STATUS;
  assign host_sel_d[HOST_SEL_IRQ_MASK] = host_aligned && s_apb_paddr == SLV_REG_IRQ_MASK;
  assign host_sel_d[HOST_SEL_CNT_CLEAR] = host_aligned && s_apb_paddr == SLV_REG_CNT_CLEAR;
  assign host_sel_d[HOST_SEL_IN_DEADLINE] = host_aligned && s_apb_paddr == SLV_REG_IN_DEADLINE;
  assign host_sel_d[HOST_SEL_EVLOG_STATUS] = host_aligned && s_apb_paddr == SLV_REG_EVLOG_STATUS;
  assign host_sel_d[HOST_SEL_STATS_STATUS] = host_aligned && s_apb_paddr == SLV_REG_STATS_STATUS;
  assign host_sel_d[HOST_SEL_STATS_ACK] = host_aligned && s_apb_paddr == SLV_REG_STATS_ACK;
  assign host_sel_d[HOST_SEL_EVLOG_DATA] = host_aligned && s_apb_paddr >= SLV_REG_EVLOG_DATA0 &&
      s_apb_paddr <= SLV_REG_EVLOG_DATA3;
  assign host_sel_d[HOST_SEL_IRC_CTRL] = host_aligned && s_apb_paddr == SLV_REG_IRC_CTRL;
  assign host_sel_d[HOST_SEL_CNT] = host_aligned && s_apb_paddr >= SLV_REG_CNT_BASE &&
      s_apb_paddr < SLV_REG_CNT_BASE + HOST_CNT_BYTES;
  assign host_sel_d[HOST_SEL_SHADOW] = host_aligned && s_apb_paddr >= SLV_REG_SHADOW_BASE &&
      s_apb_paddr < SLV_REG_SHADOW_BASE + HOST_TABLE_BYTES;
  assign host_sel_d[HOST_SEL_ACT] = host_aligned && s_apb_paddr >= SLV_REG_ACTIVE_BASE &&
      s_apb_paddr < SLV_REG_ACTIVE_BASE + HOST_TABLE_BYTES;
  assign host_sel_d[HOST_SEL_PEND] = host_aligned && s_apb_paddr >= SLV_REG_PENDING_BASE &&
      s_apb_paddr < SLV_REG_PENDING_BASE + HOST_TABLE_BYTES;
  assign host_sel_d[HOST_SEL_STATS] = host_aligned && s_apb_paddr >= SLV_REG_STATS_BASE &&
      s_apb_paddr < SLV_REG_STATS_BASE + HOST_STATS_BYTES;

  // PADDR is stable from the setup cycle on, so a waited access phase decodes again harmlessly
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_sel_q  <= {HOST_NUM_SEL{1'b0}};
      host_word_q <= {SLV_ST_WORD_W{1'b0}};
    end else if (host_setup) begin
      host_sel_q  <= host_sel_d;
      host_word_q <= s_apb_paddr[HOST_WORD_LSB+:SLV_ST_WORD_W];
    end
  end

  // access checks
  reg  [SLV_ALLOC_CNT_W-1:0] host_alloc_count_q;
  wire                       host_mapped;
  wire                       host_read_only;
  wire                       host_count_bad;
  wire [     SLV_APB_DW-1:0] host_count_word;
  wire                       host_error;
  wire                       host_wr_ok;
  wire [   HOST_NUM_SEL-1:0] host_wr_sel;
  wire [     SLV_APB_DW-1:0] host_byte_mask;
  wire [     SLV_APB_DW-1:0] host_wdata_bits;
  wire [ HOST_CNT_IDX_W-1:0] host_cnt_idx;
  wire [                1:0] host_evlog_word;
  wire                       host_pop;

  genvar strb_idx;
  generate
    for (strb_idx = 0; strb_idx < HOST_STRB_W; strb_idx = strb_idx + 1) begin : g_strb
      assign host_byte_mask[strb_idx*8+:8] = {8{s_apb_pstrb[strb_idx]}};
    end
  endgenerate

  assign host_mapped = |host_sel_q;
  assign host_read_only = |(host_sel_q & HOST_READ_ONLY);

  // reserved bits count too, so that a count of 32 or more is refused rather than truncated
  assign host_count_word = ({{(SLV_APB_DW - SLV_ALLOC_CNT_W) {1'b0}}, host_alloc_count_q} &
      ~host_byte_mask) | (s_apb_pwdata & host_byte_mask);
  assign host_count_bad = host_sel_q[HOST_SEL_COUNT] && host_count_word > HOST_COUNT_MAX;
  assign host_error = !host_mapped || (s_apb_pwrite && (host_read_only || host_count_bad));
  assign host_wr_ok = host_access && s_apb_pwrite && !host_error;
  assign host_wr_sel = host_wr_ok ? host_sel_q : {HOST_NUM_SEL{1'b0}};

  // written ones, each bit under the strobe of its byte lane
  assign host_wdata_bits = s_apb_pwdata & host_byte_mask;

  assign host_cnt_idx = host_word_q[HOST_CNT_IDX_W-1:0];
  assign host_evlog_word = host_word_q[1:0];
  assign host_pop = host_access && !s_apb_pwrite && host_sel_q[HOST_SEL_EVLOG_DATA] &&
      host_evlog_word == HOST_EVLOG_LAST_WORD;

  // control registers
  reg                          host_armed_q;
  reg  [      SLV_NUM_IRQ-1:0] host_irq_status_q;
  reg  [      SLV_NUM_IRQ-1:0] host_irq_mask_q;
  reg                          host_irq_q;
  reg                          host_slot_load_q;
  reg  [       SLV_SLOT_W-1:0] host_slot_value_q;
  reg  [SLV_IN_DEADLINE_W-1:0] host_in_deadline_q;
  reg                          host_evlog_lost_q;
  wire [      SLV_NUM_IRQ-1:0] host_irq_set;
  wire [      SLV_NUM_IRQ-1:0] host_irq_clear;
  wire [      SLV_NUM_IRQ-1:0] host_irq_status_d;
  wire [      SLV_NUM_IRQ-1:0] host_irq_mask_d;
  wire [      SLV_NUM_CNT-1:0] host_cnt_clear;
  wire [  SLV_ALLOC_CNT_W-1:0] host_pend_bad;
  wire [  SLV_ALLOC_CNT_W-1:0] host_act_count;
  wire [      HOST_LOST_W-1:0] host_log_lost;
  wire [  SLV_ELS_LEVEL_W-1:0] host_log_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_alloc_count_q <= {SLV_ALLOC_CNT_W{1'b0}};
    end else if (host_wr_sel[HOST_SEL_COUNT]) begin
      host_alloc_count_q <= host_count_word[SLV_ALLOC_CNT_W-1:0];
    end
  end

  // a write in the capture cycle lands after the capture, which used the old arm bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_armed_q <= 1'b0;
    end else if (host_wr_sel[HOST_SEL_ARM] && s_apb_pstrb[0]) begin
      host_armed_q <= s_apb_pwdata[0];
    end else if (tm_capture) begin
      host_armed_q <= 1'b0;
    end
  end

  // slot number load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_slot_load_q  <= 1'b0;
      host_slot_value_q <= {SLV_SLOT_W{1'b0}};
    end else begin
      host_slot_load_q <= host_wr_sel[HOST_SEL_SLOT] && s_apb_pstrb[0];
      if (host_wr_sel[HOST_SEL_SLOT] && s_apb_pstrb[0]) begin
        host_slot_value_q <= s_apb_pwdata[SLV_SLOT_W-1:0];
      end
    end
  end

  // input deadline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_in_deadline_q <= SLV_IN_DEADLINE_RESET;
    end else if (host_wr_sel[HOST_SEL_IN_DEADLINE]) begin
      host_in_deadline_q <= (host_in_deadline_q & ~host_byte_mask[SLV_IN_DEADLINE_W-1:0]) |
          host_wdata_bits[SLV_IN_DEADLINE_W-1:0];
    end
  end

  // interference rejection control
  reg                            host_irc_load_en_q;
  reg [SLV_IRC_LOAD_SHIFT_W-1:0] host_irc_load_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_irc_load_en_q    <= 1'b0;
      host_irc_load_shift_q <= {SLV_IRC_LOAD_SHIFT_W{1'b0}};
    end else if (host_wr_sel[HOST_SEL_IRC_CTRL]) begin
      if (s_apb_pstrb[SLV_IC_LOAD_EN/8]) begin
        host_irc_load_en_q <= s_apb_pwdata[SLV_IC_LOAD_EN];
      end
      if (s_apb_pstrb[SLV_IC_LOAD_SHIFT_LSB/8]) begin
        host_irc_load_shift_q <= s_apb_pwdata[SLV_IC_LOAD_SHIFT_LSB+:SLV_IRC_LOAD_SHIFT_W];
      end
    end
  end

  // interrupt status, set wins over clear
  assign host_irq_set[SLV_IRQ_INVALID_DESC] = tm_commit && host_pend_bad != 0;
  assign host_irq_set[SLV_IRQ_SLOT_SKIPPED] = ev_pulse[SLV_EV_SLOT_SKIPPED];
  assign host_irq_set[SLV_IRQ_LATE_CHAN] = ev_pulse[SLV_EV_LATE_CHAN];
  assign host_irq_set[SLV_IRQ_FRAMING] = ev_pulse[SLV_EV_TLAST_MISSING] ||
      ev_pulse[SLV_EV_EARLY_END] || ev_pulse[SLV_EV_SYM_SEQ];
  assign host_irq_set[SLV_IRQ_ERASED_TILE] = ev_pulse[SLV_EV_ERASED_TILE];
  assign host_irq_set[SLV_IRQ_COMMIT] = tm_commit;
  assign host_irq_set[SLV_IRQ_LATE_INPUT] = ev_pulse[SLV_EV_LATE_INPUT];
  assign host_irq_set[SLV_IRQ_LATE_OUTPUT] = ev_pulse[SLV_EV_LATE_OUTPUT];
  assign host_irq_set[SLV_IRQ_EVLOG_LOST] = host_log_lost != {HOST_LOST_W{1'b0}};
  assign host_irq_set[SLV_IRQ_STATS_READY] = st_ev_publish;
  assign host_irq_set[SLV_IRQ_STATS_DROPPED] = st_ev_drop != {SLV_EV_DROP_W{1'b0}};
  assign host_irq_set[SLV_IRQ_IRC_FLOOR] = ev_pulse[SLV_EV_IRC_FLOOR];
  assign host_irq_set[SLV_IRQ_IRC_MISMATCH] = ev_pulse[SLV_EV_IRC_MISMATCH];
  assign host_irq_set[SLV_IRQ_COV_MISPLACED] = ev_pulse[SLV_EV_COV_MISPLACED];

  assign host_irq_clear = host_wr_sel[HOST_SEL_IRQ_STATUS] ?
      host_wdata_bits[SLV_NUM_IRQ-1:0] : {SLV_NUM_IRQ{1'b0}};
  assign host_irq_status_d = (host_irq_status_q & ~host_irq_clear) | host_irq_set;
  assign host_irq_mask_d = host_wr_sel[HOST_SEL_IRQ_MASK] ?
      (host_irq_mask_q & ~host_byte_mask[SLV_NUM_IRQ-1:0]) | host_wdata_bits[SLV_NUM_IRQ-1:0] :
      host_irq_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_irq_status_q <= {SLV_NUM_IRQ{1'b0}};
      host_irq_mask_q   <= {SLV_NUM_IRQ{1'b0}};
      host_irq_q        <= 1'b0;
    end else begin
      host_irq_status_q <= host_irq_status_d;
      host_irq_mask_q   <= host_irq_mask_d;
      host_irq_q        <= |(host_irq_status_d & host_irq_mask_d);
    end
  end

  // event counters, clear before count
  assign host_cnt_clear = host_wr_sel[HOST_SEL_CNT_CLEAR] ?
      host_wdata_bits[SLV_NUM_CNT-1:0] : {SLV_NUM_CNT{1'b0}};

  wire [SLV_NUM_CNT*HOST_CNT_INC_W-1:0] host_cnt_inc;
  wire [SLV_CNT_SLOTS*SLV_CNT_W-1:0] host_cnt;

  assign host_cnt_inc[SLV_CNT_INVALID_DESC*HOST_CNT_INC_W+:HOST_CNT_INC_W] =
      tm_commit ? host_pend_bad : {HOST_CNT_INC_W{1'b0}};
  assign host_cnt_inc[SLV_CNT_SLOT_SKIPPED*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_SLOT_SKIPPED]
  };
  assign host_cnt_inc[SLV_CNT_LATE_CHAN*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_LATE_CHAN]
  };
  assign host_cnt_inc[SLV_CNT_TLAST_MISSING*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_TLAST_MISSING]
  };
  assign host_cnt_inc[SLV_CNT_EARLY_END*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_EARLY_END]
  };
  assign host_cnt_inc[SLV_CNT_SYM_SEQ*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_SYM_SEQ]
  };
  assign host_cnt_inc[SLV_CNT_ERASED_TILE*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_ERASED_TILE]
  };
  assign host_cnt_inc[SLV_CNT_TILE_ISSUED*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_TILE_ISSUED]
  };
  assign host_cnt_inc[SLV_CNT_LATE_INPUT*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_LATE_INPUT]
  };
  assign host_cnt_inc[SLV_CNT_LATE_OUTPUT*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_LATE_OUTPUT]
  };
  assign host_cnt_inc[SLV_CNT_EVLOG_LOST*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - HOST_LOST_W) {1'b0}}, host_log_lost
  };
  assign host_cnt_inc[SLV_CNT_STATS_OVERRUN*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, st_ev_overrun
  };
  assign host_cnt_inc[SLV_CNT_STATS_DROPPED*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - SLV_EV_DROP_W) {1'b0}}, st_ev_drop
  };
  assign host_cnt_inc[SLV_CNT_IRC_FLOOR*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_IRC_FLOOR]
  };
  assign host_cnt_inc[SLV_CNT_IRC_MISMATCH*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_IRC_MISMATCH]
  };
  assign host_cnt_inc[SLV_CNT_COV_MISPLACED*HOST_CNT_INC_W+:HOST_CNT_INC_W] = {
    {(HOST_CNT_INC_W - 1) {1'b0}}, ev_pulse[SLV_EV_COV_MISPLACED]
  };

  genvar cnt_idx;
  generate
    for (cnt_idx = 0; cnt_idx < SLV_NUM_CNT; cnt_idx = cnt_idx + 1) begin : g_cnt
      reg  [SLV_CNT_W-1:0] count_q;
      wire [SLV_CNT_W-1:0] count_base;
      wire [SLV_CNT_W-1:0] count_next;

      assign count_base = host_cnt_clear[cnt_idx] ? {SLV_CNT_W{1'b0}} : count_q;

      if (cnt_idx == SLV_CNT_STATS_DROPPED) begin : g_saturate
        wire [SLV_CNT_W:0] count_sum;

        assign count_sum = {1'b0, count_base} + {{(SLV_CNT_W + 1 - HOST_CNT_INC_W) {1'b0}},
            host_cnt_inc[cnt_idx*HOST_CNT_INC_W+:HOST_CNT_INC_W]};
        assign count_next = count_sum[SLV_CNT_W] ? {SLV_CNT_W{1'b1}} : count_sum[SLV_CNT_W-1:0];
      end else begin : g_wrap
        assign count_next = count_base + {{(SLV_CNT_W - HOST_CNT_INC_W) {1'b0}},
            host_cnt_inc[cnt_idx*HOST_CNT_INC_W+:HOST_CNT_INC_W]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {SLV_CNT_W{1'b0}};
        end else begin
          count_q <= count_next;
        end
      end

      assign host_cnt[cnt_idx*SLV_CNT_W+:SLV_CNT_W] = count_q;
    end
  endgenerate


  // event records
  function [SLV_LR_W-1:0] host_record;
    input [SLV_LOG_KIND_W-1:0] kind;
    input cause;
    input [SLV_ALLOC_W-1:0] alloc;
    input [SLV_SYM_W-1:0] sym;
    input [SLV_SLOT_W-1:0] slot;
    input [SLV_RNTI_W-1:0] rnti;
    reg [SLV_LR_W-1:0] rec;
    begin
      rec = {SLV_LR_W{1'b0}};
      rec[SLV_EL0_KIND_LSB+:SLV_LOG_KIND_W] = kind;
      rec[SLV_EL0_CAUSE] = cause;
      rec[SLV_EL0_ALLOC_LSB+:SLV_ALLOC_W] = alloc;
      rec[SLV_EL0_SYM_LSB+:SLV_SYM_W] = sym;
      rec[SLV_EL0_SLOT_LSB+:SLV_SLOT_W] = slot;
      rec[SLV_LR_RNTI_LSB+:SLV_RNTI_W] = rnti;
      host_record = rec;
    end
  endfunction

  // every kind but late input reaches the host one cycle after its condition, and waits here
  // until late input catches up, so that records of one cycle enter the log together
  localparam HOST_LATE_N = SLV_LOG_NUM_KIND - 1;
  localparam HOST_FIELDS_W = SLV_ALLOC_W + SLV_RNTI_W + SLV_ALLOC_W + SLV_SLOT_W + SLV_ALLOC_W + SLV_RNTI_W + SLV_SLOT_W +
      SLV_SYM_W + SLV_SLOT_W + SLV_ALLOC_W + SLV_SLOT_W + SLV_SYM_W + SLV_SLOT_W;

  reg  [  HOST_LATE_N-1:0] host_align_valid_q [   0:HOST_ALIGN-1];
  reg  [HOST_FIELDS_W-1:0] host_align_fields_q[   0:HOST_ALIGN-1];
  reg  [   SLV_TIME_W-1:0] host_time_q        [0:SLV_EVLOG_LAT-1];
  wire [  HOST_LATE_N-1:0] host_align_valid;
  wire [HOST_FIELDS_W-1:0] host_align_fields;

  assign host_align_valid = {
    ev_pulse[SLV_EV_IRC_MISMATCH],
    st_ev_drop_log,
    ev_pulse[SLV_EV_SYM_SEQ],
    ev_pulse[SLV_EV_EARLY_END],
    ev_pulse[SLV_EV_TLAST_MISSING],
    ev_pulse[SLV_EV_LATE_CHAN],
    ev_pulse[SLV_EV_SLOT_SKIPPED],
    ev_pulse[SLV_EV_LATE_OUTPUT]
  };
  assign host_align_fields = {
    ing_ev_irc_alloc,
    ing_ev_irc_rnti,
    st_ev_drop_alloc,
    st_ev_drop_slot,
    out_ev_alloc,
    out_ev_rnti,
    out_ev_slot,
    out_ev_sym,
    tm_pend_slot,
    cs_ev_alloc,
    cs_ev_slot,
    ing_ev_sym,
    ing_ev_slot
  };

  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < HOST_ALIGN; stage_idx = stage_idx + 1) begin : g_align
      wire [  HOST_LATE_N-1:0] valid_in;
      wire [HOST_FIELDS_W-1:0] fields_in;

      if (stage_idx == 0) begin : g_first
        assign valid_in  = host_align_valid;
        assign fields_in = host_align_fields;
      end else begin : g_next
        assign valid_in  = host_align_valid_q[stage_idx-1];
        assign fields_in = host_align_fields_q[stage_idx-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_align_valid_q[stage_idx] <= {HOST_LATE_N{1'b0}};
        end else begin
          host_align_valid_q[stage_idx] <= valid_in;
        end
      end

      always @(posedge clk) begin
        host_align_fields_q[stage_idx] <= fields_in;
      end
    end

    for (stage_idx = 0; stage_idx < SLV_EVLOG_LAT; stage_idx = stage_idx + 1) begin : g_time
      wire [SLV_TIME_W-1:0] time_in;

      if (stage_idx == 0) begin : g_first
        assign time_in = time_count;
      end else begin : g_next
        assign time_in = host_time_q[stage_idx-1];
      end

      always @(posedge clk) begin
        host_time_q[stage_idx] <= time_in;
      end
    end
  endgenerate

  wire [ SLV_ALLOC_W-1:0] host_im_alloc;
  wire [  SLV_RNTI_W-1:0] host_im_rnti;
  wire [ SLV_ALLOC_W-1:0] host_sd_alloc;
  wire [  SLV_SLOT_W-1:0] host_sd_slot;
  wire [ SLV_ALLOC_W-1:0] host_lo_alloc;
  wire [  SLV_RNTI_W-1:0] host_lo_rnti;
  wire [  SLV_SLOT_W-1:0] host_lo_slot;
  wire [   SLV_SYM_W-1:0] host_lo_sym;
  wire [  SLV_SLOT_W-1:0] host_ss_slot;
  wire [ SLV_ALLOC_W-1:0] host_lc_alloc;
  wire [  SLV_SLOT_W-1:0] host_lc_slot;
  wire [   SLV_SYM_W-1:0] host_fr_sym;
  wire [  SLV_SLOT_W-1:0] host_fr_slot;
  wire [   HOST_LATE_N-1:0] host_late_valid;
  wire [SLV_LOG_NUM_KIND-1:0] host_log_valid;
  wire [SLV_LOG_NUM_KIND*SLV_LR_W-1:0] host_log_rec;

  assign host_late_valid = host_align_valid_q[HOST_ALIGN-1];
  assign {host_im_alloc, host_im_rnti, host_sd_alloc, host_sd_slot, host_lo_alloc, host_lo_rnti, host_lo_slot, host_lo_sym, host_ss_slot, host_lc_alloc,
          host_lc_slot, host_fr_sym, host_fr_slot} = host_align_fields_q[HOST_ALIGN-1];

  assign host_log_valid = {host_late_valid, ev_pulse[SLV_EV_LATE_INPUT]};
  assign host_log_rec = {
    host_record(
        SLV_LOG_IRC_MISMATCH, 1'b0, host_im_alloc, host_fr_sym, host_fr_slot, host_im_rnti
    ),
    host_record(
        SLV_LOG_STATS_DROPPED,
        1'b0,
        host_sd_alloc,
        {SLV_SYM_W{1'b0}},
        host_sd_slot,
        {SLV_RNTI_W{1'b0}}
    ),
    host_record(
        SLV_LOG_SYM_SEQ, 1'b0, {SLV_ALLOC_W{1'b0}}, host_fr_sym, host_fr_slot, {SLV_RNTI_W{1'b0}}
    ),
    host_record(
        SLV_LOG_EARLY_END, 1'b0, {SLV_ALLOC_W{1'b0}}, host_fr_sym, host_fr_slot, {SLV_RNTI_W{1'b0}}
    ),
    host_record(
        SLV_LOG_TLAST_MISSING,
        1'b0,
        {SLV_ALLOC_W{1'b0}},
        host_fr_sym,
        host_fr_slot,
        {SLV_RNTI_W{1'b0}}
    ),
    host_record(
        SLV_LOG_LATE_CHAN, 1'b0, host_lc_alloc, {SLV_SYM_W{1'b0}}, host_lc_slot, {SLV_RNTI_W{1'b0}}
    ),
    host_record(
        SLV_LOG_SLOT_SKIPPED,
        1'b0,
        {SLV_ALLOC_W{1'b0}},
        {SLV_SYM_W{1'b0}},
        host_ss_slot,
        {SLV_RNTI_W{1'b0}}
    ),
    host_record(SLV_LOG_LATE_OUTPUT, 1'b0, host_lo_alloc, host_lo_sym, host_lo_slot, host_lo_rnti),
    host_record(
        SLV_LOG_LATE_INPUT,
        ing_ev_li_cause,
        {SLV_ALLOC_W{1'b0}},
        ing_ev_li_sym,
        ing_ev_li_slot,
        {SLV_RNTI_W{1'b0}}
    )
  };

  // event log
  wire [   SLV_LR_W-1:0] host_head_rec;
  wire [ SLV_TIME_W-1:0] host_head_time;
  // the kept count and the removal are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HOST_LOST_W-1:0] host_log_kept;
  wire                   host_log_popped;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_host_evlog u_evlog (
      .clk          (clk),
      .rst_n        (rst_n),
      .log_valid    (host_log_valid),
      .log_rec      (host_log_rec),
      .log_time     (host_time_q[SLV_EVLOG_LAT-1]),
      .log_pop      (host_pop),
      .log_level    (host_log_level),
      .log_kept     (host_log_kept),
      .log_lost     (host_log_lost),
      .log_popped   (host_log_popped),
      .log_head_rec (host_head_rec),
      .log_head_time(host_head_time)
  );

  // lost flag, set wins over clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_evlog_lost_q <= 1'b0;
    end else begin
      host_evlog_lost_q <= (host_evlog_lost_q &&
          !(host_wr_sel[HOST_SEL_EVLOG_STATUS] && host_wdata_bits[SLV_ELS_LOST])) ||
          host_log_lost != {HOST_LOST_W{1'b0}};
    end
  end

  // statistics page
  assign host_st_rd_word = host_word_q;
  assign host_st_ack = host_wr_sel[HOST_SEL_STATS_ACK] && host_wdata_bits[0];

  // allocation tables
  wire [SLV_APB_DW-1:0] host_shadow_rdata;
  wire [SLV_APB_DW-1:0] host_pend_rdata;
  wire [SLV_APB_DW-1:0] host_act_rdata;
  wire [SLV_APB_DW-1:0] host_shadow_wdata;

  assign host_shadow_wdata = (host_shadow_rdata & ~host_byte_mask) | host_wdata_bits;

  slv_host_tables u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .tab_shadow_we   (host_wr_sel[HOST_SEL_SHADOW]),
      .tab_entry       (host_word_q[HOST_TAB_ENTRY_LSB+:SLV_ALLOC_W]),
      .tab_word        (host_word_q[1:0]),
      .tab_wdata       (host_shadow_wdata),
      .tab_shadow_rdata(host_shadow_rdata),
      .tab_pend_rdata  (host_pend_rdata),
      .tab_act_rdata   (host_act_rdata),
      .tab_alloc_count (host_alloc_count_q),
      .tab_armed       (host_armed_q),
      .tm_capture      (tm_capture),
      .tm_commit       (tm_commit),
      .tab_pend_bad    (host_pend_bad),
      .tab_act_count   (host_act_count),
      .host_act_table  (host_act_table)
  );

  // read data, selected by the decode of the setup cycle
  reg [SLV_APB_DW-1:0] host_rdata;

  always @(*) begin
    host_rdata = {SLV_APB_DW{1'b0}};
    if (host_sel_q[HOST_SEL_ID]) begin
      host_rdata = SLV_ID_VALUE;
    end
    if (host_sel_q[HOST_SEL_SLOT]) begin
      host_rdata[SLV_SLOT_W-1:0] = tm_slot_next;
    end
    if (host_sel_q[HOST_SEL_COUNT]) begin
      host_rdata[SLV_ALLOC_CNT_W-1:0] = host_alloc_count_q;
    end
    if (host_sel_q[HOST_SEL_ARM]) begin
      host_rdata[0] = host_armed_q;
    end
    if (host_sel_q[HOST_SEL_STATUS]) begin
      host_rdata[SLV_ST_ARMED] = host_armed_q;
      host_rdata[SLV_ST_PENDING] = tm_pend_valid;
      host_rdata[SLV_ST_ACTIVE] = tm_act_valid;
      host_rdata[SLV_ST_DEFERRED] = tm_deferred;
      host_rdata[SLV_ST_ACT_SLOT_LSB+:SLV_SLOT_W] = tm_act_slot;
      host_rdata[SLV_ST_PEND_SLOT_LSB+:SLV_SLOT_W] = tm_pend_slot;
      host_rdata[SLV_ST_ACT_COUNT_LSB+:SLV_ALLOC_CNT_W] = host_act_count;
    end
    if (host_sel_q[HOST_SEL_IRQ_STATUS]) begin
      host_rdata[SLV_NUM_IRQ-1:0] = host_irq_status_q;
    end
    if (host_sel_q[HOST_SEL_IRQ_MASK]) begin
      host_rdata[SLV_NUM_IRQ-1:0] = host_irq_mask_q;
    end
    if (host_sel_q[HOST_SEL_IN_DEADLINE]) begin
      host_rdata[SLV_IN_DEADLINE_W-1:0] = host_in_deadline_q;
    end
    if (host_sel_q[HOST_SEL_EVLOG_STATUS]) begin
      host_rdata[SLV_ELS_LEVEL_LSB+:SLV_ELS_LEVEL_W] = host_log_level;
      host_rdata[SLV_ELS_LOST] = host_evlog_lost_q;
    end
    if (host_sel_q[HOST_SEL_STATS_STATUS]) begin
      host_rdata[SLV_SS_READY] = st_ready;
      host_rdata[SLV_SS_WAITING] = st_waiting;
      host_rdata[SLV_SS_SLOT_LSB+:SLV_SLOT_W] = st_front_slot;
      host_rdata[SLV_SS_SEQ_LSB+:SLV_ST_SEQ_W] = st_seq;
    end
    if (host_sel_q[HOST_SEL_EVLOG_DATA]) begin
      case (host_evlog_word)
        2'd0: begin
          host_rdata[SLV_LR_WORD0_W-1:0] = host_head_rec[SLV_LR_WORD0_W-1:0];
          host_rdata[SLV_EL0_VALID] = host_log_level != {SLV_ELS_LEVEL_W{1'b0}};
        end
        2'd1: host_rdata[SLV_EL1_RNTI_LSB+:SLV_RNTI_W] = host_head_rec[SLV_LR_RNTI_LSB+:SLV_RNTI_W];
        2'd2: host_rdata = host_head_time[SLV_APB_DW-1:0];
        default: host_rdata = host_head_time[SLV_TIME_W-1:SLV_APB_DW];
      endcase
    end
    if (host_sel_q[HOST_SEL_CNT]) begin
      host_rdata = host_cnt[host_cnt_idx*SLV_CNT_W+:SLV_CNT_W];
    end
    if (host_sel_q[HOST_SEL_SHADOW]) begin
      host_rdata = host_shadow_rdata;
    end
    if (host_sel_q[HOST_SEL_ACT]) begin
      host_rdata = host_act_rdata;
    end
    if (host_sel_q[HOST_SEL_PEND]) begin
      host_rdata = host_pend_rdata;
    end
    if (host_sel_q[HOST_SEL_STATS]) begin
      host_rdata = st_rd_data;
    end
    if (host_sel_q[HOST_SEL_IRC_CTRL]) begin
      host_rdata[SLV_IC_LOAD_SHIFT_LSB+:SLV_IRC_LOAD_SHIFT_W] = host_irc_load_shift_q;
      host_rdata[SLV_IC_LOAD_EN] = host_irc_load_en_q;
    end
  end

  // apb responses
  assign s_apb_pready = port_en;
  assign s_apb_pslverr = host_access && host_error;
  assign s_apb_prdata = (s_apb_psel && s_apb_penable && !s_apb_pwrite) ?
      host_rdata : {SLV_APB_DW{1'b0}};

  assign host_armed = host_armed_q;
  assign host_slot_load = host_slot_load_q;
  assign host_slot_value = host_slot_value_q;
  assign host_in_deadline = host_in_deadline_q;
  assign host_irc_load_en = host_irc_load_en_q;
  assign host_irc_load_shift = host_irc_load_shift_q;
  assign irq = host_irq_q;

endmodule
