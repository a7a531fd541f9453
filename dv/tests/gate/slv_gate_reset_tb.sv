`timescale 1ns / 1ps

module slv_gate_reset_tb;

  localparam real CLOCK_PERIOD_NS = 2.713;
  localparam int RESET_LOW_CYCLES = 8;
  localparam int CHECK_CYCLES = 400;

  // ports are closed until the fourth rising edge after rst_n rises
  localparam int PORT_READY_EDGE = 4;

  `include "slv_gate_dut.svh"

  // clock and idle inputs
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
    s_re_tvalid = 1'b0;
    s_re_tdata = '0;
    s_re_tlast = 1'b0;
    s_re_tuser = '0;
    s_ch_tvalid = 1'b0;
    s_ch_tdata = '0;
    s_ch_tlast = 1'b0;
    s_ch_tuser = '0;
    m_llr_tready = 1'b1;
    slot_strobe = 1'b0;
    symbol_strobe = 1'b0;
    time_count = '0;
  end

  // cycle count from the release
  int edges_after_release;
  bit checking;
  int checked_cycles;

  initial begin
    checking = 1'b0;
    edges_after_release = 0;
    checked_cycles = 0;

    repeat (RESET_LOW_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    repeat (CHECK_CYCLES) @(negedge clk);
    checking = 1'b0;
    @(negedge clk);

    $display("reset check: %0d cycles checked after the release", checked_cycles);
    if (checked_cycles != CHECK_CYCLES) begin
      $error("reset check: %0d cycles checked, %0d expected", checked_cycles, CHECK_CYCLES);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (checking) begin
      edges_after_release <= edges_after_release + 1;
      checked_cycles <= checked_cycles + 1;
    end
  end

  // control outputs known in every cycle from the release
  wire [SLV_KEEP_W+6:0] control_outputs = {
    s_re_tready, s_ch_tready, m_llr_tvalid, m_llr_tkeep, m_llr_tlast, s_apb_pready, s_apb_pslverr, irq
  };
  wire [3:0] port_openers = {s_re_tready, s_ch_tready, m_llr_tvalid, s_apb_pready};
  wire [2:0] idle_outputs = {s_apb_pready, m_llr_tvalid, irq};

  a_control_known :
  assert property (@(posedge clk) checking |-> !$isunknown(control_outputs))
  else $error("unknown control output %b", $sampled(control_outputs));

  // user sideband is defined whenever a beat is offered
  a_sideband_known :
  assert property (@(posedge clk) checking && m_llr_tvalid |-> !$isunknown(m_llr_tuser))
  else $error("unknown LLR user sideband on a valid beat");

  // ports closed until the fourth edge after the release
  a_ports_closed :
  assert property (@(posedge clk) checking && edges_after_release < PORT_READY_EDGE - 1 |-> port_openers == 4'b0000)
  else $error("a port open (re ready, ch ready, llr valid, pready) %b", $sampled(port_openers));

  // idle design with IRQ_MASK at its reset value: apb ready, no beat, no interrupt
  a_idle_outputs :
  assert property (@(posedge clk) checking && edges_after_release >= PORT_READY_EDGE - 1 |-> idle_outputs == 3'b100)
  else $error("idle outputs (pready, llr valid, irq) %b, expected 100", $sampled(idle_outputs));

endmodule
