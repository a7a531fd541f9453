Synthesis
=========

Every unit and the whole detector are synthesized at the ASAP7 slow corner
against the 2.713 ns clock. The cells are the RVT standard cells of the SS
libraries (0.63 V, 100 °C), and the ``fakeram7_256x256`` and
``fakeregfile_128x64`` macros are timed through their own library models.
A unit is synthesized as its own top from ``rtl/slv_top.f``, with the same
constraints as the whole design, and the modules that it does not instantiate
are left out.

Constraints
-----------

``syn/constraints.sdc`` serves every top. It names only ``clk``, ``rst_n``,
the port lists and the stages of the reset synchronizer, so it applies
unchanged to a unit and to ``slv_top``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,713 ps (368.64 MHz)
   * - Clock uncertainty
     - 50 ps
   * - Input delay on every input but ``clk``, ``rst_n`` included
     - 814 ps maximum (0.30 of the period), 32 ps minimum
   * - Output delay on every output
     - 814 ps maximum, -35 ps minimum
   * - Output load
     - 2 fF
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - ``rst_n`` to the stages of ``u_sync_reset`` (``slv_top`` only)
     - false path

The port delays assume that the neighbouring logic launches and captures on
``clk`` with registers near its ports. A path from an input of a unit to one
of its outputs therefore has 0.40 of the period less the uncertainty, which
is about 1,035 ps. The minimum delays stand for the fastest neighbour at BC.
The minimum input delay is the smallest clock-to-output delay of the two
flops that synthesis uses (``DFFHQNx1_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R``) in the FF library of the kit, 32.2 ps at 5 ps of
clock slew and 0.72 fF. The minimum output delay is minus the largest hold
time of the same flops in that library, 34.6 ps rounded up to 35 ps, so that
each output meets the hold requirement of the register that receives it.

Each unit checks its own boundary, so a path from an input to an output must
take at least 53 ps inside the unit at both corners (35 ps plus the 50 ps of
uncertainty less the 32 ps of minimum input delay). A path that only passes
through a unit needs no such delay in fact, because the output check of the
unit that launches it already covers the register that receives it. The hold
buffers on such paths, the 512 bits of the received vector in
``slv_dispatch`` for example, are therefore conservative. No hold exception
is set on them, so that every unit's boundary is checked without credit from
its neighbour.

In ``slv_top``, ``rst_n`` only clears the two stages of the reset
synchronizer ``u_sync_reset``, whose release is retimed to ``clk``, and the
path from ``rst_n`` to those stages is a false path. No unit holds the
synchronizer, so the false path applies in ``slv_top`` alone. It is matched
by the register names of the stages (``u_sync_reset.sync_stage_q*``) and
would match nothing, with no message, if those names changed. No run depends
on it today, because ``slv_top`` is timed only by synthesis, which leaves
``rst_n`` untimed.

In a unit, ``rst_n`` is the synchronized reset on the asynchronous clear of
its control registers (``dsp_lane_start`` in the dispatcher, for example),
and it is timed as an input with the port delays above. Every unit layout
therefore checks recovery and removal at each clear pin (see Passing a
layout).

Synthesis leaves reset nets without buffers and does not time ``rst_n``
(Tools, section Synthesis). It does not time hold either, so the minimum delays
act only in the layout. The layout builds the reset tree inside each unit and
times it. The top-level tree from the synchronizer to the ``rst_n`` ports of
the units is not laid out, and the input delay of a unit's ``rst_n`` is its
budget: the synchronized reset must reach the port between 32 ps and 814 ps
after the clock edge.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - ``slv_top`` into ``$(BUILD)/synth``
   * - ``make synth-unit``
     - every unit, each into ``$(BUILD)/synth/<unit>``
   * - ``make synth-unit SYNTH_UNITS=slv_qr``
     - one unit
   * - ``make synth-unit SYNTH_GOAL=speed``
     - every unit built for speed, which gives the shortest period it reaches

Each run leaves the netlist, a one-line summary, the worst paths and the cell
counts in its folder. The files and the settings are listed in
``tools/README.rst``. An array over 4,096 bits in flops is refused, because
arrays of that size belong in the RAM wrappers.

Reading the figures
-------------------

Synthesis builds for the given clock and spends any spare time on smaller
cells, so a unit that meets 2.713 ns shows a slack of a few picoseconds
whatever margin its logic has. The slack in the tables is that of the
layout estimate, which counts the wires, the clock tree and the buffering and
sizing that placement adds. The netlist as written, timed with an ideal
clock and wires by fan-out alone, is given beside it as "before repair", and
is negative on the large units until placement sizes the cells and buffers
the wide nets.

The margin of a unit is shown by a second build with the speed goal, which
reports the shortest period that the same RTL reaches under the same
constraints. The difference between that period and 2,713 ps is the room
left for what the layout adds beyond the estimate.

Logic depth counts the cells from the launching register or input buffer to
the capturing pin, including the buffers that the estimate leaves to the
layout.

Results
-------

The figures below were measured at commit ``5dcadef`` with
``make synth-unit``, ``make synth-unit SYNTH_GOAL=speed`` and ``make synth``
with their default settings. ``slv_top`` was not built for speed.
Areas are cell areas in um² and include the macros: 16 ``fakeram7_256x256``
(44,030 um²) in the channel store and two ``fakeregfile_128x64`` (550 um²)
in the output unit.

