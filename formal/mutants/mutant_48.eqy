[gold]
read_verilog -Irtl/include rtl/front/slv_irc_chol.v rtl/front/slv_irc_rsqrt.v rtl/front/slv_irc_seed.v formal/mutants/slv_mutant_harness.v formal/mutants/slv_irc_mutant_harness.v

[gate]
read_verilog -Imutant/include mutant/front/slv_irc_chol.v mutant/front/slv_irc_rsqrt.v mutant/front/slv_irc_seed.v formal/mutants/slv_mutant_harness.v formal/mutants/slv_irc_mutant_harness.v

# The schedule table is not read, so its instance stays a cell of unknown type.
[script]
hierarchy -top slv_irc_chol_harness
proc -norom
flatten

# the k write, the floor flag and the pivot read
connect -set probe_k_write u_chol.chol_rs_valid_s0
connect -set probe_k u_chol.chol_rs_k_s0
connect -nounset -set probe_floor u_chol.chol_rs_floored
connect -set probe_pivot u_chol.u_rsqrt.rsqrt_in_pivot

# The k and y writes are the only writes of their arrays, and each is enabled exactly
# by its flag. The enables are reduced to gates on a copy, which is then dropped.
design -save unmapped
opt_clean
select -set kport t:$memwr* r:MEMID=*chol_k_q %i
select -set yport t:$memwr* r:MEMID=*chol_y_q %i
select -assert-count 1 @kport
select -assert-count 1 @yport
select -assert-count 2 @kport @yport %u %x:+[EN] %ci1 t:$mux %i
simplemap @kport @yport %u %x:+[EN] %ci1 t:$mux %i
opt_expr -mux_bool
opt_clean
select -assert-any @kport %x:+[EN] w:* %i
select -assert-none @kport %x:+[EN] w:* %i w:probe_k_write w:u_chol.chol_rs_valid_s0 w:u_chol.u_rsqrt.rsqrt_in_valid %u %u %d
select -assert-any @yport %x:+[EN] w:* %i
select -assert-none @yport %x:+[EN] w:* %i w:u_chol.u_rsqrt.rsqrt_valid_s5 w:u_chol.chol_rs_valid_s5 w:u_chol.u_rsqrt.rsqrt_valid %u %u %d
design -load unmapped

memory
opt_clean

select -set cut w:u_chol.chol_cu_valid_s2 w:u_chol.chol_cu_kind_s2 w:u_chol.chol_cu_dst_s2 w:u_chol.chol_cu_ddst_s3 w:u_chol.chol_cu_dterm_s3 w:u_chol.chol_load_value_q w:u_chol.chol_place_q w:u_chol.chol_floor_q w:u_chol.sched_rsqrt_valid w:u_chol.sched_rsqrt_row w:u_chol.sched_done %u %u %u %u %u %u %u %u %u %u
select -assert-count 11 @cut

# Fan-out of the mutated register with the compared values cut. It must reach neither
# a stored result nor the floor flag nor a cut net nor any output but the compared ones.
select -set stored w:u_chol.chol_k_q* w:u_chol.chol_y_q* w:u_chol.chol_floor w:chol_floor %u %u %u %ci1 t:*dff* %i
select -assert-count 9 @stored
select -set kstore w:u_chol.chol_k_q* %ci1 t:$dff %i
select -assert-count 4 @kstore
select -set xstage w:u_chol.u_rsqrt.rsqrt_x_s1 %ci1 t:$dff %i
select -assert-count 1 @xstage
select -set floorstore w:u_chol.chol_floor %ci1 t:$adff %i
select -assert-count 1 @floorstore
select -set compared w:u_chol.chol_rs_k_s0 w:u_chol.chol_rs_floored w:u_chol.u_rsqrt.rsqrt_x_s1 %u %u
select -assert-count 3 @compared
design -save full
expose -cut @compared
select -set reach w:u_chol.chol_cu_dvalid_s3 %co*
select -assert-any @reach w:u_chol.chol_diag_q* %i
select -assert-none @reach @stored %i
select -assert-none @reach @cut %i
select -assert-none @reach o:* %i @compared o:seen_* %u %d

