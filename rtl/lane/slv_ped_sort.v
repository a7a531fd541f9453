module slv_ped_sort (
    clk,
    rst_n,
    ps_clear,
    ps_ins_valid,
    ps_ins_key,
    ps_ins_tag,
    ps_pop,
    ps_rep_valid,
    ps_rep_key,
    ps_rep_tag,
    ps_head_valid,
    ps_head_key,
    ps_head_tag,
    ps_rank_valid,
    ps_rank_key,
    ps_rank_tag,
    ps_count
);

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam DEPTH = SLV_K;
  localparam COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire ps_clear;
  input wire [1:0] ps_ins_valid;
  input wire [2*SLV_PED_W-1:0] ps_ins_key;
  input wire [2*SLV_KB_TAG_W-1:0] ps_ins_tag;
  input wire ps_pop;
  input wire ps_rep_valid;
  input wire [SLV_PED_W-1:0] ps_rep_key;
  input wire [SLV_KB_TAG_W-1:0] ps_rep_tag;
  output wire ps_head_valid;
  output wire [SLV_PED_W-1:0] ps_head_key;
  output wire [SLV_KB_TAG_W-1:0] ps_head_tag;
  output wire [SLV_KB_RANKS-1:0] ps_rank_valid;
  output wire [SLV_KB_RANKS*SLV_PED_W-1:0] ps_rank_key;
  output wire [SLV_KB_RANKS*SLV_KB_TAG_W-1:0] ps_rank_tag;
  output wire [COUNT_W-1:0] ps_count;

  reg [DEPTH-1:0] ps_vld_q;
  reg [SLV_PED_W-1:0] ps_key_q[0:DEPTH-1];
  reg [SLV_KB_TAG_W-1:0] ps_tag_q[0:DEPTH-1];

  // list after the pop or the clear, before insertion
  reg [DEPTH-1:0] ps_base_vld;
  reg [SLV_PED_W-1:0] ps_base_key[0:DEPTH-1];
  reg [SLV_KB_TAG_W-1:0] ps_base_tag[0:DEPTH-1];

  // the replacement of a pop takes insertion port 0
  wire ps_x_valid;
  wire [SLV_PED_W-1:0] ps_x_key;
  wire [SLV_KB_TAG_W-1:0] ps_x_tag;
  wire ps_y_valid;
  wire [SLV_PED_W-1:0] ps_y_key;
  wire [SLV_KB_TAG_W-1:0] ps_y_tag;

  assign ps_x_valid = ps_pop ? ps_rep_valid : ps_ins_valid[0];
  assign ps_x_key   = ps_pop ? ps_rep_key : ps_ins_key[0+:SLV_PED_W];
  assign ps_x_tag   = ps_pop ? ps_rep_tag : ps_ins_tag[0+:SLV_KB_TAG_W];
  assign ps_y_valid = ~ps_pop & ps_ins_valid[1];
  assign ps_y_key   = ps_ins_key[SLV_PED_W+:SLV_PED_W];
  assign ps_y_tag   = ps_ins_tag[SLV_KB_TAG_W+:SLV_KB_TAG_W];

  integer i;
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (ps_pop) begin
        ps_base_vld[i] = (i < DEPTH - 1) ? ps_vld_q[(i+1)%DEPTH] : 1'b0;
        ps_base_key[i] = ps_key_q[(i+1)%DEPTH];
        ps_base_tag[i] = ps_tag_q[(i+1)%DEPTH];
      end else begin
        ps_base_vld[i] = ps_vld_q[i] & ~ps_clear;
        ps_base_key[i] = ps_key_q[i];
        ps_base_tag[i] = ps_tag_q[i];
      end
    end
  end

  // entries that stay ahead of each new key, ties keep arrival order
  reg [DEPTH-1:0] ps_ahead_x;
  reg [DEPTH-1:0] ps_ahead_y;
  reg [COUNT_W-1:0] ps_pos_x;
  reg [COUNT_W-1:0] ps_pos_y;
  reg [1:0] ps_shift[0:DEPTH-1];
  wire ps_x_le_y;

  assign ps_x_le_y = ps_x_key <= ps_y_key;

  always @(*) begin
    ps_pos_x = {COUNT_W{1'b0}};
    ps_pos_y = {COUNT_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      ps_ahead_x[i] = ps_base_vld[i] & (ps_base_key[i] <= ps_x_key);
      ps_ahead_y[i] = ps_base_vld[i] & (ps_base_key[i] <= ps_y_key);
      ps_pos_x = ps_pos_x + {{(COUNT_W - 1) {1'b0}}, ps_ahead_x[i]};
      ps_pos_y = ps_pos_y + {{(COUNT_W - 1) {1'b0}}, ps_ahead_y[i]};
      ps_shift[i] = {1'b0, ps_x_valid & ~ps_ahead_x[i]} + {1'b0, ps_y_valid & ~ps_ahead_y[i]};
    end
    if (ps_y_valid & ~ps_x_le_y) begin
      ps_pos_x = ps_pos_x + 1'b1;
    end
    if (ps_x_valid & ps_x_le_y) begin
      ps_pos_y = ps_pos_y + 1'b1;
    end
  end

  // new list
  reg [DEPTH-1:0] ps_vld_d;
  reg [SLV_PED_W-1:0] ps_key_d[0:DEPTH-1];
  reg [SLV_KB_TAG_W-1:0] ps_tag_d[0:DEPTH-1];

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      ps_vld_d[i] = 1'b0;
      ps_key_d[i] = ps_base_key[i];
      ps_tag_d[i] = ps_base_tag[i];
      if (ps_x_valid && ps_pos_x == i[COUNT_W-1:0]) begin
        ps_vld_d[i] = 1'b1;
        ps_key_d[i] = ps_x_key;
        ps_tag_d[i] = ps_x_tag;
      end else if (ps_y_valid && ps_pos_y == i[COUNT_W-1:0]) begin
        ps_vld_d[i] = 1'b1;
        ps_key_d[i] = ps_y_key;
        ps_tag_d[i] = ps_y_tag;
      end else if (ps_shift[i] == 2'd0) begin
        ps_vld_d[i] = ps_base_vld[i];
      end else if (i >= 1 && ps_shift[(i+DEPTH-1)%DEPTH] == 2'd1) begin
        ps_vld_d[i] = ps_base_vld[(i+DEPTH-1)%DEPTH];
        ps_key_d[i] = ps_base_key[(i+DEPTH-1)%DEPTH];
        ps_tag_d[i] = ps_base_tag[(i+DEPTH-1)%DEPTH];
      end else if (i >= 2) begin
        ps_vld_d[i] = ps_base_vld[(i+DEPTH-2)%DEPTH];
        ps_key_d[i] = ps_base_key[(i+DEPTH-2)%DEPTH];
        ps_tag_d[i] = ps_base_tag[(i+DEPTH-2)%DEPTH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_vld_q <= {DEPTH{1'b0}};
    end else begin
      ps_vld_q <= ps_vld_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      ps_key_q[i] <= ps_key_d[i];
      ps_tag_q[i] <= ps_tag_d[i];
    end
  end

  assign ps_head_valid = ps_vld_q[0];
  assign ps_head_key   = ps_key_q[0];
  assign ps_head_tag   = ps_tag_q[0];

  // entries behind the head
  genvar r;
  generate
    for (r = 0; r < SLV_KB_RANKS; r = r + 1) begin : g_rank
      assign ps_rank_valid[r] = ps_vld_q[r+1];
      assign ps_rank_key[r*SLV_PED_W+:SLV_PED_W] = ps_key_q[r+1];
      assign ps_rank_tag[r*SLV_KB_TAG_W+:SLV_KB_TAG_W] = ps_tag_q[r+1];
    end
  endgenerate

  reg [COUNT_W-1:0] ps_count_w;
  always @(*) begin
    ps_count_w = {COUNT_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      ps_count_w = ps_count_w + {{(COUNT_W - 1) {1'b0}}, ps_vld_q[i]};
    end
  end
  assign ps_count = ps_count_w;

endmodule
