// simulation model of the single-port macro: read data is undefined unless the
// previous cycle was a read, so the design may only use it in that cycle
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] mem_q[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
