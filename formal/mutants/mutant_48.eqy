[gold]
read_verilog -Irtl/include rtl/front/slv_irc_chol.v rtl/front/slv_irc_rsqrt.v rtl/front/slv_irc_seed.v formal/mutants/slv_mutant_harness.v formal/mutants/slv_irc_mutant_harness.v

[gate]
read_verilog -Imutant/include mutant/front/slv_irc_chol.v mutant/front/slv_irc_rsqrt.v mutant/front/slv_irc_seed.v formal/mutants/slv_mutant_harness.v formal/mutants/slv_irc_mutant_harness.v

# The schedule table is not read, so its instance stays a cell of unknown type.
[script]
hierarchy -top slv_irc_chol_harness
proc -norom
flatten

# reciprocal square root results as they are written into chol_k_q and chol_y_q, and
# the floor flag that chol_floor registers
connect -set probe_k_write u_chol.chol_rs_valid_s0
connect -set probe_k u_chol.chol_rs_k_s0
connect -set probe_floor u_chol.chol_rs_floored
connect -set probe_y_write u_chol.chol_rs_valid_s5
connect -set probe_y_row u_chol.chol_rs_row_s5
connect -set probe_y u_chol.chol_rs_y_s5
memory
opt_clean

select -set cut w:u_chol.chol_cu_valid_s2 w:u_chol.chol_cu_kind_s2 w:u_chol.chol_cu_dst_s2 w:u_chol.chol_cu_ddst_s3 w:u_chol.chol_cu_dterm_s3 w:u_chol.chol_load_value_q w:u_chol.chol_place_q w:u_chol.chol_floor_q w:u_chol.sched_rsqrt_valid w:u_chol.sched_rsqrt_row w:u_chol.sched_done %u %u %u %u %u %u %u %u %u %u
select -assert-count 11 @cut

# fan-out of the mutated register, up to the stored results and the floor flag
design -save full
select -set stored w:u_chol.chol_k_q* w:u_chol.chol_y_q* w:u_chol.chol_floor w:chol_floor %u %u %u %ci1 t:*dff* %i
select -assert-count 9 @stored
delete @stored
select -set reach w:u_chol.chol_cu_dvalid_s3 %co*
select -assert-any @reach w:u_chol.chol_diag_q* %i
select -assert-none @reach @cut %i
select -assert-none @reach o:* o:seen_* %d %i
design -load full

# The checks above show that the mutated register reaches the rest of the unit only
# through the writes of chol_k_q and chol_y_q and the floor flag, which the harness
# compares with their enables. The nets cut below lie outside that fan-out, so they
# are computed alike in both designs. Each becomes a free input shared by the two,
# the schedule table, which drives only cut nets, is removed, and the unit's own
# outputs are no longer compared.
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
