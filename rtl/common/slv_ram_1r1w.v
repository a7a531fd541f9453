module slv_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 128,
    parameter AW    = 7
) (
    input  wire             clk,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  localparam MACRO_W = 64;
  localparam MACROS = WIDTH / MACRO_W;

  genvar macro_idx;
  generate
    if (DEPTH == 128 && WIDTH % MACRO_W == 0) begin : g_macro
      for (macro_idx = 0; macro_idx < MACROS; macro_idx = macro_idx + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata[macro_idx*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata[macro_idx*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem_q[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem_q[raddr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
