[gold]
read_verilog -Irtl/include rtl/front/slv_irc_whiten.v

[gate]
read_verilog -Imutant/include mutant/front/slv_irc_whiten.v

[script]
hierarchy -top slv_irc_whiten
proc

# the saturated real parts reach the output through no register
select -set white w:g_row*.scaled_re %co*
select -assert-none @white t:$dff t:$adff %u %i
select -assert-count 1 @white o:* %i

# The row changes only combinational logic, so the two designs are equivalent when
# every next-state function and every output agree for the same state. Each register
# becomes an input for its output and an output for its next state. Only the sample
# output is compared, because the checks above show that nothing else reads the
# changed saturation, and the logic behind the other outputs is removed.
expose -evert-dff
delete -output o:* o:wh_out_y %d
opt_clean -purge
check -assert

[strategy sby]
use sby
xprop off
engine abc pdr
timeout 600