.. list-table:: Size and setup slack at 2,713 ps, slow corner
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area
     - Slack, layout estimate (ps)
     - Slack before repair (ps)
     - Period for speed (ps)
   * - ``slv_host``
     - 22,512
     - 6,672
     - 3,654
     - +17
     - -208
     - not run
   * - ``slv_timing``
     - 3,941
     - 1,422
     - 675
     - +11
     - +1
     - 981
   * - ``slv_ingest``
     - 6,361
     - 1,510
     - 897
     - +40
     - +35
     - 1,208
   * - ``slv_chan_store``
     - 64,104
     - 8,466
     - 51,950
     - +6
     - -590
     - 1,607
   * - ``slv_dispatch``
     - 4,324
     - 2,074
     - 804
     - +44
     - +82
     - 1,493
   * - ``slv_qr``
     - 1,075,063
     - 16,044
     - 107,291
     - +49
     - -928
     - not run
   * - ``slv_kbest``
     - 469,677
     - 121,635
     - 68,893
     - +3
     - -491
     - not run
   * - ``slv_soft``
     - 66,080
     - 7,022
     - 8,183
     - +2
     - -348
     - not run
   * - ``slv_lane``
     - 773,949
     - 140,053
     - 104,257
     - +16
     - -795
     - not run
   * - ``slv_output``
     - 31,589
     - 8,206
     - 4,967
     - +39
     - +245
     - 914
   * - ``slv_irc``
     - 45,461
     - 5,577
     - 5,716
     - +0.7
     - -306
     - 1,445
   * - ``slv_irc_store``
     - 3,415
     - 549
     - 22,458
     - +103
     - -245
     - 847
   * - ``slv_stats_acc``
     - 10,323
     - 2,984
     - 2,382
     - +12
     - -60
     - not run
   * - ``slv_lane_quality``
     - 33,459
     - 8,269
     - 4,913
     - +8
     - -312
     - not run
   * - ``slv_top``
     - 5,237,104
     - 512,005
     - 674,007
     - +2.4
     - -992
     - not run

The ``slv_qr`` and ``slv_top`` rows are of the real-valued QR engine. The
``slv_qr`` row was measured with ``make synth SYNTH_TOP=slv_qr NPROC=2`` at
commit ``10a08ae``, in which the followers of each array are loops over
arrays indexed by the follower in one ``slv_qr_col``, each row of the
conversion units is a ``slv_qr_conv_row``, and the leader units count their
own pair cycles. Its latest path by the layout estimate (+49 ps) runs from
the control register ``qr_main_pair_q`` through the main array into a
follower of the tail array (41 cells). The engine misses the budget of
650,000 cells per lane by 65 %. The RTL of commit ``1f52826``, before these
changes, gave 1,087,680 cells and +33 ps in a run on the same day, with its
latest path from ``qr_main_idx_q`` into the main leader unit, which now
counts its own pair cycles. Alone, the follower array has 731,068 cells on
both, the conversion unit 47,228 against 47,140 and the leader unit 52,425
against 61,538 (``tools/logs/synth.txt``). At commit ``a3e9cae`` the engine had
1,045,163 cells, +59 ps on the path from ``qr_main_pair_q`` and -588 ps before
repair.
At commit ``88a075c``, which kept a copy of
the group role per follower, it had 1,096,181 cells and +2 ps, on the first
pair cycle of the main leader unit. It has not been built for speed on this
RTL. On the RTL with one module per follower, before the followers were
written as loops, the speed build (``make synth SYNTH_TOP=slv_qr
SYNTH_GOAL=speed``) reached 2,619 ps with 1,181,464 cells, limited by the main
leader unit's pair cycle in cycle 1 (``route_hit_q`` to ``lead_val_q``, 46
cells). The ``slv_lane`` row is of the former complex engine
(``slv_qr_sort``, ``slv_qr_order``, ``slv_cordic_pair`` and
``slv_cordic_dir``, now removed) and has not been measured again.

The ``slv_top`` row was measured with ``make synth NPROC=4`` at commit
``94bc625``, in 14 min 30 s and 17.0 GB of memory. ``make synth`` at commit
``162653f``, where the lane's context queue and vector feed form the unit
``slv_lane_ctx``, gave the same 5,237,104 cells, 512,005 registers and
+2.4 ps on the same path, in 15 min 14 s on eight threads. Its memory was
not recorded. This run has the
constraints in which the reset of a unit is timed at its inputs and the
minimum port delays come from the flops of the fast corner (see Constraints).
Its netlist is the one that the netlist test simulates (Verification, section
Netlist test). With three engines, the interference rejection and the bounded
commit hold, ``slv_top`` has 5,237,104 cells and meets the clock by the layout
estimate with 2.4 ps to spare. Its latest path runs in the QR engine of lane
1, from the control register ``qr_main_pair_q`` into a follower of the tail
array (``col_pair_q[1][3]``, 42 cells), and the next three register paths lie
in the QR engines of lanes 1 and 2 with 7 to 10 ps. No path of the commit hold
is among the latest paths. The hold from the channel store gates the commit of
the timing controller in the same cycle as the commit reaches the other units,
so only this flat estimate times that path from end to end. At commit
``9712677``, whose RTL differs only in the order check of the host tables and
which had the former constraints, ``slv_top`` had 5,314,377 cells and +4.4 ps
in 12 min 54 s and 16.9 GB, with its latest path from the lane start of the
dispatch into the QR engine's front end (``dsp_lane_start[2]`` to
``front_dot_q[440]``, 40 cells).

The rows of ``slv_kbest``, ``slv_soft`` and ``slv_lane`` were measured at
commit aba6642, with the third candidate lane (``make synth SYNTH_TOP=<unit>``).
The lane adds 40,153 cells to the K-best search, 3,031 to the soft-output unit
and 57,986 to the lane, against 429,524, 63,049 and 715,963 cells at the commit
before it (dd5f230). The lane's latest path (+16 ps) is in the QR engine, from
its control word into the working state. The latest path of ``slv_kbest`` (+3 ps)
still runs from the level-2 sorter tag into level 1's PE-II, outside the new
logic, and that of ``slv_soft`` (+2 ps) from the gain into the partial
products of the LLR scaling. Before repair the soft-output unit's worst path
grew from -249 to -348 ps, on the minima that now take slot 2. The row of
``slv_host`` was measured at commit afcfb3b, with the counter-hypotheses of
the last two levels and the count of dropped quality records. Its speed
build was not run. The other rows were not synthesized again after that
change.