# The k value feeds only the k write and the first stage of y, and the floor flag only
# its register. The cut leaves their readers on the new inputs named with .i.
select -set kreach w:u_chol.chol_rs_k_s0.i %co*:-$dff,$adff
select -assert-count 5 @kreach %co1 t:$dff t:$adff %u %i
select -assert-none @kreach %co1 t:$dff t:$adff %u %i @kstore @xstage %u %d
select -assert-none @kreach o:* %i @compared o:seen_k %u %d
select -set floorreach w:u_chol.chol_rs_floored.i %co*:-$dff,$adff
select -assert-none @floorreach %co1 t:$dff t:$adff %u %i @floorstore %d
select -assert-count 1 @floorreach %co1 t:$dff t:$adff %u %i
select -assert-none @floorreach o:* %i @compared o:seen_k %u %d
design -load full

# First stage of y from the pivot and the floor alone, and its flag from the flag of
# the pivot read. The cut leaves the readers of the pivot on an input named with .i.
select -set flooring w:u_chol.chol_floor_q %ci1 t:$dff %i %x:+[Q] t:* %d
design -save full
expose -cut w:u_chol.u_rsqrt.rsqrt_in_pivot
select -set xin @xstage %x:+[D] @xstage %d %ci*:-$dff,$adff
select -assert-any @xin w:u_chol.u_rsqrt.rsqrt_in_pivot.i %i
select -assert-none @xin t:$dff t:$adff %u %x:+[Q] t:* %d %i @flooring %d
select -assert-none @xin i:* %i w:u_chol.u_rsqrt.rsqrt_in_pivot.i %d
design -load full
select -set v1cell w:u_chol.u_rsqrt.rsqrt_valid_s1 %ci1 t:$adff %i r:ARST_VALUE=1'0 %i
select -assert-count 1 @v1cell
select -assert-any @v1cell %x:+[D] w:* %i
select -assert-none @v1cell %x:+[D] w:* %i w:probe_k_write w:u_chol.chol_rs_valid_s0 w:u_chol.u_rsqrt.rsqrt_in_valid %u %u %d

# y pipeline from the first stage to the y write
select -set regq t:$dff t:$adff %u %x:+[Q] t:* %d
select -set s1 w:u_chol.u_rsqrt.rsqrt_x_s1
select -set s2 w:u_chol.u_rsqrt.rsqrt_x_s2 w:u_chol.u_rsqrt.rsqrt_seed_s2 w:u_chol.u_rsqrt.rsqrt_square_s2 %u %u
select -set s3 w:u_chol.u_rsqrt.rsqrt_product_s3 w:u_chol.u_rsqrt.rsqrt_seed_s3 %u
select -set s4 w:u_chol.u_rsqrt.rsqrt_corr_s4 w:u_chol.u_rsqrt.rsqrt_seed_s4 %u
select -set s5 w:u_chol.u_rsqrt.rsqrt_yraw_s5
select -assert-count 3 @s2 %ci1 t:$dff %i
select -assert-count 2 @s3 %ci1 t:$dff %i
select -assert-count 2 @s4 %ci1 t:$dff %i
select -assert-count 1 @s5 %ci1 t:$dff %i
select -set s2in @s2 %ci1 t:$dff %i %x:+[D] @s2 %ci1 t:$dff %i %d %ci*:-$dff,$adff
select -set s3in @s3 %ci1 t:$dff %i %x:+[D] @s3 %ci1 t:$dff %i %d %ci*:-$dff,$adff
select -set s4in @s4 %ci1 t:$dff %i %x:+[D] @s4 %ci1 t:$dff %i %d %ci*:-$dff,$adff
select -set s5in @s5 %ci1 t:$dff %i %x:+[D] @s5 %ci1 t:$dff %i %d %ci*:-$dff,$adff
select -set yin w:u_chol.chol_rs_y_s5 %ci*:-$dff,$adff
select -assert-any @s2in @s1 %i
select -assert-none @s2in @regq %i @s1 %d
select -assert-none @s3in @regq %i @s2 %d
select -assert-none @s4in @regq %i @s3 %d
select -assert-none @s5in @regq %i @s4 %d
select -assert-none @yin @regq %i @s5 %d
select -assert-none @s2in @s3in @s4in @s5in @yin %u %u %u %u i:* %i
select -set s1out @s1 %co*:-$dff,$adff %co1 t:$dff t:$adff %u %i
select -set s2out @s2 %co*:-$dff,$adff %co1 t:$dff t:$adff %u %i
select -set s3out @s3 %co*:-$dff,$adff %co1 t:$dff t:$adff %u %i
select -set s4out @s4 %co*:-$dff,$adff %co1 t:$dff t:$adff %u %i
select -set s5out @s5 %co*:-$dff,$adff %co1 t:$dff t:$adff %u %i
select -assert-none @s1out @s2 %ci1 t:$dff %i %d
select -assert-none @s2out @s3 %ci1 t:$dff %i %d
select -assert-none @s3out @s4 %ci1 t:$dff %i %d
select -assert-none @s4out @s5 %ci1 t:$dff %i %d
select -assert-none @s5out w:u_chol.chol_y_q* %ci1 t:$dff %i %d
select -assert-none @s1 @s2 @s3 @s4 @s5 %u %u %u %u %co*:-$dff,$adff o:* %i

