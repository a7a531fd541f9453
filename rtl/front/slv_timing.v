module slv_timing (
    clk,
    rst_n,
    slot_strobe,
    symbol_strobe,
    time_count,
    host_armed,
    host_slot_load,
    host_slot_value,
    tm_capture,
    tm_commit,
    tm_commit_due,
    tm_pend_valid,
    tm_act_valid,
    tm_deferred,
    tm_slot_next,
    tm_pend_slot,
    tm_act_slot,
    ing_commit_ok,
    cs_irc_hold,
    tm_strobe_seen,
    ing_ts_sym,
    tm_ts,
    tm_cycle,
    tm_cycle_ts,
    tm_wr_slot,
    tm_wr_retag,
    tm_ev_slot_skipped
);

  `include "slv_params.vh"
  `include "slv_events.vh"

  input wire clk;
  input wire rst_n;
  input wire slot_strobe;
  input wire symbol_strobe;
  input wire [SLV_TIME_W-1:0] time_count;
  // the capture runs whether or not the shadow is armed, the host supplies an empty table
  /* verilator lint_off UNUSEDSIGNAL */
  input wire host_armed;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire host_slot_load;
  input wire [SLV_SLOT_W-1:0] host_slot_value;
  output wire tm_capture;
  output wire tm_commit;
  output wire tm_commit_due;
  output wire tm_pend_valid;
  output wire tm_act_valid;
  output wire tm_deferred;
  output wire [SLV_SLOT_W-1:0] tm_slot_next;
  output wire [SLV_SLOT_W-1:0] tm_pend_slot;
  output wire [SLV_SLOT_W-1:0] tm_act_slot;
  input wire ing_commit_ok;
  input wire cs_irc_hold;
  output wire [SLV_NUM_SYM-1:0] tm_strobe_seen;
  input wire [SLV_SYM_W-1:0] ing_ts_sym;
  output wire [SLV_TIME_W-1:0] tm_ts;
  output wire [SLV_CYCLE_W-1:0] tm_cycle;
  output wire [SLV_CYCLE_W-1:0] tm_cycle_ts;
  output wire [SLV_SLOT_W-1:0] tm_wr_slot;
  output wire tm_wr_retag;
  output wire tm_ev_slot_skipped;

  localparam [SLV_SYM_W-1:0] TM_SYM_NONE = SLV_NUM_SYM;
  localparam [SLV_SYM_W-1:0] TM_SYM_FIRST = 1;

  reg                                tm_capture_q;
  reg                                tm_pend_valid_q;
  reg                                tm_act_valid_q;
  reg                                tm_deferred_q;
  reg  [             SLV_SLOT_W-1:0] tm_slot_next_q;
  reg  [             SLV_SLOT_W-1:0] tm_pend_slot_q;
  reg  [             SLV_SLOT_W-1:0] tm_act_slot_q;
  reg  [            SLV_NUM_SYM-1:0] tm_seen_q;
  reg  [              SLV_SYM_W-1:0] tm_sym_next_q;
  reg  [            SLV_CYCLE_W-1:0] tm_cycle_q;
  wire                               tm_due_now;
  wire                               tm_commit_now;
  wire                               tm_sym_take;
  wire [ SLV_NUM_SYM*SLV_TIME_W-1:0] tm_stamps;
  wire [SLV_NUM_SYM*SLV_CYCLE_W-1:0] tm_cycle_stamps;
  wire [            SLV_NUM_SYM-1:0] tm_ts_hit;

  // capture one cycle after the slot strobe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_capture_q <= 1'b0;
    end else begin
      tm_capture_q <= slot_strobe;
    end
  end

  // commit due without the hold, and the commit once the channel store releases it
  assign tm_due_now = tm_pend_valid_q && ing_commit_ok && !tm_capture_q;
  assign tm_commit_now = tm_due_now && !cs_irc_hold;

  // pending and active slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_pend_valid_q <= 1'b0;
      tm_act_valid_q  <= 1'b0;
      tm_deferred_q   <= 1'b0;
      tm_pend_slot_q  <= {SLV_SLOT_W{1'b0}};
      tm_act_slot_q   <= {SLV_SLOT_W{1'b0}};
    end else begin
      if (tm_capture_q) begin
        tm_pend_valid_q <= 1'b1;
        tm_pend_slot_q  <= tm_slot_next_q;
      end else if (tm_commit_now) begin
        tm_pend_valid_q <= 1'b0;
      end

      if (tm_commit_now) begin
        tm_act_valid_q <= 1'b1;
        tm_act_slot_q  <= tm_pend_slot_q;
      end

      if (tm_commit_now) begin
        tm_deferred_q <= 1'b0;
      end else if (tm_pend_valid_q && (!ing_commit_ok || cs_irc_hold)) begin
        tm_deferred_q <= 1'b1;
      end
    end
  end

  // slot numbering, a load in the capture cycle lands after the capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_slot_next_q <= {SLV_SLOT_W{1'b0}};
    end else if (host_slot_load) begin
      tm_slot_next_q <= host_slot_value;
    end else if (tm_capture_q) begin
      tm_slot_next_q <= tm_slot_next_q + 1'b1;
    end
  end

  // symbol strobes of the latest slot
  assign tm_sym_take = symbol_strobe && tm_sym_next_q < TM_SYM_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_seen_q     <= {SLV_NUM_SYM{1'b0}};
      tm_sym_next_q <= TM_SYM_NONE;
    end else if (slot_strobe) begin
      tm_seen_q     <= {{(SLV_NUM_SYM - 1) {1'b0}}, 1'b1};
      tm_sym_next_q <= TM_SYM_FIRST;
    end else if (tm_sym_take) begin
      tm_seen_q[tm_sym_next_q] <= 1'b1;
      tm_sym_next_q <= tm_sym_next_q + 1'b1;
    end
  end

  // free-running cycle count for the deadline checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_cycle_q <= {SLV_CYCLE_W{1'b0}};
    end else begin
      tm_cycle_q <= tm_cycle_q + 1'b1;
    end
  end

  // symbol timestamps
  genvar sym_idx;
  generate
    for (sym_idx = 0; sym_idx < SLV_NUM_SYM; sym_idx = sym_idx + 1) begin : g_ts
      localparam [SLV_SYM_W-1:0] SYM_CODE = sym_idx;
      reg  [ SLV_TIME_W-1:0] stamp_q;
      reg  [SLV_CYCLE_W-1:0] cycle_q;
      wire                   stamp_we;

      if (sym_idx == 0) begin : g_first
        assign stamp_we = slot_strobe;
      end else begin : g_next
        assign stamp_we = !slot_strobe && tm_sym_take && tm_sym_next_q == SYM_CODE;
      end

      always @(posedge clk) begin
        if (stamp_we) begin
          stamp_q <= time_count;
        end
      end

      // the cycle stamp decides events, so it is reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cycle_q <= {SLV_CYCLE_W{1'b0}};
        end else if (stamp_we) begin
          cycle_q <= tm_cycle_q;
        end
      end

      assign tm_stamps[sym_idx*SLV_TIME_W+:SLV_TIME_W] = stamp_q;
      assign tm_cycle_stamps[sym_idx*SLV_CYCLE_W+:SLV_CYCLE_W] = cycle_q;
      assign tm_ts_hit[sym_idx] = ing_ts_sym == SYM_CODE;
    end
  endgenerate

  reg     [ SLV_TIME_W-1:0] tm_ts_mux;
  reg     [SLV_CYCLE_W-1:0] tm_cycle_ts_mux;
  integer                   ts_idx;

  always @(*) begin
    tm_ts_mux = {SLV_TIME_W{1'b0}};
    tm_cycle_ts_mux = {SLV_CYCLE_W{1'b0}};
    for (ts_idx = 0; ts_idx < SLV_NUM_SYM; ts_idx = ts_idx + 1) begin
      if (tm_ts_hit[ts_idx]) begin
        tm_ts_mux = tm_stamps[ts_idx*SLV_TIME_W+:SLV_TIME_W];
        tm_cycle_ts_mux = tm_cycle_stamps[ts_idx*SLV_CYCLE_W+:SLV_CYCLE_W];
      end
    end
  end

  // outputs
  assign tm_capture = tm_capture_q;
  assign tm_commit = tm_commit_now;
  assign tm_commit_due = tm_due_now;
  assign tm_pend_valid = tm_pend_valid_q;
  assign tm_act_valid = tm_act_valid_q;
  assign tm_deferred = tm_deferred_q;
  assign tm_slot_next = tm_slot_next_q;
  assign tm_pend_slot = tm_pend_slot_q;
  assign tm_act_slot = tm_act_slot_q;
  assign tm_ts = tm_ts_mux;
  assign tm_cycle = tm_cycle_q;
  assign tm_cycle_ts = tm_cycle_ts_mux;
  assign tm_ev_slot_skipped = tm_capture_q && tm_pend_valid_q;

  // a later slot strobe has been seen once the capture starts
  assign tm_strobe_seen = (tm_pend_valid_q || tm_capture_q) ? {SLV_NUM_SYM{1'b1}} : tm_seen_q;

  // channel write bank tag
  assign tm_wr_slot = tm_pend_valid_q ? tm_pend_slot_q : tm_slot_next_q;
  assign tm_wr_retag = (tm_capture_q && tm_pend_valid_q) ||
      (host_slot_load && !tm_pend_valid_q && !tm_capture_q && host_slot_value != tm_slot_next_q);

endmodule