The rows of ``slv_stats_acc`` and ``slv_lane_quality`` were measured at
commit ``baf4d0d``, the commit that adds the interference rejection, each with
``make synth SYNTH_TOP=<unit> NPROC=2``. They are sub-units of ``slv_stats``
and ``slv_lane`` and are listed because the statistics records now carry the
whitening exponent and the accumulator weights the squares of each tile.
Neither was built for speed.

The rows of ``slv_irc``, ``slv_chan_store`` and ``slv_timing`` were measured
at commit ``9712677``, whose RTL is that of ``f38bf01``. It holds the drain of
a dropped PRB, the scale window two bits wider than the accumulators, the
shared arithmetic of the factorization, the bounded commit hold and the
findings of its review: the due term formed in the timing controller, a
commit or retag that ends every claim of the covariance unit on the write
bank, and the hold taken off the channel TUSER path. The row of
``slv_irc_store`` was measured at commit ``aed6705``, and its RTL has not
changed since. Each unit was built with ``make synth SYNTH_TOP=<unit>`` and
again with ``SYNTH_GOAL=speed``.

The covariance unit meets the clock by the layout estimate with 0.7 ps to
spare and misses it by 306 ps before repair. Its latest path runs from the
load step of the factorization into a diagonal accumulator (``chol_diag_q``).
At commit ``aed6705``, whose covariance unit lacks only the output of the
drain slot, it had 46,463 cells and +81 ps, with its latest path in a complex
update of the factorization (``chol_cu_ar_s1`` to ``chol_cu_ri_s2``). A change
that does not touch these paths thus moves the estimate by 80 ps, so the
margin of the unit is better read from the speed build (1,445 ps) and from
the layout of the channel store that contains it, in which its paths from
register to register close with 206 ps at WC (``make pnr``). Built for speed,
the latest path runs from the beat counter of the drain (``irc_issue_q``) into
the first product stage of the column unit. At commit ``baf4d0d`` the unit had 45,646 cells and
+105 ps, and with the wider window and the packet's noise variance 45,951
cells and +26 ps.

The whitening store holds eight ``fakeram7_256x256`` macros (22,015 um²),
which are most of its area. Its bank roles and the retag now arrive at its
ports, so the latest path runs from the write PRB, which arrives at 0.30 of
the period, through the decode of the write, the clear and the retag into
the valid bits of a bank. Its slack by the estimate fell from 627 to 103 ps,
and 245 ps are missing before repair. The layout closes this path with
846 ps to spare (see Covariance unit and whitening store).

The channel store ``slv_chan_store`` contains the covariance unit, and its
latest path is a complex update of the factorization in that unit, with 6 ps
to spare. Built for speed it reaches 1,607 ps, limited by a path from the
channel TUSER to the clear enable of the whitening store (``s_ch_tuser[8]`` to
``cs_ws_clr_en``, 16 cells). At commit ``aed6705``, before the review findings
of the commit hold, it had 63,224 cells and +56 ps. With the wider scale
window and the packet's noise variance it had 61,455 cells, +4 ps and -496 ps
before repair, against 63,041 cells and +0.1 ps on the RTL before that
change.

The timing controller grew from 2,614 to 3,941 cells since commit
``5dcadef``, mostly with the deadline checks stamped to the cycle. Its
latest path runs from the symbol index of the ingest to the time stamp that
it selects (``ing_ts_sym[3]`` to ``tm_ts[3]``), which gets 0.40 of the period
from input to output. Built for speed it reaches 981 ps.

.. list-table:: Latest path of the layout estimate
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Depth
   * - ``slv_host``
     - ``host_word_q[5]``
     - ``s_apb_prdata[24]``
     - 15
   * - ``slv_timing``
     - ``ing_ts_sym[3]``
     - ``tm_ts[3]``
     - 7
   * - ``slv_ingest``
     - ``s_re_tuser[3]``
     - ``ing_issue``
     - 11
   * - ``slv_chan_store``
     - ``u_irc.u_chol.chol_cu_ai_s1[5]``
     - ``u_irc.u_chol.chol_cu_ii_s2[43]``
     - 43
   * - ``slv_dispatch``
     - ``ing_tile_desc[55]``
     - ``dsp_can_issue``
     - 16
   * - ``slv_qr``
     - ``qr_main_pair_q``
     - ``u_tail_cols.cols_pair_q[0][0]``
     - 41
   * - ``slv_kbest``
     - ``g_level[2].u_level.g_bank[0].u_sort.ps_tag_q[0][2]``
     - ``g_compl[1].u_compl.cp_ovf_s1[11]``
     - 35
   * - ``slv_soft``
     - ``kb_cand_path[95]``
     - ``soft_acc0_q[644]``
     - 30
   * - ``slv_lane``
     - ``u_qr.qr_ctrl_q[15]``
     - ``u_qr.qr_im_q[699]``
     - 46
   * - ``slv_output``
     - ``g_lane[1].u_lane.out_lane_rd_ptr_q[0]``
     - ``g_lane[1].u_lane.out_lane_slot_q[0][213]``
     - 22
   * - ``slv_irc``
     - ``u_chol.chol_load_step_q[1]``
     - ``u_chol.chol_diag_q[0][43]``
     - 46
   * - ``slv_irc_store``
     - ``ws_wr_prb[8]``
     - ``ws_valid_q[0][22]``
     - 8
   * - ``slv_stats_acc``
     - ``ac_u2_shift_q[1]``
     - ``ac_u3_data_q[44]``
     - 45
   * - ``slv_lane_quality``
     - ``lq_p4_vec_q[1]``
     - ``lq_sig_acc_q[279]``
     - 46
   * - ``slv_top``
     - ``g_lane[1].u_lane.u_qr.qr_main_pair_q``
     - ``g_lane[1].u_lane.u_qr.u_tail_cols.u_followers.col_pair_q[1][3]``
     - 42