# valid flags alongside, each reset to 0 and loaded from the one before
select -set v1 w:u_chol.u_rsqrt.rsqrt_valid_s1
select -set v2 w:u_chol.u_rsqrt.rsqrt_valid_s2
select -set v3 w:u_chol.u_rsqrt.rsqrt_valid_s3
select -set v4 w:u_chol.u_rsqrt.rsqrt_valid_s4
select -set v5 w:u_chol.u_rsqrt.rsqrt_valid_s5
select -assert-count 4 @v2 @v3 @v4 @v5 %u %u %u %ci1 t:$adff %i r:ARST_VALUE=1'0 %i
select -set v2in @v2 %ci1 t:$adff %i %x:+[D] @v2 %ci1 t:$adff %i %d %ci*:-$dff,$adff
select -set v3in @v3 %ci1 t:$adff %i %x:+[D] @v3 %ci1 t:$adff %i %d %ci*:-$dff,$adff
select -set v4in @v4 %ci1 t:$adff %i %x:+[D] @v4 %ci1 t:$adff %i %d %ci*:-$dff,$adff
select -set v5in @v5 %ci1 t:$adff %i %x:+[D] @v5 %ci1 t:$adff %i %d %ci*:-$dff,$adff
select -assert-none @v2in @regq %i @v1 %d
select -assert-none @v3in @regq %i @v2 %d
select -assert-none @v4in @regq %i @v3 %d
select -assert-none @v5in @regq %i @v4 %d
select -assert-none @v2in @v3in @v4in @v5in %u %u %u i:* %i
select -assert-none @v2 %ci1 t:$adff %i %x:+[D] w:* %i @v1 %d
select -assert-none @v3 %ci1 t:$adff %i %x:+[D] w:* %i @v2 %d
select -assert-none @v4 %ci1 t:$adff %i %x:+[D] w:* %i @v3 %d
select -assert-none @v5 %ci1 t:$adff %i %x:+[D] w:* %i @v4 %d

# the y write takes its flag, row and value from the last stage
select -set ystore w:u_chol.chol_y_q* %ci1 t:$dff %i
select -assert-count 4 @ystore
select -set ywrite @ystore %x:+[D] @ystore %d %ci*:-$dff,$adff
select -assert-none @ywrite @regq %i w:u_chol.chol_y_q* @v5 @s5 w:u_chol.u_rsqrt.rsqrt_row_s5 %u %u %u %d
select -assert-none @ywrite i:* %i

# The checks above show that the mutated register reaches the rest of the unit only
# through the k value, the floor flag and the first stage of y. The floor flag is
# compared in every cycle and the k value with its write flag. The first stage of y
# is a function of the pivot and the floor a cycle earlier, when its flag was the
# flag of the pivot read, and a y write carries a function of the first stage four
# cycles earlier, when the flag was set there. So the y writes agree when the pivot
# reads agree, which is compared instead of y. The nets cut below lie outside the
# mutated register's fan-out, so they are computed alike in both designs. Each
# becomes a free input shared by the two, the schedule table, which drives only cut
# nets, is removed, and the unit's own outputs are no longer compared.
expose -input @cut
delete c:* t:$* %d
delete -output o:chol_*
opt_clean -purge
check -assert

# ports only, so every partition runs from the reset in the harness
[match slv_irc_chol_harness]
gold-nomatch start_rst_n,probe_*,chol_*,u_start.*,u_chol.*
gate-nomatch start_rst_n,probe_*,chol_*,u_start.*,u_chol.*

# Two-valued, so that a register without a reset starts at any value rather than at
# an x that the golden side would excuse.
[strategy sby]
use sby
xprop off
engine abc pdr
timeout 600
