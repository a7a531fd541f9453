module slv_sync_reset (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [1:0] sync_stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage_q <= 2'b00;
    end else begin
      sync_stage_q <= {sync_stage_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_stage_q[1];

endmodule