Open timing misses
------------------

``slv_top`` meets 2.713 ns at the slow corner by the layout estimate with 2.4
ps to spare (``make synth NPROC=4`` at commit ``94bc625``). Its latest path,
the hand-over from the main array of the QR engine in lane 1 to its tail array
(see Results), lies inside ``slv_qr``, which ``make pnr`` lays out whole (see
Placement and routing). ``slv_top`` has not been built with a higher effort or
for speed, so its margin beyond the estimate is not known. No row of the table
of size and setup slack misses by the layout estimate.

The real-valued QR engine alone meets the clock by the layout estimate with
49 ps to spare, and its netlist before repair misses it by 928 ps (see
Results). Built for
speed on the RTL with one module per follower it reached 2,619 ps, only 94 ps
under the clock, on the leader pair cycle. Its pair cycles and the conversion
of the resolve cycle are the paths to check first after a change to the
rotation arithmetic (Sorted QR engine chapter, section Cycle timing). In the
former complex engine the rotation step was the latest path of ``slv_qr`` and
``slv_lane``, and the figures of ``slv_lane`` in the tables above still show
it (``qr_ctrl_q`` to ``qr_im_q``).

The QR engine ``slv_qr`` is laid out whole, at 1,061,757 cells after
synthesis, and misses setup and recovery at WC, so ``make pnr`` fails on it
(``make pnr PNR_UNITS=slv_qr`` at commit ``162653f``). Every net is routed
without a DRC violation, and hold, removal and the BC corner pass.

.. list-table:: Worst slack of the QR engine's layout at WC (ps)
   :header-rows: 1

   * - Group
     - Slack
     - Path
   * - input to register
     - -205
     - ``qr_in_valid`` to ``u_front.front_dot_q[531]``
   * - register to register
     - -112
     - ``u_front.front_phase_q[4]`` to ``u_front.front_dot_q[456]``
   * - recovery
     - -17
     - ``rst_n`` to the clear of ``u_main_cols.cols_part1_q[55]``
   * - register to output
     - +784
     - ``u_out.qr_out_r[100]`` to ``qr_out_r[100]``

The final report counts 4,378 ends that miss a maximum check at WC,
recovery pins included, and names only the worst of them. The misses come
from hold buffers rather than from the depth of the logic. The engine's die
is 486 um wide, and its clock tree takes 456 to 475 ps at WC, against 172 to
256 ps in the statistics unit. An input changes as early as
32 ps after the clock edge at the port, so every path from an input to a
register needs about 500 ps of buffers at WC to meet hold. In cycle 0 the
dot products of the front end take their operands straight from the ports,
selected by ``qr_in_valid``, so these buffers fall on cells that the paths
from ``front_dot_q``, ``front_phase_q`` and the other front-end registers
share, and several fall in series on the longest path. In the layout of the
same RTL at 55 % and 0.65 the worst path held 33 hold buffers (1,024 ps) and
the worst register path 21 (687 ps), and each would have met the clock by
more than 400 ps without them. ``rst_n`` carries its removal padding on its
trunk, ahead of a reset tree of up to 43 buffers, and every one of the
1,640 clear pins pays for both in recovery.

.. list-table:: Layouts of the QR engine (``make pnr PNR_UNITS=slv_qr``)
   :header-rows: 1

   * - Settings
     - WC setup
     - WC recovery
     - BC hold
     - Result
   * - those of every unit, 45 % and 0.55, at ``162653f``
     - -205
     - -17
     - +5
     - the settings of ``make pnr``
   * - core at 55 % and ``PLACE_DENSITY`` 0.65, at ``522c42b``
     - -374
     - -44
     - -1
     - fewer rows for the hold buffers, which moved other cells and cost
       setup
   * - the router's repair priced for speed over area, at ``28b3479``
     - none
     - none
     - none
     - stopped at 24.3 GB of memory in the repair after clock tree
       synthesis

The changes that would remove the misses are in the RTL, and none is built.
The products of cycle 0 would get multipliers and a register of their own,
fed only from the ports, so that the shared bank no longer sees the ports,
with one hold pad left on each input path. A register that releases the
reset of the arrays, the conversion units and the output unit one cycle
after ``rst_n`` would take ``rst_n`` off 1,500 of the clear pins, while the
control of the engine and the front end keeps ``rst_n`` so that a tile that
starts in the first cycle after the reset is still taken. Copies of
``front_phase_q`` per group of dot units would shorten the register paths.

The equivalence check of the engine gives no answer either. Started from
the reset and run on two threads, it reached the end of its budget of
3,600 s without finding a relation between the registers of the two
netlists, and left out its proof by the synthesis stages because they are
too large. Its memory peaked at about 18 GB. The routed netlist of the
engine is therefore not proved equal to its RTL, which is a third reason
that ``make pnr`` fails on this unit.

The K-best search ``slv_kbest`` is laid out whole at 776,737 cells and
passes at both corners, with +393 ps of setup slack at WC on a path from
``kb_in_valid`` into the constant registers of the root
(``u_root.u_const.kc_r_q[0][619]``) and +472 ps from register to register,
from the head slot of a level's sorter into the next residual
(``g_level[2].u_level.g_bank[0].u_sort.ps_tag_q[0][2]`` to
``lv_nxtb_q[7][23]``). Its clock tree has 540 to 548 ps of latency at WC, and
the repair adds 224,867 hold buffers.

The other eleven units of ``make pnr`` pass at both corners (see Layout
results).

Findings
--------

