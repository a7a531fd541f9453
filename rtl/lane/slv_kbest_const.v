module slv_kbest_const (
    clk,
    rst_n,
    kc_load,
    kc_load_par,
    kc_in_r,
    kc_in_layers,
    kc_in_mod,
    kc_tab_load,
    kc_tab_par,
    kc_r,
    kc_dt,
    kc_rt,
    kc_layers,
    kc_mod
);

  parameter COL = 7;

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  input wire clk;
  input wire rst_n;
  input wire kc_load;
  input wire kc_load_par;
  /* verilator lint_off UNUSEDSIGNAL */
  // columns right of this level are not kept
  input wire [SLV_R_FLAT_W-1:0] kc_in_r;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLV_LAYERS_W-1:0] kc_in_layers;
  input wire [SLV_MOD_W-1:0] kc_in_mod;
  input wire kc_tab_load;
  input wire kc_tab_par;
  output wire [2*SLV_R_FLAT_W-1:0] kc_r;
  output wire [2*SLV_KB_TAB_FLAT_W-1:0] kc_dt;
  output wire [2*SLV_KB_TAB_FLAT_W-1:0] kc_rt;
  output wire [2*SLV_LAYERS_W-1:0] kc_layers;
  output wire [2*SLV_MOD_W-1:0] kc_mod;

  reg [SLV_R_FLAT_W-1:0] kc_r_q[0:1];
  reg [SLV_LAYERS_W-1:0] kc_layers_q[0:1];
  reg [SLV_MOD_W-1:0] kc_mod_q[0:1];
  reg [SLV_KB_TAB_FLAT_W-1:0] kc_dt_q[0:1];
  reg [SLV_KB_TAB_FLAT_W-1:0] kc_rt_q[0:1];

  // keep the columns this level and the levels below use
  wire [SLV_R_FLAT_W-1:0] kc_in_masked;
  genvar i, k, m;
  generate
    for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_row
      for (k = 0; k < SLV_REAL_LEVELS; k = k + 1) begin : g_col
        if (k <= COL && i <= k) begin : g_keep
          assign kc_in_masked[(i*SLV_REAL_LEVELS+k)*SLV_R_W+:SLV_R_W] = kc_in_r[(i*SLV_REAL_LEVELS+k)*SLV_R_W+:SLV_R_W];
        end else begin : g_drop
          assign kc_in_masked[(i*SLV_REAL_LEVELS+k)*SLV_R_W+:SLV_R_W] = {SLV_R_W{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (kc_load) begin
      kc_r_q[kc_load_par] <= kc_in_masked;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_layers_q[0] <= {SLV_LAYERS_W{1'b0}};
      kc_layers_q[1] <= {SLV_LAYERS_W{1'b0}};
      kc_mod_q[0] <= {SLV_MOD_W{1'b0}};
      kc_mod_q[1] <= {SLV_MOD_W{1'b0}};
    end else if (kc_load) begin
      kc_layers_q[kc_load_par] <= kc_in_layers;
      kc_mod_q[kc_load_par] <= kc_in_mod;
    end
  end

  // multiples of the diagonal and of the element above it
  wire signed [SLV_R_W-1:0] kc_diag;
  wire signed [SLV_R_W-1:0] kc_upper;
  wire [SLV_KB_TAB_FLAT_W-1:0] kc_dt_next;
  wire [SLV_KB_TAB_FLAT_W-1:0] kc_rt_next;

  assign kc_diag = kc_r_q[kc_tab_par][(COL*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W];
  generate
    if (COL > 0) begin : g_upper
      assign kc_upper = kc_r_q[kc_tab_par][((COL-1)*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W];
    end else begin : g_no_upper
      assign kc_upper = {SLV_R_W{1'b0}};
    end
    for (m = 0; m < SLV_KB_TAB_N; m = m + 1) begin : g_tab
      wire signed [SLV_KB_TAB_W-1:0] kc_diag_x;
      wire signed [SLV_KB_TAB_W-1:0] kc_upper_x;
      assign kc_diag_x = {{(SLV_KB_TAB_W - SLV_R_W) {kc_diag[SLV_R_W-1]}}, kc_diag};
      assign kc_upper_x = {{(SLV_KB_TAB_W - SLV_R_W) {kc_upper[SLV_R_W-1]}}, kc_upper};
      assign kc_dt_next[m*SLV_KB_TAB_W+:SLV_KB_TAB_W] = kc_diag_x * m;
      assign kc_rt_next[m*SLV_KB_TAB_W+:SLV_KB_TAB_W] = kc_upper_x * m;
    end
  endgenerate

  always @(posedge clk) begin
    if (kc_tab_load) begin
      kc_dt_q[kc_tab_par] <= kc_dt_next;
      kc_rt_q[kc_tab_par] <= kc_rt_next;
    end
  end

  assign kc_r = {kc_r_q[1], kc_r_q[0]};
  assign kc_dt = {kc_dt_q[1], kc_dt_q[0]};
  assign kc_rt = {kc_rt_q[1], kc_rt_q[0]};
  assign kc_layers = {kc_layers_q[1], kc_layers_q[0]};
  assign kc_mod = {kc_mod_q[1], kc_mod_q[0]};

endmodule
