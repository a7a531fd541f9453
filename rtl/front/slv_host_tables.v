module slv_host_tables (
    clk,
    rst_n,
    tab_shadow_we,
    tab_entry,
    tab_word,
    tab_wdata,
    tab_shadow_rdata,
    tab_pend_rdata,
    tab_act_rdata,
    tab_alloc_count,
    tab_armed,
    tm_capture,
    tm_commit,
    tab_pend_bad,
    tab_act_count,
    host_act_table
);

  `include "slv_params.vh"
  `include "slv_alloc.vh"
  `include "slv_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire tab_shadow_we;
  input wire [SLV_ALLOC_W-1:0] tab_entry;
  input wire [1:0] tab_word;
  input wire [SLV_APB_DW-1:0] tab_wdata;
  output wire [SLV_APB_DW-1:0] tab_shadow_rdata;
  output wire [SLV_APB_DW-1:0] tab_pend_rdata;
  output wire [SLV_APB_DW-1:0] tab_act_rdata;
  input wire [SLV_ALLOC_CNT_W-1:0] tab_alloc_count;
  input wire tab_armed;
  input wire tm_capture;
  input wire tm_commit;
  output wire [SLV_ALLOC_CNT_W-1:0] tab_pend_bad;
  output wire [SLV_ALLOC_CNT_W-1:0] tab_act_count;
  output wire [SLV_ATABLE_W-1:0] host_act_table;

  localparam TAB_FIELDS_LSB = SLV_AE_RNTI_LSB;
  localparam TAB_FIELDS_W = SLV_AE_W - TAB_FIELDS_LSB;
  localparam TAB_PRB_END_W = SLV_PRB_W + 1;
  localparam TAB_SYM_END_W = SLV_SYM_W + 1;
  localparam [SLV_LAYERS_W-1:0] TAB_LAYERS_MAX = SLV_NUM_LAYER;

  // descriptor word to entry fields
  function [SLV_AE_W-1:TAB_FIELDS_LSB] tab_merge_word;
    input [SLV_AE_W-1:TAB_FIELDS_LSB] entry;
    input [1:0] word;
    input [SLV_APB_DW-1:0] data;
    reg [SLV_AE_W-1:TAB_FIELDS_LSB] merged;
    begin
      merged = entry;
      case (word)
        2'd0: begin
          merged[SLV_AE_RNTI_LSB+:SLV_RNTI_W] = data[SLV_D0_RNTI_LSB+:SLV_RNTI_W];
          merged[SLV_AE_START_PRB_LSB+:SLV_PRB_W] = data[SLV_D0_START_PRB_LSB+:SLV_PRB_W];
        end
        2'd1: begin
          merged[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W] = data[SLV_D1_PRB_COUNT_LSB+:SLV_PRB_W];
          merged[SLV_AE_START_SYM_LSB+:SLV_SYM_W] = data[SLV_D1_START_SYM_LSB+:SLV_SYM_W];
          merged[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W] = data[SLV_D1_SYM_COUNT_LSB+:SLV_SYM_W];
        end
        2'd2: begin
          merged[SLV_AE_DMRS_MASK_LSB+:SLV_NUM_SYM] = data[SLV_D2_DMRS_MASK_LSB+:SLV_NUM_SYM];
          merged[SLV_AE_DMRS_MODE_LSB+:SLV_DMRS_MODE_W] =
              data[SLV_D2_DMRS_MODE_LSB+:SLV_DMRS_MODE_W];
          merged[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W] = data[SLV_D2_LAYERS_LSB+:SLV_LAYERS_W];
          merged[SLV_AE_MOD_LSB+:SLV_MOD_W] = data[SLV_D2_MOD_LSB+:SLV_MOD_W];
          merged[SLV_AE_IRC_LSB] = data[SLV_D2_IRC];
        end
        default: begin
          merged[SLV_AE_SCALE_LSB+:SLV_SCALE_W] = data[SLV_D3_SCALE_LSB+:SLV_SCALE_W];
          merged[SLV_AE_DEADLINE_LSB+:SLV_DEADLINE_W] = data[SLV_D3_DEADLINE_LSB+:SLV_DEADLINE_W];
        end
      endcase
      tab_merge_word = merged;
    end
  endfunction

  // entry fields to descriptor word
  function [SLV_APB_DW-1:0] tab_read_word;
    input [SLV_AE_W-1:TAB_FIELDS_LSB] entry;
    input [1:0] word;
    reg [SLV_APB_DW-1:0] data;
    begin
      data = {SLV_APB_DW{1'b0}};
      case (word)
        2'd0: begin
          data[SLV_D0_RNTI_LSB+:SLV_RNTI_W] = entry[SLV_AE_RNTI_LSB+:SLV_RNTI_W];
          data[SLV_D0_START_PRB_LSB+:SLV_PRB_W] = entry[SLV_AE_START_PRB_LSB+:SLV_PRB_W];
        end
        2'd1: begin
          data[SLV_D1_PRB_COUNT_LSB+:SLV_PRB_W] = entry[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
          data[SLV_D1_START_SYM_LSB+:SLV_SYM_W] = entry[SLV_AE_START_SYM_LSB+:SLV_SYM_W];
          data[SLV_D1_SYM_COUNT_LSB+:SLV_SYM_W] = entry[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];
        end
        2'd2: begin
          data[SLV_D2_DMRS_MASK_LSB+:SLV_NUM_SYM] = entry[SLV_AE_DMRS_MASK_LSB+:SLV_NUM_SYM];
          data[SLV_D2_DMRS_MODE_LSB+:SLV_DMRS_MODE_W] =
              entry[SLV_AE_DMRS_MODE_LSB+:SLV_DMRS_MODE_W];
          data[SLV_D2_LAYERS_LSB+:SLV_LAYERS_W] = entry[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
          data[SLV_D2_MOD_LSB+:SLV_MOD_W] = entry[SLV_AE_MOD_LSB+:SLV_MOD_W];
          data[SLV_D2_IRC] = entry[SLV_AE_IRC_LSB];
        end
        default: begin
          data[SLV_D3_SCALE_LSB+:SLV_SCALE_W] = entry[SLV_AE_SCALE_LSB+:SLV_SCALE_W];
          data[SLV_D3_DEADLINE_LSB+:SLV_DEADLINE_W] = entry[SLV_AE_DEADLINE_LSB+:SLV_DEADLINE_W];
        end
      endcase
      tab_read_word = data;
    end
  endfunction

  wire    [                   SLV_ATABLE_W-1:0] tab_shadow;
  wire    [                   SLV_ATABLE_W-1:0] tab_pend;
  wire    [                   SLV_ATABLE_W-1:0] tab_act;
  wire    [                  SLV_NUM_ALLOC-1:0] tab_listed;
  wire    [                  SLV_NUM_ALLOC-1:0] tab_pass;
  wire    [                  SLV_NUM_ALLOC-1:0] tab_fail;
  wire    [(SLV_NUM_ALLOC-1)*TAB_PRB_END_W-1:0] tab_prb_end;
  reg     [                SLV_ALLOC_CNT_W-1:0] tab_pend_bad_q;
  reg     [                SLV_ALLOC_CNT_W-1:0] tab_pend_good_q;
  reg     [                SLV_ALLOC_CNT_W-1:0] tab_act_count_q;
  reg     [                SLV_ALLOC_CNT_W-1:0] tab_bad_sum;
  reg     [                SLV_ALLOC_CNT_W-1:0] tab_good_sum;
  integer                                       sum_idx;

  genvar entry_idx;
  genvar prev_idx;
  generate
    for (entry_idx = 0; entry_idx < SLV_NUM_ALLOC; entry_idx = entry_idx + 1) begin : g_entry
      reg  [SLV_AE_W-1:TAB_FIELDS_LSB] shadow_q;
      reg  [             SLV_AE_W-1:0] pend_q;
      reg  [             SLV_AE_W-1:0] act_q;
      reg                              pass_q;
      wire [            SLV_PRB_W-1:0] start_prb;
      wire [            SLV_PRB_W-1:0] prb_count;
      wire [            SLV_SYM_W-1:0] start_sym;
      wire [            SLV_SYM_W-1:0] sym_count;
      wire [         SLV_LAYERS_W-1:0] layers;
      wire [        TAB_PRB_END_W-1:0] prb_end;
      wire [        TAB_SYM_END_W-1:0] sym_end;
      wire                             fields_ok;
      wire                             order_ok;

      // shadow, kept across captures
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= {(SLV_AE_W - TAB_FIELDS_LSB) {1'b0}};
        end else if (tab_shadow_we && tab_entry == entry_idx) begin
          shadow_q <= tab_merge_word(shadow_q, tab_word, tab_wdata);
        end
      end

      // validation on the shadow
      assign start_prb = shadow_q[SLV_AE_START_PRB_LSB+:SLV_PRB_W];
      assign prb_count = shadow_q[SLV_AE_PRB_COUNT_LSB+:SLV_PRB_W];
      assign start_sym = shadow_q[SLV_AE_START_SYM_LSB+:SLV_SYM_W];
      assign sym_count = shadow_q[SLV_AE_SYM_COUNT_LSB+:SLV_SYM_W];
      assign layers    = shadow_q[SLV_AE_LAYERS_LSB+:SLV_LAYERS_W];
      assign prb_end   = {1'b0, start_prb} + {1'b0, prb_count};
      assign sym_end   = {1'b0, start_sym} + {1'b0, sym_count};

      if (entry_idx < SLV_NUM_ALLOC - 1) begin : g_end
        assign tab_prb_end[entry_idx*TAB_PRB_END_W+:TAB_PRB_END_W] = prb_end;
      end

      assign fields_ok = layers != {SLV_LAYERS_W{1'b0}} && layers <= TAB_LAYERS_MAX &&
          prb_count != {SLV_PRB_W{1'b0}} && prb_end <= SLV_NUM_PRB &&
          sym_count != {SLV_SYM_W{1'b0}} && sym_end <= SLV_NUM_SYM;

      // order against every earlier entry, valid or not
      if (entry_idx == 0) begin : g_first
        assign order_ok = 1'b1;
      end else begin : g_next
        wire [entry_idx-1:0] above_end;

        for (prev_idx = 0; prev_idx < entry_idx; prev_idx = prev_idx + 1) begin : g_prev
          assign above_end[prev_idx] = {1'b0, start_prb} >=
              tab_prb_end[prev_idx*TAB_PRB_END_W+:TAB_PRB_END_W];
        end

        assign order_ok = &above_end;
      end

      assign tab_listed[entry_idx] = tab_armed && entry_idx < tab_alloc_count;
      assign tab_pass[entry_idx]   = tab_listed[entry_idx] && fields_ok && order_ok;
      assign tab_fail[entry_idx]   = tab_listed[entry_idx] && !(fields_ok && order_ok);

      // pending and active copies
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= {SLV_AE_W{1'b0}};
          pass_q <= 1'b0;
        end else if (tm_capture) begin
          pend_q <= tab_listed[entry_idx] ? {shadow_q, 1'b1} : {SLV_AE_W{1'b0}};
          pass_q <= tab_pass[entry_idx];
        end else if (tm_commit) begin
          pend_q <= {SLV_AE_W{1'b0}};
          pass_q <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_q <= {SLV_AE_W{1'b0}};
        end else if (tm_commit) begin
          act_q <= pass_q ? pend_q : {SLV_AE_W{1'b0}};
        end
      end

      assign tab_shadow[entry_idx*SLV_AE_W+:SLV_AE_W] = {shadow_q, 1'b0};
      assign tab_pend[entry_idx*SLV_AE_W+:SLV_AE_W] = pend_q;
      assign tab_act[entry_idx*SLV_AE_W+:SLV_AE_W] = act_q;
    end
  endgenerate

  // entry counts for the commit
  always @(*) begin
    tab_bad_sum  = {SLV_ALLOC_CNT_W{1'b0}};
    tab_good_sum = {SLV_ALLOC_CNT_W{1'b0}};
    for (sum_idx = 0; sum_idx < SLV_NUM_ALLOC; sum_idx = sum_idx + 1) begin
      tab_bad_sum  = tab_bad_sum + {{(SLV_ALLOC_CNT_W - 1) {1'b0}}, tab_fail[sum_idx]};
      tab_good_sum = tab_good_sum + {{(SLV_ALLOC_CNT_W - 1) {1'b0}}, tab_pass[sum_idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_pend_bad_q  <= {SLV_ALLOC_CNT_W{1'b0}};
      tab_pend_good_q <= {SLV_ALLOC_CNT_W{1'b0}};
      tab_act_count_q <= {SLV_ALLOC_CNT_W{1'b0}};
    end else begin
      if (tm_capture) begin
        tab_pend_bad_q  <= tab_bad_sum;
        tab_pend_good_q <= tab_good_sum;
      end else if (tm_commit) begin
        tab_pend_bad_q  <= {SLV_ALLOC_CNT_W{1'b0}};
        tab_pend_good_q <= {SLV_ALLOC_CNT_W{1'b0}};
      end
      if (tm_commit) begin
        tab_act_count_q <= tab_pend_good_q;
      end
    end
  end

  // readback
  assign tab_shadow_rdata = tab_read_word(
      tab_shadow[tab_entry*SLV_AE_W+TAB_FIELDS_LSB+:TAB_FIELDS_W], tab_word
  );
  assign tab_pend_rdata = tab_read_word(
      tab_pend[tab_entry*SLV_AE_W+TAB_FIELDS_LSB+:TAB_FIELDS_W], tab_word
  );
  assign tab_act_rdata = tab_read_word(
      tab_act[tab_entry*SLV_AE_W+TAB_FIELDS_LSB+:TAB_FIELDS_W], tab_word
  );

  assign tab_pend_bad = tab_pend_bad_q;
  assign tab_act_count = tab_act_count_q;
  assign host_act_table = tab_act;

endmodule