.. list-table::
   :header-rows: 1

   * - Unit
     - Finding
     - Effect
   * - ``slv_lane``
     - ``lane_feed_idx`` selected one of the three vectors held in
       ``lane_z_q`` but had two bits, so the value 3 read past the end.
     - Closed. The held vector is now selected by a case on
       ``lane_feed_vec_q`` in ``slv_lane_ctx`` (``rtl/lane/slv_lane_ctx.v``),
       whose default is vector 3, so no value reads past the end.
   * - ``slv_dispatch``
     - ``dsp_lane_ptr_q`` has two bits and indexes the three-entry
       ``dsp_lane_age_q`` in the issue rule (``rtl/front/slv_dispatch.v``).
     - The bound checker asserts that the pointer stays below 3, so a test
       that reaches 3 fails. Synthesis still reports the read, because it
       does not read the checkers.

Placement and routing
---------------------

Every block of ``slv_top`` is placed and routed whole by the stock
OpenROAD-flow-scripts flow on the ASAP7 platform, starting from the netlist of
synthesis, the blocks over 40,000 cells included. ``slv_lane`` contains only
the instances of its five units and the wires between them, so the lane is
laid out as those units: ``slv_qr``, ``slv_kbest``, ``slv_soft``,
``slv_lane_quality`` and ``slv_lane_ctx``, which holds the context queue and
the vector feed. The covariance unit ``slv_irc`` is laid out inside
``slv_chan_store``, which contains it. ``slv_top`` itself keeps the reset
synchronizer, the port-guard register ``top_port_en_q`` and the wires between
units, and no layout holds them (see Paths between units).

.. list-table:: Units of ``make pnr`` in the order of their runs
   :header-rows: 1

   * - Units
     - Part of
     - Run
   * - ``slv_qr``, ``slv_kbest``
     - lane
     - one at a time, each on ``NPROC`` cores
   * - ``slv_soft``, ``slv_lane_quality``, ``slv_lane_ctx``
     - lane
     - side by side, ``NPROC`` / ``NUM_CORES`` units at a time, each on
       ``NUM_CORES`` cores
   * - ``slv_host``, ``slv_timing``, ``slv_ingest``, ``slv_chan_store``,
       ``slv_irc_store``, ``slv_dispatch``, ``slv_stats``, ``slv_output``
     - ``slv_top``
     - side by side with the three above

The equivalence check of a unit takes at most two threads whatever its core
count, because of its memory on the largest units. ``syn/check_layout.py``
checks every unit once the last one ends (see Passing a layout).

All units share ``syn/config.mk``, with the unit as ``DESIGN_NAME``, and
``syn/constraints.sdc`` as it stands. The layout is timed at two corners, WC
with the SS libraries and BC with the FF libraries, with propagated clocks
and the parasitics extracted from the routed layout. Synthesis for layout
keeps every register in its own polarity and keeps its inner stages for the
equivalence check, and is otherwise the same as ``make synth``, which leaves
``rst_n`` untimed (see Constraints).

.. list-table:: Settings of ``syn/config.mk``
   :header-rows: 1

   * - Setting
     - Value
   * - Platform
     - a copy of the ASAP7 platform made for each run by
       ``syn/make_platform.py``, with the register-file abstract corrected
   * - Corners
     - ``WC`` and ``BC``, the macros' own libraries at both
   * - ``CORE_UTILIZATION``
     - 45 %, 55 % for ``slv_qr``, 25 % for ``slv_dispatch``
   * - ``PLACE_DENSITY``
     - 0.55, 0.65 for ``slv_qr``
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``PLACE_PINS_ARGS``
     - pins on every track
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps for ``slv_chan_store`` and ``slv_stats``, none for the other
       units
   * - ``POST_CTS_TCL``
     - ``syn/hold_repair.tcl``
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout_report.tcl``

``slv_dispatch`` and ``slv_ingest`` have about 2,500 port bits, which is more
than every second track of their die edge holds, so pins are placed on every
track. The QR engine has about a million cells and is placed on a smaller
core and denser than the other units, to keep its clock tree and the wires of
its front end and of the follower pair cycle short. The stock hold repair
stops after adding a fifth of the instance count in buffers, which leaves
thousands of hold violations at BC. The hook after clock tree synthesis
therefore repeats the repair before routing, in passes that each add at most
one buffer per instance, up to three passes. ``slv_dispatch`` needs more hold
buffers than it has cells, and its core at 25 % leaves room for them. The
hold margin of ``slv_chan_store`` and ``slv_stats`` covers the hold slack
that detailed routing takes after the last repair (see Layout results).

Every port has its own minimum and maximum delay (see Constraints), so hold
at the unit's edge is checked against the earliest arrival that a
neighbouring register can give, and setup against the latest. The only
timing exception is the false path into the reset synchronizer, which no unit
holds.

Register-file abstract
~~~~~~~~~~~~~~~~~~~~~~

The ``fakeregfile_128x64`` abstract of the platform leaves the first 0.1 um
of the macro open on M4, where its signal pins lie. Its M4 power pins start
24 nm beyond the pin column. The router therefore landed a via from M5 on
243 of the 420 pins of the two macros, and the M4 enclosure of each such via
reached to within 20 nm of the end of a power pin. Every one of the 628 violations of the first layout of
``slv_output`` lay in that gap, on M4 at the pin edge of the two macros, and
all of them were between a signal net and ``VDD`` or ``VSS``. The power pins
are 96 nm wide, so the rules for wide metal apply to them and ask for 72 nm.
A larger halo or another macro placement cannot change a spacing inside the
abstract.

The abstracts of the ``fakeram7`` macros of the same platform cover the
whole macro on M4, and the channel store routes without a violation next to
them. ``syn/make_platform.py`` copies the platform into the unit's build
folder for every run and extends the M4 obstruction of the register file to
the full macro in the same way. The router then reaches each pin along its
own track from outside the macro, and the layout of ``slv_output`` has no
via left on the pin column. The copy is made at run time and is not kept in the repository. The
copy fails the run if the abstract does not have exactly one M4 obstruction
to extend.

