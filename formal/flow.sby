[tasks]
lemmas
order
latency
credit
loss
cover

[options]
~cover: mode prove
depth 1
loss: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
lemmas: read_slang -DFLOW_LEMMAS -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
order: read_slang -DFLOW_ORDER -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
latency: read_slang -DFLOW_LATENCY -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
credit: read_slang -DFLOW_CREDIT -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
loss: read_slang -DFLOW_LOSS -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
cover: read_slang -DFLOW_COVER -I include --top slv_flow_harness slv_dispatch.v slv_tile_beats.v slv_output.v slv_output_lane.v slv_output_port.v slv_ram_1r1w.v slv_flow_harness.sv
prep -flatten -top slv_flow_harness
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
formal/slv_flow_harness.sv
