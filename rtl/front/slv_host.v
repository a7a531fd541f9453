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
  output wire irq;

  localparam HOST_STRB_W = SLV_APB_DW / 8;
  localparam HOST_WORD_BYTES = SLV_APB_DW / 8;
  localparam HOST_TABLE_BYTES = SLV_NUM_ALLOC * SLV_DW_PER_ENTRY * HOST_WORD_BYTES;
  localparam HOST_CNT_BYTES = SLV_NUM_CNT * HOST_WORD_BYTES;
  localparam HOST_CNT_IDX_W = 3;
  localparam HOST_CNT_INC_W = SLV_ALLOC_CNT_W;
  localparam [SLV_ALLOC_CNT_W-1:0] HOST_COUNT_MAX = SLV_NUM_ALLOC;
  localparam HOST_TAB_ENTRY_LSB = 4;
  localparam HOST_TAB_WORD_LSB = 2;

  reg  [SLV_ALLOC_CNT_W-1:0] host_alloc_count_q;

  // access decode
  wire                       host_access;
  wire                       host_wr;
  wire                       host_aligned;
  wire                       host_sel_id;
  wire                       host_sel_slot;
  wire                       host_sel_count;
  wire                       host_sel_arm;
  wire                       host_sel_status;
  wire                       host_sel_irq_status;
  wire                       host_sel_irq_mask;
  wire                       host_sel_cnt_clear;
  wire                       host_sel_cnt;
  wire                       host_sel_shadow;
  wire                       host_sel_act;
  wire                       host_sel_pend;
  wire                       host_mapped;
  wire                       host_read_only;
  wire                       host_count_bad;
  wire [     SLV_APB_DW-1:0] host_count_word;
  wire                       host_error;
  wire                       host_wr_ok;
  wire                       host_byte0;
  wire [     SLV_APB_DW-1:0] host_byte_mask;
  wire [ HOST_CNT_IDX_W-1:0] host_cnt_idx;

  assign host_access = s_apb_psel && s_apb_penable && port_en;
  assign host_wr = host_access && s_apb_pwrite;
  assign host_aligned = s_apb_paddr[1:0] == 2'b00;

  assign host_sel_id = host_aligned && s_apb_paddr == SLV_REG_ID;
  assign host_sel_slot = host_aligned && s_apb_paddr == SLV_REG_SLOT_NEXT;
  assign host_sel_count = host_aligned && s_apb_paddr == SLV_REG_ALLOC_COUNT;
  assign host_sel_arm = host_aligned && s_apb_paddr == SLV_REG_ARM;
  assign host_sel_status = host_aligned && s_apb_paddr == SLV_REG_STATUS;
  assign host_sel_irq_status = host_aligned && s_apb_paddr == SLV_REG_IRQ_STATUS;
  assign host_sel_irq_mask = host_aligned && s_apb_paddr == SLV_REG_IRQ_MASK;
  assign host_sel_cnt_clear = host_aligned && s_apb_paddr == SLV_REG_CNT_CLEAR;
  assign host_sel_cnt = host_aligned && s_apb_paddr >= SLV_REG_CNT_BASE &&
      s_apb_paddr < SLV_REG_CNT_BASE + HOST_CNT_BYTES;
  assign host_sel_shadow = host_aligned && s_apb_paddr >= SLV_REG_SHADOW_BASE &&
      s_apb_paddr < SLV_REG_SHADOW_BASE + HOST_TABLE_BYTES;
  assign host_sel_act = host_aligned && s_apb_paddr >= SLV_REG_ACTIVE_BASE &&
      s_apb_paddr < SLV_REG_ACTIVE_BASE + HOST_TABLE_BYTES;
  assign host_sel_pend = host_aligned && s_apb_paddr >= SLV_REG_PENDING_BASE &&
      s_apb_paddr < SLV_REG_PENDING_BASE + HOST_TABLE_BYTES;

  assign host_mapped = host_sel_id || host_sel_slot || host_sel_count || host_sel_arm ||
      host_sel_status || host_sel_irq_status || host_sel_irq_mask || host_sel_cnt_clear ||
      host_sel_cnt || host_sel_shadow || host_sel_act || host_sel_pend;
  assign host_read_only = host_sel_id || host_sel_status || host_sel_cnt || host_sel_act ||
      host_sel_pend;

  // every control register sits in byte lane 0
  assign host_byte0 = s_apb_pstrb[0];
  // reserved bits count too, so that a count of 32 or more is refused rather than truncated
  assign host_count_word = ({{(SLV_APB_DW - SLV_ALLOC_CNT_W) {1'b0}}, host_alloc_count_q} &
      ~host_byte_mask) | (s_apb_pwdata & host_byte_mask);
  assign host_count_bad = host_sel_count && host_count_word > HOST_COUNT_MAX;
  assign host_error = !host_mapped || (s_apb_pwrite && (host_read_only || host_count_bad));
  assign host_wr_ok = host_wr && !host_error;

  genvar strb_idx;
  generate
    for (strb_idx = 0; strb_idx < HOST_STRB_W; strb_idx = strb_idx + 1) begin : g_strb
      assign host_byte_mask[strb_idx*8+:8] = {8{s_apb_pstrb[strb_idx]}};
    end
  endgenerate

  // the counter block starts on a multiple of its own size
  assign host_cnt_idx = s_apb_paddr[HOST_TAB_WORD_LSB+:HOST_CNT_IDX_W];

  // control registers
  reg                        host_armed_q;
  reg  [    SLV_NUM_IRQ-1:0] host_irq_status_q;
  reg  [    SLV_NUM_IRQ-1:0] host_irq_mask_q;
  reg                        host_irq_q;
  reg                        host_slot_load_q;
  reg  [     SLV_SLOT_W-1:0] host_slot_value_q;
  wire [    SLV_NUM_IRQ-1:0] host_irq_set;
  wire [    SLV_NUM_IRQ-1:0] host_irq_clear;
  wire [    SLV_NUM_IRQ-1:0] host_irq_status_d;
  wire [    SLV_NUM_IRQ-1:0] host_irq_mask_d;
  wire [    SLV_NUM_CNT-1:0] host_cnt_clear;
  wire [SLV_ALLOC_CNT_W-1:0] host_pend_bad;
  wire [SLV_ALLOC_CNT_W-1:0] host_act_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_alloc_count_q <= {SLV_ALLOC_CNT_W{1'b0}};
    end else if (host_wr_ok && host_sel_count) begin
      host_alloc_count_q <= host_count_word[SLV_ALLOC_CNT_W-1:0];
    end
  end

  // a write in the capture cycle lands after the capture, which used the old arm bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_armed_q <= 1'b0;
    end else if (host_wr_ok && host_sel_arm && host_byte0) begin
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
      host_slot_load_q <= host_wr_ok && host_sel_slot && host_byte0;
      if (host_wr_ok && host_sel_slot && host_byte0) begin
        host_slot_value_q <= s_apb_pwdata[SLV_SLOT_W-1:0];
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

  assign host_irq_clear = (host_wr_ok && host_sel_irq_status && host_byte0) ?
      s_apb_pwdata[SLV_NUM_IRQ-1:0] : {SLV_NUM_IRQ{1'b0}};
  assign host_irq_status_d = (host_irq_status_q & ~host_irq_clear) | host_irq_set;
  assign host_irq_mask_d = (host_wr_ok && host_sel_irq_mask && host_byte0) ?
      s_apb_pwdata[SLV_NUM_IRQ-1:0] : host_irq_mask_q;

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
  assign host_cnt_clear = (host_wr_ok && host_sel_cnt_clear && host_byte0) ?
      s_apb_pwdata[SLV_NUM_CNT-1:0] : {SLV_NUM_CNT{1'b0}};

  wire [SLV_NUM_CNT*HOST_CNT_INC_W-1:0] host_cnt_inc;
  wire [     SLV_NUM_CNT*SLV_CNT_W-1:0] host_cnt;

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

  genvar cnt_idx;
  generate
    for (cnt_idx = 0; cnt_idx < SLV_NUM_CNT; cnt_idx = cnt_idx + 1) begin : g_cnt
      reg  [SLV_CNT_W-1:0] count_q;
      wire [SLV_CNT_W-1:0] count_base;

      assign count_base = host_cnt_clear[cnt_idx] ? {SLV_CNT_W{1'b0}} : count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {SLV_CNT_W{1'b0}};
        end else begin
          count_q <= count_base + {{(SLV_CNT_W - HOST_CNT_INC_W) {1'b0}},
              host_cnt_inc[cnt_idx*HOST_CNT_INC_W+:HOST_CNT_INC_W]};
        end
      end

      assign host_cnt[cnt_idx*SLV_CNT_W+:SLV_CNT_W] = count_q;
    end
  endgenerate

  // allocation tables
  wire [SLV_APB_DW-1:0] host_shadow_rdata;
  wire [SLV_APB_DW-1:0] host_pend_rdata;
  wire [SLV_APB_DW-1:0] host_act_rdata;
  wire [SLV_APB_DW-1:0] host_shadow_wdata;

  assign host_shadow_wdata = (host_shadow_rdata & ~host_byte_mask) |
      (s_apb_pwdata & host_byte_mask);

  slv_host_tables u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .tab_shadow_we   (host_wr_ok && host_sel_shadow),
      .tab_entry       (s_apb_paddr[HOST_TAB_ENTRY_LSB+:SLV_ALLOC_W]),
      .tab_word        (s_apb_paddr[HOST_TAB_WORD_LSB+:2]),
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

  // read data
  reg [SLV_APB_DW-1:0] host_rdata;

  always @(*) begin
    host_rdata = {SLV_APB_DW{1'b0}};
    if (host_sel_id) begin
      host_rdata = SLV_ID_VALUE;
    end
    if (host_sel_slot) begin
      host_rdata[SLV_SLOT_W-1:0] = tm_slot_next;
    end
    if (host_sel_count) begin
      host_rdata[SLV_ALLOC_CNT_W-1:0] = host_alloc_count_q;
    end
    if (host_sel_arm) begin
      host_rdata[0] = host_armed_q;
    end
    if (host_sel_status) begin
      host_rdata[SLV_ST_ARMED] = host_armed_q;
      host_rdata[SLV_ST_PENDING] = tm_pend_valid;
      host_rdata[SLV_ST_ACTIVE] = tm_act_valid;
      host_rdata[SLV_ST_DEFERRED] = tm_deferred;
      host_rdata[SLV_ST_ACT_SLOT_LSB+:SLV_SLOT_W] = tm_act_slot;
      host_rdata[SLV_ST_PEND_SLOT_LSB+:SLV_SLOT_W] = tm_pend_slot;
      host_rdata[SLV_ST_ACT_COUNT_LSB+:SLV_ALLOC_CNT_W] = host_act_count;
    end
    if (host_sel_irq_status) begin
      host_rdata[SLV_NUM_IRQ-1:0] = host_irq_status_q;
    end
    if (host_sel_irq_mask) begin
      host_rdata[SLV_NUM_IRQ-1:0] = host_irq_mask_q;
    end
    if (host_sel_cnt) begin
      host_rdata = host_cnt[host_cnt_idx*SLV_CNT_W+:SLV_CNT_W];
    end
    if (host_sel_shadow) begin
      host_rdata = host_shadow_rdata;
    end
    if (host_sel_act) begin
      host_rdata = host_act_rdata;
    end
    if (host_sel_pend) begin
      host_rdata = host_pend_rdata;
    end
  end

  // apb responses
  assign s_apb_pready = port_en;
  assign s_apb_pslverr = host_access && host_error;
  assign s_apb_prdata = (s_apb_psel && !s_apb_pwrite) ? host_rdata : {SLV_APB_DW{1'b0}};

  assign host_armed = host_armed_q;
  assign host_slot_load = host_slot_load_q;
  assign host_slot_value = host_slot_value_q;
  assign irq = host_irq_q;

endmodule
