import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

LANE_CLOCK_NS = 10
LANE_RESET_CYCLES = 3


async def start_lane(dut):
    """Start the clock, hold the lane in reset with idle inputs, and release rst_n."""
    cocotb.start_soon(Clock(dut.clk, LANE_CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.lane_start.value = 0
    dut.lane_h.value = 0
    dut.lane_y.value = 0
    dut.lane_desc.value = 0
    for _ in range(LANE_RESET_CYCLES):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