Paths between units
~~~~~~~~~~~~~~~~~~~

A unit holds every path that starts and ends inside it, so the pair cycles
of the QR engine, the levels of the K-best search, the dividers of the
statistics unit and the factorization of the covariance unit are each timed
whole in one layout. A path that crosses the ports of a unit is timed in that
unit only up to its ports, against the port delays of
``syn/constraints.sdc``. No layout holds these paths whole:

- the reset tree from the synchronizer in ``slv_top`` to the ``rst_n`` ports
  of the units, which each unit times as an input that arrives 32 to 814 ps
  after the clock edge
- the wires between units at the top level
- the path from the outputs of the QR engine through ``slv_lane_ctx`` into
  the K-best search, which ``slv_qr``, ``slv_lane_ctx`` and ``slv_kbest``
  each time only against their own port budgets

The part of the last path in ``slv_lane_ctx`` runs from input to output and
is the worst setup path of that unit at WC (``qr_out_valid`` to
``kb_in_z[64]``, +589 ps). The port delays are therefore the budget that a layout of the lane or of
``slv_top`` would have to meet (see Constraints).

Covariance unit and whitening store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The covariance unit ``slv_irc`` is laid out inside the channel store, so the
layout of ``slv_chan_store`` holds all of its paths, and its sub-units
``slv_irc_chol``, ``slv_irc_rsqrt`` and ``slv_irc_wcol`` are not laid out
alone. The unit's inputs come after the admission logic of the channel store.
The worst setup slack at WC of ``slv_chan_store`` (+81 ps) is on a path from
the channel TUSER through the hold buffers at the input and the covariance
unit to the clear enable of the whitening store (``s_ch_tuser[12]`` to
``cs_ws_clr_en``). Its worst path from register to register runs from the
beat counter of the drain into the column unit of the covariance unit
(``u_irc.irc_issue_q[1]`` to
``u_irc.u_wcol.g_row[3].g_elem[2].wcol_rr_s1[29]``, +206 ps).

The channel store repairs hold with a margin of 10 ps. Detailed routing
takes about 6 ps of hold slack after the last repair, and without the margin
a path between two registers of the column unit misses hold at BC by 5.7 ps.
With it the hold slack at BC is 4.6 ps, on the path from the write data
register ``cs_wr_data_s1[14]`` to the data pin ``wd_in[14]`` of the macro
``g_macro[15].u_ram.g_macro.u_macro``. The macro asks for 50 ps of hold time
on top of the clock uncertainty, so its data pins need the longest delay for
hold in the unit. The repair after clock tree synthesis needs the hook of
``syn/hold_repair.tcl`` for 4,188 of its endpoints.

The whitening store ``slv_irc_store`` holds a 266-bit entry per PRB in two
banks, each split by PRB into two halves of 256 entries and each entry into
two macro columns, which gives eight ``fakeram7_256x256`` macros. The upper
column holds only the top 10 bits of an entry. The valid bits of both banks
(546) are flops. The store has little logic, and its worst setup slack at WC
is +846 ps, on the write of the valid bits, the latest path of its synthesis
estimate (``ws_wr_prb[7]`` to ``ws_valid_q[0][14]``).

Passing a layout
~~~~~~~~~~~~~~~~

A unit passes when every signal net is routed, the router reports no DRC
violation, and the worst setup, hold, recovery and removal slack are not
negative at WC or at BC. An asynchronous set or clear pin that a tie cell or
a supply net drives is never timed and is counted apart. Every other
asynchronous pin must have a recovery path and a removal path at both
corners, so that an exception that hides the reset timing of any one of
them fails the unit. ``syn/check_layout.py`` reads these figures from the
reports of the flow and prints one line for each unit. A missing report, a
missing or repeated figure and a line that it cannot read each fail the
unit. The routed netlist must also be proved equal to the RTL, and only a
completed proof passes. The proof matches registers by their function rather
than by name and lets the RTL start in any state that serves, so it covers
the buffers, resizing and rebuilt logic of the layout. The QR engine is the
exception: its proof starts with ``rst_n`` held low for one cycle, because a
proof without the reset gave no answer on an earlier layout of the engine
(``tools/README.rst``). On the layout of ``162653f`` the proof from the
reset gave no answer as well (see Open timing misses). A completed proof
from the reset would claim equality only from the reset on, which is the
state every use of the engine starts from.

The hook ``syn/layout_report.tcl`` writes ``6_layout_check.rpt``:

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``corner C setup S hold H``
     - worst setup and hold slack at corner C
   * - ``nets N unrouted U``
     - signal nets with two or more pins, and those without wires
   * - ``asynchronous pins A tied T driven D``
     - asynchronous pins of all registers, those driven by a tie cell or a
       supply net, and the rest
   * - ``corner C recovery timed R worst S removal timed M worst S``
     - driven pins with a recovery path and with a removal path at corner C,
       and the worst slack of each (``none`` where no pin is timed)

A pin counts as tied only by its own driver, and not by constants that
timing propagates through logic, so that a case analysis on ``rst_n`` shows
as pins without timing rather than as tied pins. Each check at each corner
is one query that returns one path for every pin that has one.

A false path from ``rst_n`` to four of the five driven asynchronous pins of
the divider ``slv_stats_div``, laid out alone at commit ``2e3fd06``, fails the
check (recovery and removal timed at 1 of 5 pins at both corners), although
the worst recovery and removal slack stay at +1,747 ps and +60 ps at WC. A case analysis that holds ``rst_n`` high fails
``slv_timing`` in the same way (0 of 526). Each was added to the constraints
of a copy of the routed flow.

