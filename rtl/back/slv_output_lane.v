module slv_output_lane #(
    parameter LLR_LAT = 156
) (
    clk,
    rst_n,
    out_time,
    out_lane_start,
    out_lane_vmask,
    out_lane_mod,
    out_lane_llr,
    out_lane_capture,
    out_lane_buf
);

  // shared definitions, only some of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "slv_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TIME_W = 8;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_AW = 3;
  localparam SLOT_W = SLV_LLR_VEC_N * SLV_LLR_W;
  localparam BUF_W = SLV_TILE_VEC * SLOT_W;
  localparam QUANT_W = SLV_LLR_INT_W - 4;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] out_time;
  input wire out_lane_start;
  input wire [SLV_TILE_VEC-1:0] out_lane_vmask;
  input wire [SLV_MOD_W-1:0] out_lane_mod;
  input wire [SLV_LLR_VEC_W-1:0] out_lane_llr;
  output wire [SLV_TILE_VEC-1:0] out_lane_capture;
  output wire [BUF_W-1:0] out_lane_buf;

  reg [TIME_W-1:0] out_lane_time_q[0:QUEUE_DEPTH-1];
  reg [SLV_TILE_VEC-1:0] out_lane_vmask_q[0:QUEUE_DEPTH-1];
  reg [SLV_MOD_W-1:0] out_lane_mod_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_AW:0] out_lane_wr_ptr_q;
  reg [QUEUE_AW:0] out_lane_rd_ptr_q;
  reg [SLOT_W-1:0] out_lane_slot_q[0:SLV_TILE_VEC-1];

  wire out_lane_head_valid;
  wire [TIME_W-1:0] out_lane_age;
  wire [SLV_TILE_VEC-1:0] out_lane_head_vmask;
  wire [SLV_MOD_W-1:0] out_lane_head_mod;
  wire [SLV_LLR_VEC_N*SLV_LLR_W-1:0] out_lane_quant;
  wire [SLOT_W-1:0] out_lane_packed;
  wire out_lane_write;
  reg [1:0] out_lane_rank;

  genvar llr_idx;
  genvar vec_idx;
  integer bit_idx;
  integer vec_pos;

  // tile queue
  assign out_lane_head_valid = out_lane_wr_ptr_q != out_lane_rd_ptr_q;
  assign out_lane_age = out_time - out_lane_time_q[out_lane_rd_ptr_q[QUEUE_AW-1:0]];
  assign out_lane_head_vmask = out_lane_vmask_q[out_lane_rd_ptr_q[QUEUE_AW-1:0]];
  assign out_lane_head_mod = out_lane_mod_q[out_lane_rd_ptr_q[QUEUE_AW-1:0]];

  generate
    for (vec_idx = 0; vec_idx < SLV_TILE_VEC; vec_idx = vec_idx + 1) begin : g_capture
      localparam integer VEC_AGE_FULL = LLR_LAT + vec_idx * SLV_VEC_PERIOD;
      localparam [TIME_W-1:0] VEC_AGE = VEC_AGE_FULL[TIME_W-1:0];
      assign out_lane_capture[vec_idx] = out_lane_head_valid && out_lane_age == VEC_AGE;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane_wr_ptr_q <= {(QUEUE_AW + 1) {1'b0}};
      out_lane_rd_ptr_q <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      if (out_lane_start) begin
        out_lane_wr_ptr_q <= out_lane_wr_ptr_q + 1'b1;
      end
      if (out_lane_capture[SLV_TILE_VEC-1]) begin
        out_lane_rd_ptr_q <= out_lane_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_lane_start) begin
      out_lane_time_q[out_lane_wr_ptr_q[QUEUE_AW-1:0]]  <= out_time;
      out_lane_vmask_q[out_lane_wr_ptr_q[QUEUE_AW-1:0]] <= out_lane_vmask;
      out_lane_mod_q[out_lane_wr_ptr_q[QUEUE_AW-1:0]]   <= out_lane_mod;
    end
  end

  // quantization
  generate
    for (llr_idx = 0; llr_idx < SLV_LLR_VEC_N; llr_idx = llr_idx + 1) begin : g_quant
      // the low bits drop out in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SLV_LLR_INT_W:0] llr_round;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [QUANT_W-1:0] llr_shift;

      assign llr_round = {
        out_lane_llr[(llr_idx+1)*SLV_LLR_INT_W-1], out_lane_llr[llr_idx*SLV_LLR_INT_W+:SLV_LLR_INT_W]
      } + 14'sd16;
      assign llr_shift = llr_round[SLV_LLR_INT_W:5];
      assign out_lane_quant[llr_idx*SLV_LLR_W+:SLV_LLR_W] =
          (llr_shift > 9'sd127) ? 8'sd127 :
          (llr_shift < -9'sd127) ? -8'sd127 : llr_shift[SLV_LLR_W-1:0];
    end
  endgenerate

  // codeword order within a vector
  generate
    for (llr_idx = 0; llr_idx < SLV_LLR_VEC_N; llr_idx = llr_idx + 1) begin : g_pack
      localparam SRC_QPSK = (llr_idx / 2 < SLV_NUM_LAYER) ? (llr_idx / 2) * 8 + llr_idx % 2 : 0;
      localparam SRC_QAM16 = (llr_idx / 4 < SLV_NUM_LAYER) ? (llr_idx / 4) * 8 + llr_idx % 4 : 0;
      localparam SRC_QAM64 = (llr_idx / 6 < SLV_NUM_LAYER) ? (llr_idx / 6) * 8 + llr_idx % 6 : 0;
      localparam SRC_QAM256 = llr_idx;
      localparam [SLV_LLR_VEC_N-1:0] HAS_QPSK = (llr_idx / 2 < SLV_NUM_LAYER) ? 1 : 0;
      localparam [SLV_LLR_VEC_N-1:0] HAS_QAM16 = (llr_idx / 4 < SLV_NUM_LAYER) ? 1 : 0;
      localparam [SLV_LLR_VEC_N-1:0] HAS_QAM64 = (llr_idx / 6 < SLV_NUM_LAYER) ? 1 : 0;
      reg [SLV_LLR_W-1:0] packed_llr;

      // positions past the last layer are never read
      always @(*) begin
        case (out_lane_head_mod)
          SLV_MOD_QPSK:
          packed_llr = HAS_QPSK[0] ? out_lane_quant[SRC_QPSK*SLV_LLR_W+:SLV_LLR_W] : 8'd0;
          SLV_MOD_QAM16:
          packed_llr = HAS_QAM16[0] ? out_lane_quant[SRC_QAM16*SLV_LLR_W+:SLV_LLR_W] : 8'd0;
          SLV_MOD_QAM64:
          packed_llr = HAS_QAM64[0] ? out_lane_quant[SRC_QAM64*SLV_LLR_W+:SLV_LLR_W] : 8'd0;
          default: packed_llr = out_lane_quant[SRC_QAM256*SLV_LLR_W+:SLV_LLR_W];
        endcase
      end

      assign out_lane_packed[llr_idx*SLV_LLR_W+:SLV_LLR_W] = packed_llr;
    end
  endgenerate

  // valid vectors are stored by rank so the tile reads densely
  assign out_lane_write = |(out_lane_capture & out_lane_head_vmask);

  always @(*) begin
    out_lane_rank = 2'd0;
    for (bit_idx = 0; bit_idx < SLV_TILE_VEC; bit_idx = bit_idx + 1) begin
      for (vec_pos = bit_idx + 1; vec_pos < SLV_TILE_VEC; vec_pos = vec_pos + 1) begin
        if (out_lane_capture[vec_pos] && out_lane_head_vmask[bit_idx]) begin
          out_lane_rank = out_lane_rank + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (out_lane_write) begin
      out_lane_slot_q[out_lane_rank] <= out_lane_packed;
    end
  end

  generate
    for (vec_idx = 0; vec_idx < SLV_TILE_VEC; vec_idx = vec_idx + 1) begin : g_buf
      assign out_lane_buf[vec_idx*SLOT_W+:SLOT_W] = out_lane_slot_q[vec_idx];
    end
  endgenerate

endmodule
