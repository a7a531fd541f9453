// disable iff samples the reset that the design uses asynchronously
/* verilator lint_off SYNCASYNCNET */
module slv_host_chk (
    clk,
    rst_n,
    port_en,
    s_apb_psel,
    s_apb_penable,
    s_apb_pready,
    s_apb_pslverr,
    tm_capture,
    tm_commit,
    host_slot_load,
    irq,
    host_irq_status_q,
    host_irq_mask_q,
    host_alloc_count_q,
    host_act_table
);

  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pready;
  input wire s_apb_pslverr;
  input wire tm_capture;
  input wire tm_commit;
  input wire host_slot_load;
  input wire irq;
  input wire [SLV_NUM_IRQ-1:0] host_irq_status_q;
  input wire [SLV_NUM_IRQ-1:0] host_irq_mask_q;
  input wire [SLV_ALLOC_CNT_W-1:0] host_alloc_count_q;
  input wire [SLV_ATABLE_W-1:0] host_act_table;

  // checks arm at the first reset, because the state before it is random
  reg chk_armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_armed_q <= 1'b1;
    end
  end

  // apb requester behaviour
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  // responses
  a_ready_is_port_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) s_apb_pready == port_en);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // timing controller contract
  a_capture_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !(tm_capture && tm_commit));

  a_slot_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_slot_load |=> !host_slot_load);

  // register invariants
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
      irq == |(host_irq_status_q & host_irq_mask_q));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) host_alloc_count_q <= SLV_NUM_ALLOC);

  // every active entry passed validation
  genvar entry_idx;
  generate
    for (entry_idx = 0; entry_idx < SLV_NUM_ALLOC; entry_idx = entry_idx + 1) begin : g_entry
      wire [SLV_AE_W-1:0] entry = host_act_table[entry_idx*SLV_AE_W+:SLV_AE_W];
      wire [SLV_LAYERS_W-1:0] layers = entry[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
      wire [SLV_PRB_W:0] prb_end = entry[SLV_AE_START_PRB_LSB+:SLV_PRB_W] +
          entry[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
      wire [SLV_SYM_W:0] sym_end = entry[SLV_AE_START_SYM_LSB+:SLV_SYM_W] +
          entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];

      a_active_entry_valid :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q)
          entry[SLV_AE_VALID_LSB] |-> layers >= 1 && layers <= SLV_NUM_LAYER &&
          entry[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W] != 0 && prb_end <= SLV_NUM_PRB &&
          entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W] != 0 && sym_end <= SLV_NUM_SYM);

      a_inactive_entry_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_armed_q) !entry[SLV_AE_VALID_LSB] |-> entry == 0);
    end
  endgenerate

endmodule

bind slv_host slv_host_chk u_host_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_en           (port_en),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .tm_capture        (tm_capture),
    .tm_commit         (tm_commit),
    .host_slot_load    (host_slot_load),
    .irq               (irq),
    .host_irq_status_q (host_irq_status_q),
    .host_irq_mask_q   (host_irq_mask_q),
    .host_alloc_count_q(host_alloc_count_q),
    .host_act_table    (host_act_table)
);
