module slv_output_port #(
    parameter FIFO_BEATS = 128,
    parameter FIFO_AW = 7,
    parameter SIDE_DEPTH = 16,
    parameter SIDE_AW = 4
) (
    clk,
    rst_n,
    out_port_en,
    out_wr_valid,
    out_wr_data,
    out_side_push,
    out_side_user,
    out_side_beats,
    out_side_last_llrs,
    out_side_eop,
    out_side_alloc,
    out_side_cycle,
    out_side_due,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tkeep,
    m_llr_tlast,
    m_llr_tuser,
    out_beat_ret,
    out_tile_ret,
    tm_cycle,
    out_ev_late_output,
    out_ev_alloc,
    out_ev_rnti,
    out_ev_slot,
    out_ev_sym
);

  // shared definitions, only some of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  `include "slv_tile_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire out_port_en;
  input wire out_wr_valid;
  input wire [SLV_AXIS_W-1:0] out_wr_data;
  input wire out_side_push;
  input wire [SLV_LLR_USER_W-1:0] out_side_user;
  input wire [SLV_BEATS_W-1:0] out_side_beats;
  input wire [3:0] out_side_last_llrs;
  input wire out_side_eop;
  input wire [SLV_ALLOC_W-1:0] out_side_alloc;
  input wire [SLV_TD_CYCLE_W-1:0] out_side_cycle;
  input wire [SLV_TD_CYCLE_W:0] out_side_due;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output reg [SLV_AXIS_W-1:0] m_llr_tdata;
  output reg [SLV_KEEP_W-1:0] m_llr_tkeep;
  output reg m_llr_tlast;
  output reg [SLV_LLR_USER_W-1:0] m_llr_tuser;
  output wire out_beat_ret;
  output wire out_tile_ret;
  input wire [SLV_TD_CYCLE_W-1:0] tm_cycle;
  output reg out_ev_late_output;
  output reg [SLV_ALLOC_W-1:0] out_ev_alloc;
  output reg [SLV_RNTI_W-1:0] out_ev_rnti;
  output reg [SLV_SLOT_W-1:0] out_ev_slot;
  output reg [SLV_SYM_W-1:0] out_ev_sym;

  localparam DUE_W = SLV_TD_CYCLE_W + 1;
  localparam CHECK_W = SLV_ALLOC_W + SLV_TD_CYCLE_W + DUE_W;
  localparam META_W = CHECK_W + SLV_LLR_USER_W + SLV_KEEP_W + 2;

  // fifo
  reg [FIFO_AW:0] out_port_wr_ptr_q;
  reg [FIFO_AW:0] out_port_rd_ptr_q;
  wire [SLV_AXIS_W-1:0] out_port_rdata;
  wire out_port_fifo_ready;
  wire out_port_re;

  // side queue
  reg [SLV_LLR_USER_W-1:0] out_side_user_q[0:SIDE_DEPTH-1];
  reg [SLV_BEATS_W-1:0] out_side_beats_q[0:SIDE_DEPTH-1];
  reg [3:0] out_side_last_llrs_q[0:SIDE_DEPTH-1];
  reg out_side_eop_q[0:SIDE_DEPTH-1];
  reg [CHECK_W-1:0] out_side_check_q[0:SIDE_DEPTH-1];
  reg [SIDE_AW:0] out_side_wr_ptr_q;
  reg [SIDE_AW:0] out_side_rd_ptr_q;
  reg [SIDE_AW:0] out_side_pop_ptr_q;
  reg [SLV_BEATS_W-1:0] out_port_rd_beat_q;

  // read pipeline and output registers
  wire [SIDE_AW-1:0] out_side_rd_idx;
  wire out_port_rd_end;
  wire [SLV_KEEP_W-1:0] out_port_rd_keep;
  wire [META_W-1:0] out_port_rd_meta;
  reg out_port_pend_q;
  reg [META_W-1:0] out_port_pend_meta_q;
  reg out_port_valid_q;
  reg out_port_end_q;
  reg [CHECK_W-1:0] out_port_check_q;
  reg out_port_skid_valid_q;
  reg [SLV_AXIS_W-1:0] out_port_skid_data_q;
  reg [META_W-1:0] out_port_skid_meta_q;
  wire out_port_pop;
  wire [1:0] out_port_held;
  wire [META_W-1:0] out_port_load_meta;
  wire [SLV_AXIS_W-1:0] out_port_load_data;
  wire out_port_load_from_skid;
  wire out_port_free;

  // beat fifo in register-file macros
  slv_ram_1r1w #(
      .DEPTH(FIFO_BEATS),
      .WIDTH(SLV_AXIS_W),
      .AW   (FIFO_AW)
  ) u_fifo (
      .clk  (clk),
      .we   (out_wr_valid),
      .waddr(out_port_wr_ptr_q[FIFO_AW-1:0]),
      .wdata(out_wr_data),
      .re   (out_port_re),
      .raddr(out_port_rd_ptr_q[FIFO_AW-1:0]),
      .rdata(out_port_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_port_wr_ptr_q <= {(FIFO_AW + 1) {1'b0}};
      out_port_rd_ptr_q <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (out_wr_valid) begin
        out_port_wr_ptr_q <= out_port_wr_ptr_q + 1'b1;
      end
      if (out_port_re) begin
        out_port_rd_ptr_q <= out_port_rd_ptr_q + 1'b1;
      end
    end
  end

  // side queue
  always @(posedge clk) begin
    if (out_side_push) begin
      out_side_user_q[out_side_wr_ptr_q[SIDE_AW-1:0]] <= out_side_user;
      out_side_beats_q[out_side_wr_ptr_q[SIDE_AW-1:0]] <= out_side_beats;
      out_side_last_llrs_q[out_side_wr_ptr_q[SIDE_AW-1:0]] <= out_side_last_llrs;
      out_side_eop_q[out_side_wr_ptr_q[SIDE_AW-1:0]] <= out_side_eop;
      out_side_check_q[out_side_wr_ptr_q[SIDE_AW-1:0]] <= {
        out_side_alloc, out_side_cycle, out_side_due
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side_wr_ptr_q  <= {(SIDE_AW + 1) {1'b0}};
      out_side_rd_ptr_q  <= {(SIDE_AW + 1) {1'b0}};
      out_side_pop_ptr_q <= {(SIDE_AW + 1) {1'b0}};
      out_port_rd_beat_q <= {SLV_BEATS_W{1'b0}};
    end else begin
      if (out_side_push) begin
        out_side_wr_ptr_q <= out_side_wr_ptr_q + 1'b1;
      end
      if (out_port_re) begin
        if (out_port_rd_end) begin
          out_side_rd_ptr_q  <= out_side_rd_ptr_q + 1'b1;
          out_port_rd_beat_q <= {SLV_BEATS_W{1'b0}};
        end else begin
          out_port_rd_beat_q <= out_port_rd_beat_q + 1'b1;
        end
      end
      if (out_tile_ret) begin
        out_side_pop_ptr_q <= out_side_pop_ptr_q + 1'b1;
      end
    end
  end

  // beat fields, formed as the beat is read
  assign out_side_rd_idx = out_side_rd_ptr_q[SIDE_AW-1:0];
  assign out_port_rd_end = out_port_rd_beat_q == out_side_beats_q[out_side_rd_idx] - 1'b1;
  assign out_port_rd_keep = (!out_port_rd_end || out_side_last_llrs_q[out_side_rd_idx] == 4'd0) ?
      {SLV_KEEP_W{1'b1}} : ~({SLV_KEEP_W{1'b1}} << out_side_last_llrs_q[out_side_rd_idx]);
  assign out_port_rd_meta = {
    out_side_check_q[out_side_rd_idx],
    out_port_rd_end,
    out_port_rd_end & out_side_eop_q[out_side_rd_idx],
    out_port_rd_keep,
    out_side_user_q[out_side_rd_idx]
  };

  // prefetch into the output register and one skid register
  assign out_port_pop = m_llr_tvalid & m_llr_tready;
  assign out_port_held = {1'b0, out_port_valid_q} + {1'b0, out_port_skid_valid_q} + {1'b0, out_port_pend_q}
      - {1'b0, out_port_pop};
  assign out_port_fifo_ready = out_port_wr_ptr_q != out_port_rd_ptr_q;
  assign out_port_re = out_port_fifo_ready && out_port_held < 2'd2;

  assign out_port_free = !out_port_valid_q || out_port_pop;
  assign out_port_load_from_skid = out_port_skid_valid_q;
  assign out_port_load_data = out_port_load_from_skid ? out_port_skid_data_q : out_port_rdata;
  assign out_port_load_meta = out_port_load_from_skid ? out_port_skid_meta_q : out_port_pend_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_port_pend_q <= 1'b0;
      out_port_valid_q <= 1'b0;
      out_port_skid_valid_q <= 1'b0;
      m_llr_tlast <= 1'b0;
      m_llr_tkeep <= {SLV_KEEP_W{1'b0}};
    end else begin
      out_port_pend_q <= out_port_re;
      if (out_port_free) begin
        out_port_valid_q <= out_port_skid_valid_q | out_port_pend_q;
        out_port_skid_valid_q <= out_port_skid_valid_q & out_port_pend_q;
      end else if (out_port_pend_q) begin
        out_port_skid_valid_q <= 1'b1;
      end
      if (out_port_free && (out_port_skid_valid_q || out_port_pend_q)) begin
        {m_llr_tlast, m_llr_tkeep} <= out_port_load_meta[SLV_LLR_USER_W+:SLV_KEEP_W+1];
      end
    end
  end

  always @(posedge clk) begin
    if (out_port_re) begin
      out_port_pend_meta_q <= out_port_rd_meta;
    end
    if (out_port_free && (out_port_skid_valid_q || out_port_pend_q)) begin
      m_llr_tdata <= out_port_load_data;
      {out_port_check_q, out_port_end_q} <= out_port_load_meta[META_W-1:SLV_LLR_USER_W+SLV_KEEP_W+1];
      m_llr_tuser <= out_port_load_meta[SLV_LLR_USER_W-1:0];
    end
    if (out_port_pend_q && (out_port_skid_valid_q || !out_port_free)) begin
      out_port_skid_data_q <= out_port_rdata;
      out_port_skid_meta_q <= out_port_pend_meta_q;
    end
  end

  // late output, compared on registered operands with the sink's ready last
  wire [SLV_ALLOC_W-1:0] out_port_alloc;
  wire [SLV_TD_CYCLE_W-1:0] out_port_cycle;
  wire [DUE_W-1:0] out_port_due;
  wire out_port_after_strobe;
  wire out_port_after_due;
  wire out_port_late;

  assign {out_port_alloc, out_port_cycle, out_port_due} = out_port_check_q;
  assign out_port_after_strobe = tm_cycle >= out_port_cycle;
  assign out_port_after_due = tm_cycle > out_port_due[SLV_TD_CYCLE_W-1:0];

  // the elapsed count wraps at 2^32, so the due cycle's carry and the stamp decide past the wrap
  assign out_port_late = out_port_after_strobe ?
      (!out_port_due[SLV_TD_CYCLE_W] && out_port_after_due) :
      (!out_port_due[SLV_TD_CYCLE_W] || out_port_after_due);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ev_late_output <= 1'b0;
      out_ev_alloc <= {SLV_ALLOC_W{1'b0}};
      out_ev_rnti <= {SLV_RNTI_W{1'b0}};
      out_ev_slot <= {SLV_SLOT_W{1'b0}};
      out_ev_sym <= {SLV_SYM_W{1'b0}};
    end else begin
      out_ev_late_output <= m_llr_tvalid && m_llr_tlast && out_port_late && m_llr_tready;
      out_ev_alloc <= out_port_alloc;
      out_ev_rnti <= m_llr_tuser[SLV_LU_RNTI_LSB+:SLV_RNTI_W];
      out_ev_slot <= m_llr_tuser[SLV_LU_SLOT_LSB+:SLV_SLOT_W];
      out_ev_sym <= m_llr_tuser[SLV_LU_SYM_LSB+:SLV_SYM_W];
    end
  end

  // llr stream and credit returns
  assign m_llr_tvalid = out_port_valid_q & out_port_en;
  assign out_beat_ret = out_port_pop;
  assign out_tile_ret = out_port_pop & out_port_end_q;

endmodule
