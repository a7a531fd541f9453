module slv_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter AW    = 8
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 256 && WIDTH == 256) begin : g_macro
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce && we) begin
          mem_q[addr] <= wdata;
        end
        if (ce && !we) begin
          rdata_q <= mem_q[addr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