.. code-block:: sh

   make pnr BUILD=/work/build NUM_CORES=2
   make pnr PNR_UNITS=slv_timing BUILD=/work/build

Each unit is laid out in ``$(BUILD)/pnr/<unit>``. The variables and the files
of a run are listed in ``tools/README.rst``.

Layout results
~~~~~~~~~~~~~~

The eleven units other than ``slv_qr`` and ``slv_kbest`` were laid out at
commit ``522c42b`` in one call:

.. code-block:: sh

   make pnr BUILD=/work/build/final NUM_CORES=2 NPROC=2 \
     PNR_UNITS="slv_chan_store slv_stats slv_soft slv_host slv_output slv_ingest \
     slv_lane_quality slv_lane_ctx slv_irc_store slv_dispatch slv_timing"

With ``NPROC`` equal to ``NUM_CORES`` one unit ran at a time, on two cores.
The run times of the units add up to 2,525 s. No step of the layout flow
took more than 1.9 GB of memory, the most being the detailed routing of
``slv_chan_store``.

``slv_kbest`` and ``slv_qr`` were laid out at commit ``162653f``, one at a
time, with ``make pnr PNR_UNITS=slv_kbest NPROC=6`` and ``make pnr
PNR_UNITS=slv_qr NPROC=5``, in the same ``BUILD``. The layout flow took at
most 8.5 GB for the search and 15.4 GB for the engine. The first
equivalence job of the engine named the reset without a cycle count and was
refused before the search. It was run again by hand in the same folder with
``reset_cycles: 1`` added, the job that ``make pnr`` now writes, so the
unit's ``run.txt`` still records the refusal.

Cells and area are those of the routed layout, with the hold buffers and tap
cells and without the fill. Utilization is that area over the core area.
Hold buffers are the ``hold`` instances left in the routed netlist. Slacks
are in ps.

.. list-table:: Size after routing
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after routing
     - Hold buffers
     - Area (um²)
     - Utilization
   * - ``slv_qr``
     - 1,061,757
     - 1,349,877
     - 72,570
     - 136,565
     - 58 %
   * - ``slv_kbest``
     - 489,824
     - 776,737
     - 224,867
     - 92,710
     - 60 %
   * - ``slv_host``
     - 25,495
     - 47,110
     - 15,618
     - 5,727
     - 65 %
   * - ``slv_chan_store``
     - 60,375
     - 110,501
     - 28,012
     - 55,863
     - 48 %
   * - ``slv_output``
     - 40,105
     - 85,723
     - 38,769
     - 10,013
     - 73 %
   * - ``slv_stats``
     - 58,452
     - 123,253
     - 55,259
     - 15,362
     - 72 %
   * - ``slv_ingest``
     - 24,762
     - 42,551
     - 12,126
     - 4,953
     - 65 %
   * - ``slv_soft``
     - 69,246
     - 92,784
     - 13,925
     - 10,171
     - 55 %
   * - ``slv_lane_quality``
     - 35,506
     - 69,332
     - 28,268
     - 7,885
     - 71 %
   * - ``slv_lane_ctx``
     - 3,737
     - 9,826
     - 4,675
     - 1,018
     - 86 %
   * - ``slv_irc_store``
     - 3,407
     - 17,172
     - 4,815
     - 23,581
     - 47 %
   * - ``slv_dispatch``
     - 3,948
     - 12,578
     - 7,145
     - 1,241
     - 57 %
   * - ``slv_timing``
     - 3,996
     - 8,168
     - 3,244
     - 998
     - 67 %

The repairs of ``slv_chan_store``, ``slv_host`` and ``slv_soft`` report
28,699, 15,641 and 14,051 inserted hold buffers, more than their routed
netlists keep. In the other units the two counts are equal.

.. list-table:: Worst slack, routing and equivalence
   :header-rows: 1

   * - Unit
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Routed nets
     - DRC
     - Equivalence
     - Run time (s)
     - Commit
     - Target
   * - ``slv_qr``
     - **-205**
     - +62
     - +912
     - +5
     - 1,452,525
     - 0
     - **no answer**
     - 8,255
     - ``162653f``
     - ``make pnr``
   * - ``slv_kbest``
     - +393
     - +40
     - +1,202
     - +3
     - 791,456
     - 0
     - equivalent
     - 2,344
     - ``162653f``
     - ``make pnr``
   * - ``slv_host``
     - +165
     - +66
     - +640
     - +2
     - 46,421
     - 0
     - equivalent
     - 183
     - ``522c42b``
     - ``make pnr``
   * - ``slv_chan_store``
     - +81
     - +51
     - +589
     - +5
     - 106,941
     - 0
     - equivalent
     - 582
     - ``522c42b``
     - ``make pnr``
   * - ``slv_output``
     - +372
     - +27
     - +787
     - +5
     - 85,220
     - 0
     - equivalent
     - 218
     - ``522c42b``
     - ``make pnr``
   * - ``slv_stats``
     - +43
     - +72
     - +619
     - +8
     - 123,845
     - 0
     - equivalent
     - 556
     - ``522c42b``
     - ``make pnr``
   * - ``slv_ingest``
     - +126
     - +68
     - +602
     - +4
     - 48,141
     - 0
     - equivalent
     - 144
     - ``522c42b``
     - ``make pnr``
   * - ``slv_soft``
     - +346
     - +64
     - +1,142
     - +5
     - 98,579
     - 0
     - equivalent
     - 343
     - ``522c42b``
     - ``make pnr``
   * - ``slv_lane_quality``
     - +266
     - +61
     - +1,270
     - +4
     - 72,568
     - 0
     - equivalent
     - 163
     - ``522c42b``
     - ``make pnr``
   * - ``slv_lane_ctx``
     - +589
     - +71
     - +815
     - +8
     - 10,173
     - 0
     - equivalent
     - 74
     - ``522c42b``
     - ``make pnr``
   * - ``slv_irc_store``
     - +846
     - +75
     - +1,379
     - +5
     - 11,950
     - 0
     - equivalent
     - 108
     - ``522c42b``
     - ``make pnr``
   * - ``slv_dispatch``
     - +194
     - +52
     - +635
     - +0.3
     - 13,390
     - 0
     - equivalent
     - 77
     - ``522c42b``
     - ``make pnr``
   * - ``slv_timing``
     - +635
     - +69
     - +842
     - +7
     - 7,893
     - 0
     - equivalent
     - 77
     - ``522c42b``
     - ``make pnr``

