module slv_output_port #(
    parameter FIFO_BEATS = 128,
    parameter FIFO_AW = 7,
    parameter SIDE_DEPTH = 16,
    parameter SIDE_AW = 4
) (
    clk,
    rst_n,
    port_en,
    wr_valid,
    wr_data,
    side_push,
    side_user,
    side_beats,
    side_last_llrs,
    side_eop,
    side_deadline,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tdata,
    m_llr_tkeep,
    m_llr_tlast,
    m_llr_tuser,
    out_beat_ret,
    out_tile_ret
);

  // shared definitions, only some of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  `include "slv_axis.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire port_en;
  input wire wr_valid;
  input wire [SLV_AXIS_W-1:0] wr_data;
  input wire side_push;
  input wire [SLV_LLR_USER_W-1:0] side_user;
  input wire [SLV_BEATS_W-1:0] side_beats;
  input wire [3:0] side_last_llrs;
  input wire side_eop;
  input wire [SLV_DEADLINE_W-1:0] side_deadline;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output reg [SLV_AXIS_W-1:0] m_llr_tdata;
  output reg [SLV_KEEP_W-1:0] m_llr_tkeep;
  output reg m_llr_tlast;
  output reg [SLV_LLR_USER_W-1:0] m_llr_tuser;
  output wire out_beat_ret;
  output wire out_tile_ret;

  localparam META_W = SLV_LLR_USER_W + SLV_KEEP_W + 2;

  // fifo
  reg [FIFO_AW:0] port_wr_ptr_q;
  reg [FIFO_AW:0] port_rd_ptr_q;
  wire [SLV_AXIS_W-1:0] port_rdata;
  wire port_fifo_ready;
  wire port_re;

  // side queue
  reg [SLV_LLR_USER_W-1:0] side_user_q[0:SIDE_DEPTH-1];
  reg [SLV_BEATS_W-1:0] side_beats_q[0:SIDE_DEPTH-1];
  reg [3:0] side_last_llrs_q[0:SIDE_DEPTH-1];
  reg side_eop_q[0:SIDE_DEPTH-1];
  // kept for the late-output check, which reads it from the side queue
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLV_DEADLINE_W-1:0] side_deadline_q[0:SIDE_DEPTH-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SIDE_AW:0] side_wr_ptr_q;
  reg [SIDE_AW:0] side_rd_ptr_q;
  reg [SIDE_AW:0] side_pop_ptr_q;
  reg [SLV_BEATS_W-1:0] port_rd_beat_q;

  // read pipeline and output registers
  wire [SIDE_AW-1:0] side_rd_idx;
  wire port_rd_end;
  wire [SLV_KEEP_W-1:0] port_rd_keep;
  wire [META_W-1:0] port_rd_meta;
  reg port_pend_q;
  reg [META_W-1:0] port_pend_meta_q;
  reg port_out_valid_q;
  reg port_out_end_q;
  reg port_skid_valid_q;
  reg [SLV_AXIS_W-1:0] port_skid_data_q;
  reg [META_W-1:0] port_skid_meta_q;
  wire port_pop;
  wire [1:0] port_held;
  wire [META_W-1:0] port_load_meta;
  wire [SLV_AXIS_W-1:0] port_load_data;
  wire port_load_from_skid;
  wire port_out_free;

  // beat fifo in register-file macros
  slv_ram_1r1w #(
      .DEPTH(FIFO_BEATS),
      .WIDTH(SLV_AXIS_W),
      .AW   (FIFO_AW)
  ) u_fifo (
      .clk  (clk),
      .we   (wr_valid),
      .waddr(port_wr_ptr_q[FIFO_AW-1:0]),
      .wdata(wr_data),
      .re   (port_re),
      .raddr(port_rd_ptr_q[FIFO_AW-1:0]),
      .rdata(port_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wr_ptr_q <= {(FIFO_AW + 1) {1'b0}};
      port_rd_ptr_q <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (wr_valid) begin
        port_wr_ptr_q <= port_wr_ptr_q + 1'b1;
      end
      if (port_re) begin
        port_rd_ptr_q <= port_rd_ptr_q + 1'b1;
      end
    end
  end

  // side queue
  always @(posedge clk) begin
    if (side_push) begin
      side_user_q[side_wr_ptr_q[SIDE_AW-1:0]] <= side_user;
      side_beats_q[side_wr_ptr_q[SIDE_AW-1:0]] <= side_beats;
      side_last_llrs_q[side_wr_ptr_q[SIDE_AW-1:0]] <= side_last_llrs;
      side_eop_q[side_wr_ptr_q[SIDE_AW-1:0]] <= side_eop;
      side_deadline_q[side_wr_ptr_q[SIDE_AW-1:0]] <= side_deadline;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_wr_ptr_q  <= {(SIDE_AW + 1) {1'b0}};
      side_rd_ptr_q  <= {(SIDE_AW + 1) {1'b0}};
      side_pop_ptr_q <= {(SIDE_AW + 1) {1'b0}};
      port_rd_beat_q <= {SLV_BEATS_W{1'b0}};
    end else begin
      if (side_push) begin
        side_wr_ptr_q <= side_wr_ptr_q + 1'b1;
      end
      if (port_re) begin
        if (port_rd_end) begin
          side_rd_ptr_q  <= side_rd_ptr_q + 1'b1;
          port_rd_beat_q <= {SLV_BEATS_W{1'b0}};
        end else begin
          port_rd_beat_q <= port_rd_beat_q + 1'b1;
        end
      end
      if (out_tile_ret) begin
        side_pop_ptr_q <= side_pop_ptr_q + 1'b1;
      end
    end
  end

  // beat fields, formed as the beat is read
  assign side_rd_idx = side_rd_ptr_q[SIDE_AW-1:0];
  assign port_rd_end = port_rd_beat_q == side_beats_q[side_rd_idx] - 1'b1;
  assign port_rd_keep = (!port_rd_end || side_last_llrs_q[side_rd_idx] == 4'd0) ?
      {SLV_KEEP_W{1'b1}} : ~({SLV_KEEP_W{1'b1}} << side_last_llrs_q[side_rd_idx]);
  assign port_rd_meta = {
    port_rd_end, port_rd_end & side_eop_q[side_rd_idx], port_rd_keep, side_user_q[side_rd_idx]
  };

  // prefetch into the output register and one skid register
  assign port_pop = m_llr_tvalid & m_llr_tready;
  assign port_held = {1'b0, port_out_valid_q} + {1'b0, port_skid_valid_q} + {1'b0, port_pend_q}
      - {1'b0, port_pop};
  assign port_fifo_ready = port_wr_ptr_q != port_rd_ptr_q;
  assign port_re = port_fifo_ready && port_held < 2'd2;

  assign port_out_free = !port_out_valid_q || port_pop;
  assign port_load_from_skid = port_skid_valid_q;
  assign port_load_data = port_load_from_skid ? port_skid_data_q : port_rdata;
  assign port_load_meta = port_load_from_skid ? port_skid_meta_q : port_pend_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pend_q <= 1'b0;
      port_out_valid_q <= 1'b0;
      port_skid_valid_q <= 1'b0;
    end else begin
      port_pend_q <= port_re;
      if (port_out_free) begin
        port_out_valid_q  <= port_skid_valid_q | port_pend_q;
        port_skid_valid_q <= port_skid_valid_q & port_pend_q;
      end else if (port_pend_q) begin
        port_skid_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (port_re) begin
      port_pend_meta_q <= port_rd_meta;
    end
    if (port_out_free && (port_skid_valid_q || port_pend_q)) begin
      m_llr_tdata <= port_load_data;
      {port_out_end_q, m_llr_tlast, m_llr_tkeep, m_llr_tuser} <= port_load_meta;
    end
    if (port_pend_q && (port_skid_valid_q || !port_out_free)) begin
      port_skid_data_q <= port_rdata;
      port_skid_meta_q <= port_pend_meta_q;
    end
  end

  // llr stream and credit returns
  assign m_llr_tvalid = port_out_valid_q & port_en;
  assign out_beat_ret = port_pop;
  assign out_tile_ret = port_pop & port_out_end_q;

endmodule
