// the release flag is cleared asynchronously, the armed flag is sampled on clk
/* verilator lint_off SYNCASYNCNET */
module slv_chk_arm (
    input  wire clk,
    input  wire rst_n,
    output reg  armed,
    output reg  released
);

  reg reset_seen_q;

  // the flags start low whatever the random initial state, until a reset raises them
  initial begin
    armed        = 1'b0;
    reset_seen_q = 1'b0;
    released     = 1'b0;
  end

  // armed from the first clock edge in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // released one edge after reset ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
      released     <= 1'b0;
    end else begin
      released <= reset_seen_q;
    end
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
