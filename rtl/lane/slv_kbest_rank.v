module slv_kbest_rank (
    clk,
    rst_n,
    rk_load,
    rk_valid,
    rk_ped,
    rk_b,
    rk_sym,
    rk_path,
    rk_c,
    rk_r,
    ro_valid,
    ro_ped,
    ro_b,
    ro_path,
    ro_c
);

  parameter COL = 3;

  `include "slv_params.vh"
  `define SLV_KB_FUNCTIONS
  `include "slv_kbest.vh"
  `undef SLV_KB_FUNCTIONS

  localparam RANKS = SLV_KB_RANKS;

  input wire clk;
  input wire rst_n;
  input wire rk_load;
  input wire [RANKS-1:0] rk_valid;
  input wire [RANKS*SLV_PED_W-1:0] rk_ped;
  input wire [RANKS*SLV_KB_C_W-1:0] rk_b;
  input wire [RANKS*SLV_PAM_W-1:0] rk_sym;
  input wire [RANKS*SLV_PATH_W-1:0] rk_path;
  input wire [RANKS*SLV_KB_C_FLAT_W-1:0] rk_c;
  input wire [SLV_R_FLAT_W-1:0] rk_r;
  output wire [RANKS-1:0] ro_valid;
  output wire [RANKS*SLV_PED_W-1:0] ro_ped;
  output wire [RANKS*SLV_KB_C_W-1:0] ro_b;
  output wire [RANKS*SLV_PATH_W-1:0] ro_path;
  output wire [RANKS*SLV_KB_C_FLAT_W-1:0] ro_c;

  // paths and residuals are held for a vector period, so the completion stages can take them late
  reg rk_load_s1;
  reg [RANKS-1:0] rk_valid_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // one column of R is used per level
  reg [SLV_R_FLAT_W-1:0] rk_r_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_load_s1  <= 1'b0;
      rk_valid_s1 <= {RANKS{1'b0}};
    end else begin
      rk_load_s1 <= rk_load;
      if (rk_load) begin
        rk_valid_s1 <= rk_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (rk_load) begin
      rk_r_s1 <= rk_r;
    end
  end

  assign ro_valid = rk_valid_s1;

  genvar m;
  genvar i;
  generate
    for (m = 0; m < RANKS; m = m + 1) begin : g_rank
      reg [SLV_PED_W-1:0] rk_ped_s1;
      reg [SLV_KB_C_W-1:0] rk_b_s1;
      reg [SLV_PAM_W-1:0] rk_sym_s1;
      reg [SLV_PATH_W-1:0] rk_path_s1;
      reg [SLV_KB_C_FLAT_W-1:0] rk_c_s1;
      reg [SLV_KB_C_FLAT_W-1:0] rk_c_s2;
      wire [SLV_KB_C_FLAT_W-1:0] rk_c_next;

      always @(posedge clk) begin
        if (rk_load) begin
          rk_ped_s1 <= rk_ped[m*SLV_PED_W+:SLV_PED_W];
          rk_b_s1 <= rk_b[m*SLV_KB_C_W+:SLV_KB_C_W];
          rk_sym_s1 <= rk_sym[m*SLV_PAM_W+:SLV_PAM_W];
          rk_path_s1 <= kb_path_set(
              rk_path[m*SLV_PATH_W+:SLV_PATH_W], rk_sym[m*SLV_PAM_W+:SLV_PAM_W], COL
          );
          rk_c_s1 <= rk_c[m*SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W];
        end
      end

      // interference of the new symbol on the rows below
      for (i = 0; i < SLV_REAL_LEVELS; i = i + 1) begin : g_row
        if (i < COL) begin : g_upd
          assign rk_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = kb_sub_mul(
              rk_c_s1[i*SLV_KB_C_W+:SLV_KB_C_W],
              rk_r_s1[(i*SLV_REAL_LEVELS+COL)*SLV_R_W+:SLV_R_W],
              rk_sym_s1
          );
        end else begin : g_keep
          assign rk_c_next[i*SLV_KB_C_W+:SLV_KB_C_W] = rk_c_s1[i*SLV_KB_C_W+:SLV_KB_C_W];
        end
      end

      always @(posedge clk) begin
        if (rk_load_s1) begin
          rk_c_s2 <= rk_c_next;
        end
      end

      assign ro_ped[m*SLV_PED_W+:SLV_PED_W] = rk_ped_s1;
      assign ro_b[m*SLV_KB_C_W+:SLV_KB_C_W] = rk_b_s1;
      assign ro_path[m*SLV_PATH_W+:SLV_PATH_W] = rk_path_s1;
      assign ro_c[m*SLV_KB_C_FLAT_W+:SLV_KB_C_FLAT_W] = rk_c_s2;
    end
  endgenerate

endmodule