The run time is that of synthesis, the layout and the equivalence check of
the unit, as its ``run.txt`` records them. All eleven units pass. Every unit
is routed without a DRC violation and is equivalent to its RTL.

``slv_dispatch`` passes the 512 bits of the received vectors from
``ing_tile_y`` to ``dsp_lane_y`` without a register, and registers the 512
bits of the channel from ``cs_h``. Each such bit needs 50 ps or more of
buffers at BC (see Constraints), and the unit takes 7,145 hold buffers
against 3,948 cells after synthesis. A core at 45 % of the synthesized area
is full before the repair ends, so the core of this unit is sized at 25 %.
Its worst hold path at BC is one of the vector bits (``ing_tile_y[432]`` to
``dsp_lane_y[432]``, +0.3 ps).

The statistics unit contains the accumulator, whose short register paths
lose hold slack in detailed routing after the last repair, as in the channel
store, so the unit is repaired with the hold margin of 10 ps. Its worst hold
path at BC runs from ``u_acc.ac_u2_base_q[95]`` back to its own data pin
(+7.7 ps). The unit has not been laid out without the margin. Its worst setup
slack at WC, +42.8 ps, is the smallest of the eleven units, on a path of the
accumulator from ``u_acc.ac_u1_sig0_q[0]`` to ``u_acc.ac_u2_sig_q[39]``.

.. list-table:: Asynchronous pins and their worst recovery and removal slack (ps)
   :header-rows: 1

   * - Unit
     - Driven pins
     - Tied pins
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
   * - ``slv_qr``
     - 1,640
     - 1,640
     - **-17**
     - +445
     - +1,017
     - +149
   * - ``slv_kbest``
     - 853
     - 853
     - +548
     - +441
     - +1,244
     - +173
   * - ``slv_host``
     - 4,870
     - 4,870
     - +1,326
     - +145
     - +1,602
     - +43
   * - ``slv_chan_store``
     - 1,763
     - 1,763
     - +1,191
     - +266
     - +1,540
     - +101
   * - ``slv_output``
     - 132
     - 132
     - +1,067
     - +130
     - +1,473
     - +47
   * - ``slv_stats``
     - 1,547
     - 1,547
     - +1,292
     - +190
     - +1,588
     - +65
   * - ``slv_ingest``
     - 743
     - 743
     - +1,271
     - +125
     - +1,575
     - +38
   * - ``slv_soft``
     - 426
     - 426
     - +1,459
     - +221
     - +1,673
     - +83
   * - ``slv_lane_quality``
     - 29
     - 29
     - +1,398
     - +107
     - +1,632
     - +27
   * - ``slv_lane_ctx``
     - 21
     - 21
     - +1,690
     - +97
     - +1,778
     - +34
   * - ``slv_irc_store``
     - 547
     - 547
     - +1,114
     - +192
     - +1,494
     - +85
   * - ``slv_dispatch``
     - 46
     - 46
     - +1,526
     - +109
     - +1,705
     - +33
   * - ``slv_timing``
     - 526
     - 526
     - +1,402
     - +89
     - +1,640
     - +25

The figures come from ``6_layout_check.rpt`` of each unit, and every driven
pin has a recovery and a removal path at both corners. Each register with an
asynchronous clear is a ``DFFASRHQNx1_ASAP7_75t_R``, whose unused set or
clear pin a tie cell holds high, so half of the asynchronous pins are tied.
The worst removal path of ``slv_timing`` at BC (+24.8 ps) runs from ``rst_n``
through the hold buffers that the repair put at the port and the unit's reset
tree to the set pin of ``tm_sym_next_q[2]``. It is also the first path of the
minimum-delay report in ``6_finish.rpt``.

The cell count after routing is 1.3 to 5.0 times that of synthesis, and most
of the difference is hold buffers. Nearly every short path needs one,
because ``syn/constraints.sdc`` applies the 50 ps clock uncertainty to hold as
well as to setup and a register's clock-to-output delay at BC is about 35 ps.
The ports add more. An input reaches a register at the end of the unit's
clock tree only 32 ps after the clock edge, and a path from an input to an
output needs 53 ps (see Constraints). Units with wide inputs into registers
or macros take the most (``slv_irc_store`` 8.8 and ``slv_dispatch`` 6.1 hold
buffers for every register), and ``slv_soft`` the fewest (2.0). A buffer is
about twice as slow at WC as at BC, so the hold buffers at the ports also take
setup slack from paths that start at an input, as in the channel store (see
Covariance unit and whitening store).

Not run
-------

``slv_top`` has not been laid out, and the lane has not been laid out as one
block (see Placement and routing). The synthesis figures of ``slv_top`` and
``slv_lane`` are estimates of synthesis alone.

The modules below the units of ``make pnr`` are not laid out by it and were
not laid out again after every block was laid out whole. Such a module can
still be laid out alone by naming it in ``PNR_UNITS``.

The RTL of the eleven units laid out at ``522c42b`` and of ``slv_kbest`` and
``slv_qr`` did not change after their runs. After ``162653f`` only the
equivalence job of the QR engine changed, which now holds the reset for one
cycle (see Layout results).

The netlist of ``slv_top`` is simulated at gate level without timing only
(Verification, section Netlist test).
