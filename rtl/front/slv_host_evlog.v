module slv_host_evlog (
    clk,
    rst_n,
    log_valid,
    log_rec,
    log_time,
    log_pop,
    log_level,
    log_kept,
    log_lost,
    log_popped,
    log_head_rec,
    log_head_time
);

  `include "slv_params.vh"
  `include "slv_events.vh"

  localparam NUM_IN = SLV_LOG_NUM_KIND;
  localparam RANK_W = 4;
  localparam COUNT_W = RANK_W;
  localparam PACK_SLOTS = 1 << RANK_W;
  localparam PTR_W = 4;
  localparam LEVEL_W = PTR_W + 1;
  localparam [LEVEL_W-1:0] LOG_DEPTH = SLV_LOG_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [NUM_IN-1:0] log_valid;
  input wire [NUM_IN*SLV_LR_W-1:0] log_rec;
  input wire [SLV_TIME_W-1:0] log_time;
  input wire log_pop;
  output wire [LEVEL_W-1:0] log_level;
  output wire [COUNT_W-1:0] log_kept;
  output wire [COUNT_W-1:0] log_lost;
  output wire log_popped;
  output wire [SLV_LR_W-1:0] log_head_rec;
  output wire [SLV_TIME_W-1:0] log_head_time;

  reg  [      LEVEL_W-1:0] log_rd_ptr_q;
  reg  [      LEVEL_W-1:0] log_wr_ptr_q;
  reg  [     SLV_LR_W-1:0] log_rec_q       [0:SLV_LOG_DEPTH-1];
  reg  [   SLV_TIME_W-1:0] log_time_q      [0:SLV_LOG_DEPTH-1];

  wire                     log_empty;
  wire [      LEVEL_W-1:0] log_room;
  wire [NUM_IN*RANK_W-1:0] log_rank;
  wire [       NUM_IN-1:0] log_keep;
  reg  [      COUNT_W-1:0] log_valid_count;
  reg  [      COUNT_W-1:0] log_keep_count;

  assign log_level  = log_wr_ptr_q - log_rd_ptr_q;
  assign log_empty  = log_level == {LEVEL_W{1'b0}};
  assign log_popped = log_pop && !log_empty;

  // a record read out this cycle frees its place for the arrivals
  assign log_room   = LOG_DEPTH - log_level + {{(LEVEL_W - 1) {1'b0}}, log_popped};

  // rank of each arrival among this cycle's arrivals, lowest kind first
  genvar in_idx;
  generate
    for (in_idx = 0; in_idx < NUM_IN; in_idx = in_idx + 1) begin : g_rank
      if (in_idx == 0) begin : g_first
        assign log_rank[0+:RANK_W] = {RANK_W{1'b0}};
      end else begin : g_next
        assign log_rank[in_idx*RANK_W+:RANK_W] = log_rank[(in_idx-1)*RANK_W+:RANK_W] +
            {{(RANK_W - 1) {1'b0}}, log_valid[in_idx-1]};
      end

      assign log_keep[in_idx] = log_valid[in_idx] &&
          {{(LEVEL_W - RANK_W) {1'b0}}, log_rank[in_idx*RANK_W+:RANK_W]} < log_room;
    end
  endgenerate

  integer count_idx;

  always @(*) begin
    log_valid_count = {COUNT_W{1'b0}};
    log_keep_count  = {COUNT_W{1'b0}};
    for (count_idx = 0; count_idx < NUM_IN; count_idx = count_idx + 1) begin
      log_valid_count = log_valid_count + {{(COUNT_W - 1) {1'b0}}, log_valid[count_idx]};
      log_keep_count  = log_keep_count + {{(COUNT_W - 1) {1'b0}}, log_keep[count_idx]};
    end
  end

  // arrivals packed by rank, in a power-of-two array so that every rank index is in range
  reg     [PACK_SLOTS*SLV_LR_W-1:0] log_packed;
  integer                           pack_idx;

  always @(*) begin
    log_packed = {(PACK_SLOTS * SLV_LR_W) {1'b0}};
    for (pack_idx = 0; pack_idx < NUM_IN; pack_idx = pack_idx + 1) begin
      if (log_valid[pack_idx]) begin
        log_packed[log_rank[pack_idx*RANK_W+:RANK_W]*SLV_LR_W+:SLV_LR_W] =
            log_rec[pack_idx*SLV_LR_W+:SLV_LR_W];
      end
    end
  end

  // record storage, entry e takes the arrival of rank e - write pointer
  genvar entry_idx;
  generate
    for (entry_idx = 0; entry_idx < SLV_LOG_DEPTH; entry_idx = entry_idx + 1) begin : g_entry
      localparam [PTR_W-1:0] ENTRY = entry_idx;
      wire [PTR_W-1:0] offset = ENTRY - log_wr_ptr_q[PTR_W-1:0];
      wire write = {1'b0, offset} < {{(LEVEL_W - COUNT_W) {1'b0}}, log_keep_count};

      always @(posedge clk) begin
        if (write) begin
          log_rec_q[entry_idx]  <= log_packed[offset[RANK_W-1:0]*SLV_LR_W+:SLV_LR_W];
          log_time_q[entry_idx] <= log_time;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_ptr_q <= {LEVEL_W{1'b0}};
      log_wr_ptr_q <= {LEVEL_W{1'b0}};
    end else begin
      log_rd_ptr_q <= log_rd_ptr_q + {{(LEVEL_W - 1) {1'b0}}, log_popped};
      log_wr_ptr_q <= log_wr_ptr_q + {{(LEVEL_W - COUNT_W) {1'b0}}, log_keep_count};
    end
  end

  // oldest record, zero while the log is empty
  assign log_head_rec = log_empty ? {SLV_LR_W{1'b0}} : log_rec_q[log_rd_ptr_q[PTR_W-1:0]];
  assign log_head_time = log_empty ? {SLV_TIME_W{1'b0}} : log_time_q[log_rd_ptr_q[PTR_W-1:0]];
  assign log_kept = log_keep_count;
  assign log_lost = log_valid_count - log_keep_count;

endmodule
