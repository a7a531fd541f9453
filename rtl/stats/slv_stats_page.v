module slv_stats_page (
    clk,
    rst_n,
    pg_we,
    pg_alloc,
    pg_word,
    pg_data,
    pg_place,
    pg_place_slot,
    host_st_rd_word,
    host_st_ack,
    st_rd_data,
    st_ready,
    st_waiting,
    st_front_slot,
    st_seq,
    st_ev_publish,
    st_ev_overrun
);

  `include "slv_params.vh"
  `include "slv_regs.vh"
  `include "slv_stats.vh"

  localparam WORD_W = 4;

  input wire clk;
  input wire rst_n;
  input wire pg_we;
  input wire [SLV_ALLOC_W-1:0] pg_alloc;
  input wire [WORD_W-1:0] pg_word;
  // bits above the field widths are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLV_APB_DW-1:0] pg_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pg_place;
  input wire [SLV_SLOT_W-1:0] pg_place_slot;
  input wire [SLV_ST_WORD_W-1:0] host_st_rd_word;
  input wire host_st_ack;
  output wire [SLV_APB_DW-1:0] st_rd_data;
  output wire st_ready;
  output wire st_waiting;
  output wire [SLV_SLOT_W-1:0] st_front_slot;
  output wire [SLV_ST_SEQ_W-1:0] st_seq;
  output wire st_ev_publish;
  output wire st_ev_overrun;

  localparam BUF_W = 2;
  localparam HEAD_W = SLV_RNTI_W + SLV_LAYERS_W + 1;
  localparam COUNT_W = 2 * SLV_ST_CNT_W;
  localparam VALUES = 2 * SLV_NUM_LAYER;
  localparam ENTRY_HEAD_LSB = 0;
  localparam ENTRY_COUNT_LSB = ENTRY_HEAD_LSB + HEAD_W;
  localparam ENTRY_VAL_LSB = ENTRY_COUNT_LSB + COUNT_W;
  localparam ENTRY_W = ENTRY_VAL_LSB + VALUES * SLV_ST_VAL_W;
  localparam [WORD_W-1:0] WORD_HEAD = 0;
  localparam [WORD_W-1:0] WORD_COUNT = 1;
  localparam [WORD_W-1:0] WORD_VAL_FIRST = SLV_SP_SINR_WORD;
  localparam [BUF_W-1:0] BUF0 = 0;
  localparam [BUF_W-1:0] BUF1 = 1;
  localparam [BUF_W-1:0] BUF2 = 2;

  // front, waiting and forming buffers, always three distinct ones
  reg  [          BUF_W-1:0] pg_front_q;
  reg  [          BUF_W-1:0] pg_wait_q;
  reg  [          BUF_W-1:0] pg_form_q;
  reg                        pg_ready_q;
  reg                        pg_waiting_q;
  reg                        pg_loaded_q;
  reg  [   SLV_ST_SEQ_W-1:0] pg_seq_cnt_q;
  wire                       pg_release;
  wire                       pg_promote;
  wire                       pg_ready_rel;
  wire                       pg_waiting_rel;
  wire [          BUF_W-1:0] pg_front_rel;
  wire [          BUF_W-1:0] pg_wait_rel;
  wire                       pg_to_front;
  wire                       pg_to_wait;
  wire [   SLV_ST_SEQ_W-1:0] pg_seq_next;

  // the release goes first, then the new page is placed
  assign pg_release = host_st_ack & pg_ready_q;
  assign pg_promote = pg_release & pg_waiting_q;
  assign pg_ready_rel = pg_ready_q & ~(pg_release & ~pg_waiting_q);
  assign pg_waiting_rel = pg_waiting_q & ~pg_release;
  assign pg_front_rel = pg_promote ? pg_wait_q : pg_front_q;
  assign pg_wait_rel = pg_promote ? pg_front_q : pg_wait_q;
  assign pg_to_front = pg_place & ~pg_ready_rel;
  assign pg_to_wait = pg_place & pg_ready_rel;
  assign pg_seq_next = pg_seq_cnt_q + 1'b1;

  assign st_ev_publish = pg_promote | pg_to_front;
  assign st_ev_overrun = pg_to_wait & pg_waiting_rel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_front_q   <= BUF0;
      pg_wait_q    <= BUF1;
      pg_form_q    <= BUF2;
      pg_ready_q   <= 1'b0;
      pg_waiting_q <= 1'b0;
      pg_loaded_q  <= 1'b0;
      pg_seq_cnt_q <= {SLV_ST_SEQ_W{1'b0}};
    end else begin
      if (pg_to_front) begin
        pg_front_q   <= pg_form_q;
        pg_wait_q    <= pg_wait_rel;
        pg_form_q    <= pg_front_rel;
        pg_ready_q   <= 1'b1;
        pg_waiting_q <= 1'b0;
        pg_loaded_q  <= 1'b1;
      end else if (pg_to_wait) begin
        pg_front_q   <= pg_front_rel;
        pg_wait_q    <= pg_form_q;
        pg_form_q    <= pg_wait_rel;
        pg_ready_q   <= 1'b1;
        pg_waiting_q <= 1'b1;
      end else begin
        pg_front_q   <= pg_front_rel;
        pg_wait_q    <= pg_wait_rel;
        pg_ready_q   <= pg_ready_rel;
        pg_waiting_q <= pg_waiting_rel;
      end
      if (pg_place) begin
        pg_seq_cnt_q <= pg_seq_next;
      end
    end
  end

  assign st_ready = pg_ready_q;
  assign st_waiting = pg_waiting_q;
  // page buffers, written by the formation into the forming buffer
  wire [SLV_ALLOC_W-1:0] pg_rd_alloc;
  wire [     WORD_W-1:0] pg_rd_word;
  wire [SLV_ST_PAGES*SLV_APB_DW-1:0]   pg_buf_word;
  wire [SLV_ST_PAGES*SLV_ST_SEQ_W-1:0] pg_buf_seq;
  wire [SLV_ST_PAGES*SLV_SLOT_W-1:0]   pg_buf_slot;
  reg  [SLV_APB_DW-1:0]                pg_front_word;
  reg  [SLV_ST_SEQ_W-1:0]              pg_front_seq;
  reg  [SLV_SLOT_W-1:0]                pg_front_slot;

  assign pg_rd_alloc = host_st_rd_word[WORD_W+:SLV_ALLOC_W];
  assign pg_rd_word = host_st_rd_word[0+:WORD_W];

  genvar buf_g;
  generate
    for (buf_g = 0; buf_g < SLV_ST_PAGES; buf_g = buf_g + 1) begin : g_buf
      reg  [     ENTRY_W-1:0] buf_q     [0:SLV_NUM_ALLOC-1];
      reg  [SLV_ST_SEQ_W-1:0] buf_seq_q;
      reg  [  SLV_SLOT_W-1:0] buf_slot_q;
      wire [     ENTRY_W-1:0] buf_entry;
      reg  [  SLV_APB_DW-1:0] buf_word;
      wire                    buf_we;
      integer                 wr_idx;
      integer                 rd_idx;

      assign buf_we = pg_we & (pg_form_q == buf_g);

      // numbered and tagged when placed
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_seq_q  <= {SLV_ST_SEQ_W{1'b0}};
          buf_slot_q <= {SLV_SLOT_W{1'b0}};
        end else if (pg_place && pg_form_q == buf_g) begin
          buf_seq_q  <= pg_seq_next;
          buf_slot_q <= pg_place_slot;
        end
      end

      always @(posedge clk) begin
        if (buf_we) begin
          if (pg_word == WORD_HEAD) begin
            buf_q[pg_alloc][ENTRY_HEAD_LSB+:HEAD_W] <= {
              pg_data[SLV_SP0_VALID], pg_data[SLV_SP0_LAYERS_LSB+:SLV_LAYERS_W], pg_data[SLV_SP0_RNTI_LSB+:SLV_RNTI_W]
            };
          end else if (pg_word == WORD_COUNT) begin
            buf_q[pg_alloc][ENTRY_COUNT_LSB+:COUNT_W] <= pg_data;
          end
          for (wr_idx = 0; wr_idx < VALUES; wr_idx = wr_idx + 1) begin
            if (pg_word == WORD_VAL_FIRST + wr_idx[WORD_W-1:0]) begin
              buf_q[pg_alloc][ENTRY_VAL_LSB+wr_idx*SLV_ST_VAL_W+:SLV_ST_VAL_W] <= pg_data[SLV_ST_VAL_W-1:0];
            end
          end
        end
      end

      assign buf_entry = buf_q[pg_rd_alloc];

      always @(*) begin
        buf_word = {SLV_APB_DW{1'b0}};
        if (pg_rd_word == WORD_HEAD) begin
          buf_word[SLV_SP0_RNTI_LSB+:SLV_RNTI_W] = buf_entry[ENTRY_HEAD_LSB+:SLV_RNTI_W];
          buf_word[SLV_SP0_LAYERS_LSB+:SLV_LAYERS_W] = buf_entry[ENTRY_HEAD_LSB+SLV_RNTI_W+:SLV_LAYERS_W];
          buf_word[SLV_SP0_VALID] = buf_entry[ENTRY_HEAD_LSB+HEAD_W-1];
        end else if (pg_rd_word == WORD_COUNT) begin
          buf_word = buf_entry[ENTRY_COUNT_LSB+:COUNT_W];
        end
        for (rd_idx = 0; rd_idx < VALUES; rd_idx = rd_idx + 1) begin
          if (pg_rd_word == WORD_VAL_FIRST + rd_idx[WORD_W-1:0]) begin
            buf_word[SLV_ST_VAL_W-1:0] = buf_entry[ENTRY_VAL_LSB+rd_idx*SLV_ST_VAL_W+:SLV_ST_VAL_W];
          end
        end
      end

      assign pg_buf_word[buf_g*SLV_APB_DW+:SLV_APB_DW] = buf_word;
      assign pg_buf_seq[buf_g*SLV_ST_SEQ_W+:SLV_ST_SEQ_W] = buf_seq_q;
      assign pg_buf_slot[buf_g*SLV_SLOT_W+:SLV_SLOT_W] = buf_slot_q;
    end
  endgenerate

  // front page by case, the index never names a fourth buffer
  always @(*) begin
    case (pg_front_q)
      BUF0: begin
        pg_front_word = pg_buf_word[0+:SLV_APB_DW];
        pg_front_seq  = pg_buf_seq[0+:SLV_ST_SEQ_W];
        pg_front_slot = pg_buf_slot[0+:SLV_SLOT_W];
      end
      BUF1: begin
        pg_front_word = pg_buf_word[SLV_APB_DW+:SLV_APB_DW];
        pg_front_seq  = pg_buf_seq[SLV_ST_SEQ_W+:SLV_ST_SEQ_W];
        pg_front_slot = pg_buf_slot[SLV_SLOT_W+:SLV_SLOT_W];
      end
      default: begin
        pg_front_word = pg_buf_word[2*SLV_APB_DW+:SLV_APB_DW];
        pg_front_seq  = pg_buf_seq[2*SLV_ST_SEQ_W+:SLV_ST_SEQ_W];
        pg_front_slot = pg_buf_slot[2*SLV_SLOT_W+:SLV_SLOT_W];
      end
    endcase
  end

  assign st_rd_data = pg_loaded_q ? pg_front_word : {SLV_APB_DW{1'b0}};
  assign st_seq = pg_front_seq;
  assign st_front_slot = pg_front_slot;

endmodule
