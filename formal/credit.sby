[options]
mode bmc
depth 60

[engines]
smtbmc bitwuzla

[script]
read_slang -DPROVE_CREDIT -I include --top slv_credit_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v fakeregfile_128x64.v slv_credit_harness.sv
prep -flatten -top slv_credit_harness
memory_map
opt -fast

[files]
include/slv_params.vh rtl/include/slv_params.vh
include/slv_tile_desc.vh rtl/include/slv_tile_desc.vh
include/slv_axis.vh rtl/include/slv_axis.vh
include/slv_latency.vh rtl/include/slv_latency.vh
include/slv_qr.vh rtl/include/slv_qr.vh
include/slv_kbest.vh rtl/include/slv_kbest.vh
include/slv_soft.vh rtl/include/slv_soft.vh
include/slv_output.vh rtl/include/slv_output.vh
rtl/front/slv_dispatch.v
rtl/common/slv_tile_beats.v
rtl/back/slv_output.v
rtl/back/slv_output_lane.v
rtl/back/slv_output_port.v
rtl/common/slv_ram_1r1w.v
rtl/sim/fakeregfile_128x64.v
formal/slv_credit_harness.sv
