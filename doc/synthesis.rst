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
``94bc625``, in 14 min 30 s and 17.0 GB of memory. This run has the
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
``slv_host`` and the ``slv_stats`` figure of the layout table below were
measured at commit afcfb3b, with the counter-hypotheses of
the last two levels and the count of dropped quality records. Their speed
builds were not run. The other rows were not synthesized again after that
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
its layout, whose paths from register to register close with 278 ps at WC
(``make pnr``). Built for speed, the latest path runs
from the beat counter of the drain (``irc_issue_q``) into the first product
stage of the column unit. At commit ``baf4d0d`` the unit had 45,646 cells and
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
(see Results), is held whole by no laid-out sub-unit (see Not run), so the
estimate is its only figure. ``slv_top`` has not been built with a higher
effort or for speed, so its margin beyond the estimate is not known. No row of
the table of size and setup slack misses by the layout estimate.

The real-valued QR engine alone meets the clock by the layout estimate with
2 ps to spare, and its netlist before repair misses it by 640 ps. Built for
speed on the RTL with one module per follower it reached 2,619 ps, only 94 ps
under the clock, on the leader pair cycle. Its pair cycles and the conversion
of the resolve cycle are the paths to check first after a change to the
rotation arithmetic (Sorted QR engine chapter, section Cycle timing). In the
former complex engine the rotation step was the latest path of ``slv_qr`` and
``slv_lane``, and the figures of ``slv_lane`` in the tables above still show
it (``qr_ctrl_q`` to ``qr_im_q``).

The leader unit ``slv_qr_lead`` took its first-cycle flag and its pair index
from the control of ``slv_qr``, and its layout missed setup at WC by 63 ps on
the path from ``lead_first`` through the first micro-step to ``lead_t``, with
0.30 of the period at each port. The pair cycles of a step follow its load or
resolve back to back, so the unit now registers the load and shifts a one-hot
pair index itself (commit ``0ce16c9``), and ``lead_first`` only gates the flip
output. Its layout then closes at both corners (see Units above 40,000
cells).

The conversion of one row, ``slv_qr_conv_row``, misses setup at WC by
1,002 ps in its layout, so ``make pnr`` fails on it (see Units above 40,000
cells). The other units pass (see Layout results).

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

Every unit under 40,000 cells is placed and routed whole by the stock
OpenROAD-flow-scripts flow on the ASAP7 platform, starting from the netlist of
synthesis. A larger unit is laid out by its own sub-units, each under that
size, as described below. All units share ``syn/config.mk``, with the unit as
``DESIGN_NAME``, and ``syn/constraints.sdc`` as it stands. The
layout is timed at two corners, WC with the SS libraries and BC with the FF
libraries, with propagated clocks and the parasitics extracted from the
routed layout. Synthesis for layout keeps every register in its own polarity
and keeps its inner stages for the equivalence check, and is otherwise the
same as ``make synth``, which leaves ``rst_n`` untimed (see Constraints).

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
     - 45 %, 28 % for ``slv_qr_out`` and ``slv_qr_conv_row``, 25 % for
       ``slv_dispatch``
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``PLACE_PINS_ARGS``
     - pins on every track
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps for ``slv_chan_store`` and ``slv_stats_acc``, none for the
       other units
   * - ``POST_CTS_TCL``
     - ``syn/hold_repair.tcl``
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout_report.tcl``

``slv_dispatch`` and ``slv_ingest`` have about 2,500 port bits, which is more
than every second track of their die edge holds, so pins are placed on every
track. ``slv_qr_out`` and ``slv_qr_conv_row`` have 7,606 and 4,066 port bits,
which need a longer die edge than a core at 45 % gives. The stock hold repair
stops after adding a fifth of the instance count in buffers, which leaves
thousands of hold violations at BC. The hook after clock tree synthesis
therefore repeats the repair before routing, in passes that each add at most
one buffer per instance, up to three passes. ``slv_dispatch`` needs more hold
buffers than it has cells, and its core at 25 % leaves room for them. The
hold margin of ``slv_chan_store`` and ``slv_stats_acc`` covers the hold
slack that detailed routing takes after the last repair (see Layout
results).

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

Units above 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~~

``slv_output`` synthesizes to 40,105 cells for layout. It is only just over
the limit, so it is laid out whole.

The covariance unit ``slv_irc`` (44,712 cells for layout) and the channel
store that contains it (60,375 cells) are laid out whole as well, and both
pass (see Covariance unit and whitening store).

.. list-table:: Sub-units laid out in place of a large unit
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out as
     - Deepest paths held
   * - ``slv_lane``
     - 718,674
     - ``slv_kbest_root``, ``slv_ped_sort``, ``slv_kbest_compl``,
       ``slv_kbest_alt``, ``slv_kbest_rank``, ``slv_lane_quality``,
       ``slv_soft_gain``
     - PED and residual multiply-add of the first-child stage, the
       multiply-add that updates the residuals of the rows below, the
       sorter, the completion residual, the counter-hypotheses of the last
       two levels, the interference update of the ranked paths, the signal
       squares of the quality estimate, the gain mantissa
   * - ``slv_stats``
     - 55,536
     - ``slv_stats_acc``, ``slv_stats_form``, ``slv_stats_div``,
       ``slv_stats_page``
     - lane select and energy sums ahead of the register-file macros, the
       SINR and EVM dividers, the host read path
   * - ``slv_qr``
     - 1,075,063
     - ``slv_qr_lead``, ``slv_qr_col``, ``slv_qr_front``, ``slv_qr_out``,
       ``slv_qr_conv_row``
     - the leader pair cycle, the follower pair cycle, the dot products and
       row update of the front end, the conversion of the finished rows to
       the output, and in part the conversion of the resolve cycle

The root holds a first-child stage (``slv_kbest_pe2`` with
``slv_kbest_residual``) for the widest column and the residual update of all
seven rows below it, and every K-best level repeats the same two circuits for
fewer rows. Its deepest path (36 cells, ``rt_dsel_sym_q`` to ``rt_dupd_c_q``)
is that update. With the PED sorter, the completion stage and the quality
unit, whose square of a diagonal product runs through 46 cells, the chosen
sub-units hold the deepest arithmetic of the K-best search and of the
quality estimate. In the statistics unit the accumulator holds the lane and
position select and the sum of two levels' energies that feed the
register-file macros (44 cells), the formatter holds both dividers (46 cells
for one quotient bit, from the step decode through the operand select and the
subtraction into ``div_trial_q``), and the page holds the host read multiplexer, which
is the latest path of ``slv_stats`` from port to port. Together the three
hold all of ``slv_stats`` but its set control and per-set counts. The divider
``slv_stats_div`` is also laid out alone, so that its step is timed between
its own registers.

The counter-hypotheses of the last two levels and the third candidate lane
added two modules to the K-best search, which are laid out whole.
``slv_kbest_alt`` forms the counter-hypotheses of columns 0 and 1 (latest path
24 cells, ``al_c0_mod_q`` to ``al_c0_a0_q``), and ``slv_kbest_rank`` holds
the ranked paths of levels 4 to 7 and their interference update (39 cells,
``rk_path_s1`` to ``rk_c_s2``).

Each follower array ``slv_qr_cols`` keeps the group table and the row
control, and holds its followers in one ``slv_qr_col``, in which they are
loops over arrays. A follower's group partners are in its own column, so one
column holds the whole follower pair cycle, and ``slv_qr_col`` is laid out at
that reduced size. Its defaults are one column of the main array (``COLS``
1), with eight followers and partner selects over eight rows, and without
the next-state output. The arrays set 12 columns and turn that output on
(``NEXT_OUT``), because the main array hands rows 5 to 7 to the tail array as
its next state. A main-array column has 75,261 cells for layout. A column of
the tail array (three followers, 19,829 cells) was laid out as well, at
commit ``5a5fb81``, when an instance per column held the same logic with the
tail array's shape as its default.

Each conversion unit ``slv_qr_conv`` keeps its group table registers and the
member and zero gating, and forms every row in one ``slv_qr_conv_row``. The
row module reads the rows counted from its own row, so one module serves
every row of an array. It has 7,352 cells for layout and no register, and
its 4,066 port bits need the utilization of the output unit.

The leader unit ``slv_qr_lead``, the follower column ``slv_qr_col`` and the
front end ``slv_qr_front``, with 54,471, 75,261 and 63,529 cells for layout,
are over the limit and are laid out whole, as ``slv_kbest_level`` was,
because each holds one of the engine's deepest paths and no smaller module
contains it. The output unit ``slv_qr_out`` (20,351 cells) has 7,606 port
bits, more than the die edge of a core at 45 % holds with a pin on every
track, so ``syn/config.mk`` sets its ``CORE_UTILIZATION`` to 28 %, and that of
``slv_qr_conv_row`` as well.

The ports of a sub-unit get the delays of ``syn/constraints.sdc`` like those
of any unit, 0.30 of the period on each side. Most ports of the leader unit
face logic of the same cycle rather than a register, so a path through them
gets less time in the sub-unit than in the engine, and the worst slack of its
layout is that of a path from input to output. The hook
``syn/layout_report.tcl`` therefore also writes ``6_path_groups.rpt`` with the
worst setup slack of each path group at each corner. A sub-unit holds its
paths from register to register whole.

.. list-table:: Worst setup slack at WC by path group (ps), ``make pnr``
   :header-rows: 1

   * - Sub-unit
     - Register to register
     - Input to register
     - Register to output
     - Input to output
   * - ``slv_qr_lead``
     - +131
     - +665
     - +179
     - +195
   * - ``slv_qr_col``
     - +115
     - +45
     - +1,202
     - none
   * - ``slv_qr_front``
     - +249
     - +77
     - +260
     - none
   * - ``slv_qr_out``
     - +2,099
     - +87
     - +1,452
     - none
   * - ``slv_qr_conv_row``
     - none
     - none
     - none
     - -1,002

.. list-table:: Paths held by the QR engine's sub-units
   :header-rows: 1

   * - Sub-unit
     - Held whole
     - Held in part
   * - ``slv_qr_lead``
     - the leader pair cycle, with the routing of the loaded rows in cycle 1
       (``route_hit_q`` and ``lead_loaded_q`` to ``lead_val_q``)
     - t, s and the flips from its registers up to the partner selects of
       the array
   * - ``slv_qr_col``
     - the follower pair cycle of a main-array column, from ``col_pair_q``
       through both micro-steps, the partner selects of the column and the
       compensation of the resolve cycle back to ``col_pair_q``
     - the row control of ``slv_qr_cols`` (shift selects, table fields,
       directions and flips), which the column takes at its ports, and the
       next state that the main array hands to the tail array, which the
       laid-out column does not export
   * - ``slv_qr_front``
     - the dot products and the row update (``front_dot_q`` to
       ``front_e_q``), and the input stage from ``qr_in_valid`` to
       ``front_dot_q``
     - the values handed to the leader units (``front_lead``)
   * - ``slv_qr_out``
     - the conversion of the tail array's rows to ``qr_out_r`` and
       ``qr_out_z``, whose input is the registers of the tail array
     - none
   * - ``slv_qr_conv_row``
     - none
     - the conversion of one row in the resolve cycle, from the followers'
       pairs to the value for the leader unit's row register, with 0.40 of
       the period from input to output

The leader pair cycle, which the delay estimates of the Sorted QR engine
chapter put at 2,950 ps and at 3,130 ps in cycle 1, closes in the layout of
``slv_qr_lead`` with 131 ps of setup slack at WC. The follower pair cycle
closes in the layout of ``slv_qr_col`` with 115 ps from register to register
and 45 ps from the shift selects of the first micro-step
(``col_first_select``), which the column takes at 0.30 of the period. In the
engine the selects are decoded in ``slv_qr_cols`` from the control registers
of ``slv_qr``.

Four paths of the QR engine and two of the lane are not held whole by a
laid-out sub-unit that passes.

.. list-table::
   :header-rows: 1

   * - Path
     - Module and size
     - Reason
   * - follower pair cycle through t, from the leader unit's registers
       through its first micro-step and t into the second micro-step of the
       followers
     - ``slv_qr``, with ``slv_qr_lead`` and ``slv_qr_col`` on either side
     - Each layout holds its part against a port delay of 0.30 of the
       period. t reaches the leader unit's outputs with 179 ps to spare, and
       the delay estimates of the Sorted QR engine chapter put it in the
       middle of the cycle.
   * - main array into the tail array, ``cols_next`` of rows 5 to 7 of the
       main array into the load of the tail array
     - ``slv_qr``, 1,075,063 cells
     - The path leaves one follower array at ``cols_next`` and ends at the
       registers of the other. On the RTL with one module per follower the
       layout estimate of ``slv_qr`` gave it +16 ps.
   * - conversion of the resolve cycle, the main state through
       ``slv_qr_conv`` into the row registers of the leader unit
       (``lead_row_q``)
     - ``slv_qr_conv_row``, 7,352 cells and no register
     - The path runs in one cycle from the registers of the follower array
       to those of the leader unit, and no module smaller than the engine
       holds both. Laid out alone the row gets 0.40 of the period from input
       to output and misses it at WC by 1,002 ps (``row_place[6]`` to
       ``row_value[26]``, ``make pnr PNR_UNITS=slv_qr_conv_row``).
   * - control of the engine into the follower arrays (``qr_main_pair_q``,
       ``qr_main_idx_q`` and ``qr_main_first_q``)
     - ``slv_qr``
     - The control registers are in ``slv_qr`` itself, and the select
       decode and the row control are in ``slv_qr_cols``. The column sees
       their results at its ports at 0.30 of the period. ``qr_main_pair_q``
       starts the latest path of ``slv_qr`` by the layout estimate (+49 ps).
   * - head slot read and next residual of a level, ``ps_tag_q`` to
       ``lv_nxtb_q`` (33 to 35 cells)
     - ``slv_kbest_level``, 60,875 cells at its default ``LEVEL`` of 6 and
       56,215 at ``LEVEL`` 2
     - A smaller ``LEVEL`` removes only update rows. The bulk is the ten
       parent slots of each bank, whose number is not a parameter.
   * - gain product of the LLRs, ``soft_gain_s1`` to ``soft_pp_lo_s2``
       (37 cells)
     - ``slv_soft_llr``, 45,847 cells
     - The LLR count is fixed by the include file and is not a parameter.

A level or an LLR stage at reduced size needs a parameter for its slot or
LLR count in the RTL. ``slv_kbest_level`` and ``slv_soft_llr`` were also laid
out whole, past the limit, to check these two paths. Their figures are given
separately below and are not part of ``make pnr``. ``slv_qr_lead`` and
``slv_qr_front`` are past the limit as well, but they are default units of
``make pnr``.

Covariance unit and whitening store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The covariance unit ``slv_irc`` is laid out whole, so it holds all of its own
paths, and its sub-units ``slv_irc_chol``, ``slv_irc_rsqrt`` and
``slv_irc_wcol`` are not laid out alone. Its worst setup path at WC runs from
the channel TUSER to the clear enable of the whitening store
(``irc_in_user[12]`` to ``ws_clr_en``, +104 ps), through the hold buffers at
the input, and its worst path from register to register runs from the beat
counter of the drain into the column unit (``irc_issue_q[0]`` to
``u_wcol.g_row[3].g_elem[2].g_lower.wcol_ii_s1[29]``, +278 ps).

Inside the channel store the unit's inputs come after the admission logic, and
the worst setup slack at WC of ``slv_chan_store`` (+81 ps) is on that kind of
path, from ``s_ch_tuser[12]`` to ``cs_ws_clr_en``. Its worst path from
register to register runs from the beat counter of the drain into the column
unit of the covariance unit (``u_irc.irc_issue_q[1]`` to
``u_irc.u_wcol.g_row[3].g_elem[2].wcol_rr_s1[29]``, +206 ps).

The channel store repairs hold with a margin of 10 ps. Detailed routing
takes about 6 ps of hold slack after the last repair, and without the margin
a path between two registers of the column unit misses hold at BC by 5.7 ps.
With it the hold slack at BC is 4.6 ps, on the path from the write data register ``cs_wr_data_s1[14]`` to the data pin
``wd_in[14]`` of the macro ``g_macro[15].u_ram.g_macro.u_macro``. The macro
asks for 50 ps of hold time on top of the clock uncertainty, so its data pins
need the longest delay for hold in the unit. The repair after clock tree
synthesis needs the hook of ``syn/hold_repair.tcl`` for 4,188 of its
endpoints.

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
the buffers, resizing and rebuilt logic of the layout.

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
``slv_stats_div`` fails the check (recovery and removal timed at 1 of 5 pins
at both corners), although the worst recovery and removal slack stay at
+1,747 ps and +60 ps at WC. A case analysis that holds ``rst_n`` high fails
``slv_timing`` in the same way (0 of 526). Each was added to the constraints
of a copy of the routed flow.

.. code-block:: sh

   make pnr BUILD=/work/build NUM_CORES=4
   make pnr PNR_UNITS=slv_timing BUILD=/work/build

Each unit is laid out in ``$(BUILD)/pnr/<unit>``. The variables and the files
of a run are listed in ``tools/README.rst``.

Layout results
~~~~~~~~~~~~~~

Cells and area are those of the routed layout, with the hold buffers and tap
cells and without the fill. Utilization is that area over the core area.
Slacks are in ps. Every unit was laid out at commit ``2e3fd06`` by ``make pnr
NUM_CORES=3``, in two calls side by side that each took a part of
``PNR_UNITS`` and wrote to the same ``PNR_DIR``. The calls took 20 min 53 s
and 21 min 11 s, with at most 2.0 GB of memory each.

.. list-table:: Size after routing
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after routing
     - Hold buffers
     - Area (um²)
     - Utilization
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
   * - ``slv_ingest``
     - 24,762
     - 42,551
     - 12,126
     - 4,953
     - 65 %
   * - ``slv_output``
     - 40,105
     - 85,723
     - 38,769
     - 10,013
     - 73 %
   * - ``slv_kbest_root``
     - 26,465
     - 44,835
     - 13,128
     - 4,891
     - 65 %
   * - ``slv_ped_sort``
     - 2,370
     - 3,384
     - 462
     - 344
     - 58 %
   * - ``slv_kbest_compl``
     - 5,303
     - 11,011
     - 3,734
     - 1,152
     - 74 %
   * - ``slv_kbest_alt``
     - 20,420
     - 42,041
     - 17,465
     - 4,870
     - 71 %
   * - ``slv_kbest_rank``
     - 4,218
     - 10,179
     - 4,333
     - 1,022
     - 81 %
   * - ``slv_soft_gain``
     - 1,306
     - 1,684
     - 151
     - 186
     - 53 %
   * - ``slv_lane_quality``
     - 35,506
     - 69,332
     - 28,268
     - 7,885
     - 71 %
   * - ``slv_stats_acc``
     - 12,025
     - 36,754
     - 20,147
     - 4,791
     - 88 %
   * - ``slv_stats_form``
     - 5,525
     - 9,253
     - 1,695
     - 913
     - 65 %
   * - ``slv_stats_div``
     - 1,869
     - 3,031
     - 795
     - 294
     - 64 %
   * - ``slv_stats_page``
     - 30,969
     - 63,026
     - 27,733
     - 7,380
     - 67 %
   * - ``slv_qr_lead``
     - 54,471
     - 61,458
     - 2,298
     - 6,052
     - 50 %
   * - ``slv_qr_front``
     - 63,529
     - 87,758
     - 12,990
     - 9,227
     - 58 %
   * - ``slv_qr_out``
     - 20,351
     - 40,921
     - 11,175
     - 3,981
     - 47 %
   * - ``slv_qr_col``
     - 75,261
     - 95,743
     - 3,877
     - 9,397
     - 57 %
   * - ``slv_qr_conv_row``
     - 7,352
     - 12,413
     - 0
     - 1,074
     - 43 %
   * - ``slv_irc``
     - 44,712
     - 61,639
     - 11,019
     - 7,059
     - 56 %
   * - ``slv_irc_store``
     - 3,407
     - 17,172
     - 4,815
     - 23,581
     - 47 %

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
   * - ``slv_dispatch``
     - +194
     - +52
     - +635
     - +0.3
     - 13,390
     - 0
     - equivalent
     - 52
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_timing``
     - +635
     - +69
     - +842
     - +7
     - 7,893
     - 0
     - equivalent
     - 42
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_host``
     - +165
     - +66
     - +640
     - +2
     - 46,421
     - 0
     - equivalent
     - 70
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_chan_store``
     - +81
     - +51
     - +589
     - +5
     - 106,941
     - 0
     - equivalent
     - 286
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_ingest``
     - +126
     - +68
     - +602
     - +4
     - 48,141
     - 0
     - equivalent
     - 73
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_output``
     - +372
     - +27
     - +787
     - +5
     - 85,220
     - 0
     - equivalent
     - 134
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_kbest_root``
     - +136
     - +65
     - +723
     - +5
     - 47,129
     - 0
     - equivalent
     - 105
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_ped_sort``
     - +143
     - +58
     - +1,039
     - +7
     - 3,315
     - 0
     - equivalent
     - 31
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_kbest_compl``
     - +299
     - +66
     - +1,100
     - +5
     - 12,710
     - 0
     - equivalent
     - 55
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_kbest_alt``
     - +305
     - +68
     - +836
     - +6
     - 43,208
     - 0
     - equivalent
     - 85
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_kbest_rank``
     - +913
     - +68
     - +1,512
     - +6
     - 10,956
     - 0
     - equivalent
     - 50
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_soft_gain``
     - +249
     - +57
     - +1,073
     - +7
     - 1,841
     - 0
     - equivalent
     - 39
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_lane_quality``
     - +266
     - +61
     - +1,270
     - +4
     - 72,568
     - 0
     - equivalent
     - 118
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_stats_acc``
     - +93
     - +34
     - +1,246
     - +9
     - 38,097
     - 0
     - equivalent
     - 112
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_stats_form``
     - +346
     - +70
     - +780
     - +7
     - 10,504
     - 0
     - equivalent
     - 48
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_stats_div``
     - +253
     - +59
     - +1,489
     - +8
     - 3,040
     - 0
     - equivalent
     - 40
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_stats_page``
     - +242
     - +69
     - +656
     - +6
     - 61,535
     - 0
     - equivalent
     - 70
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_qr_lead``
     - +131
     - +73
     - +633
     - +6
     - 68,257
     - 0
     - equivalent
     - 197
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_qr_front``
     - +77
     - +67
     - +1,012
     - +0.8
     - 96,334
     - 0
     - equivalent
     - 216
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_qr_out``
     - +87
     - +75
     - +999
     - +8
     - 47,823
     - 0
     - equivalent
     - 87
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_qr_col``
     - +45
     - +98
     - +961
     - +14
     - 99,434
     - 0
     - equivalent
     - 306
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_qr_conv_row``
     - -1,002
     - +148
     - +39
     - +46
     - 16,306
     - 0
     - equivalent
     - 60
     - ``2e3fd06``
     - ``make pnr``, misses setup at WC
   * - ``slv_irc``
     - +104
     - +69
     - +594
     - +6
     - 66,300
     - 0
     - equivalent
     - 174
     - ``2e3fd06``
     - ``make pnr``
   * - ``slv_irc_store``
     - +846
     - +75
     - +1,379
     - +5
     - 11,950
     - 0
     - equivalent
     - 61
     - ``2e3fd06``
     - ``make pnr``

The run time is that of the whole target for one unit, with synthesis, the
layout and the equivalence check. Twenty-three units pass.
``slv_qr_conv_row`` misses setup at WC by 1,002 ps, so ``make pnr`` fails.
Every unit is routed without a DRC violation and is equivalent to its RTL.

``slv_dispatch`` passes the 512 bits of the received vectors from
``ing_tile_y`` to ``dsp_lane_y`` without a register, and registers the 512
bits of the channel from ``cs_h``. Each such bit needs 50 ps or more of
buffers at BC (see Constraints), and the unit takes 7,145 hold buffers
against 3,948 cells after synthesis. A core at 45 % of the synthesized area
is full before the repair ends, so the core of this unit is sized at 25 %.
Its worst hold path at BC is one of the vector bits (``ing_tile_y[432]`` to
``dsp_lane_y[432]``, +0.3 ps).

The worst hold path of ``slv_stats_acc`` at BC runs between two registers of
the accumulator (``ac_u1_sig0_q[39]`` to ``ac_u2_sig_q[39]``, +8.6 ps).
Detailed routing takes slack from its short register paths after the last
repair, as in the channel store, and without the hold margin of 10 ps the
path from ``ac_u2_base_q[131]`` back to its own data pin misses hold at BC by
0.6 ps.

.. list-table:: Asynchronous pins and their worst recovery and removal slack (ps)
   :header-rows: 1

   * - Unit
     - Driven pins
     - Tied pins
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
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
   * - ``slv_ingest``
     - 743
     - 743
     - +1,271
     - +125
     - +1,575
     - +38
   * - ``slv_output``
     - 132
     - 132
     - +1,067
     - +130
     - +1,473
     - +47
   * - ``slv_kbest_root``
     - 13
     - 13
     - +1,640
     - +143
     - +1,760
     - +49
   * - ``slv_ped_sort``
     - 10
     - 10
     - +1,728
     - +68
     - +1,795
     - +21
   * - ``slv_kbest_compl``
     - 4
     - 4
     - +1,690
     - +106
     - +1,779
     - +31
   * - ``slv_kbest_alt``
     - 14
     - 14
     - +1,665
     - +113
     - +1,772
     - +25
   * - ``slv_kbest_rank``
     - 3
     - 3
     - +1,725
     - +70
     - +1,796
     - +13
   * - ``slv_soft_gain``
     - 0
     - 0
     - none
     - none
     - none
     - none
   * - ``slv_lane_quality``
     - 29
     - 29
     - +1,398
     - +107
     - +1,632
     - +27
   * - ``slv_stats_acc``
     - 139
     - 139
     - +1,508
     - +116
     - +1,689
     - +43
   * - ``slv_stats_form``
     - 18
     - 18
     - +1,692
     - +91
     - +1,779
     - +27
   * - ``slv_stats_div``
     - 5
     - 5
     - +1,747
     - +59
     - +1,800
     - +15
   * - ``slv_stats_page``
     - 97
     - 97
     - +1,335
     - +161
     - +1,612
     - +54
   * - ``slv_qr_lead``
     - 19
     - 19
     - +1,527
     - +172
     - +1,708
     - +59
   * - ``slv_qr_front``
     - 45
     - 45
     - +1,395
     - +146
     - +1,638
     - +47
   * - ``slv_qr_out``
     - 1,177
     - 1,177
     - +1,487
     - +128
     - +1,677
     - +39
   * - ``slv_qr_col``
     - 0
     - 0
     - none
     - none
     - none
     - none
   * - ``slv_qr_conv_row``
     - 0
     - 0
     - none
     - none
     - none
     - none
   * - ``slv_irc``
     - 85
     - 85
     - +1,209
     - +193
     - +1,542
     - +69
   * - ``slv_irc_store``
     - 547
     - 547
     - +1,114
     - +192
     - +1,494
     - +85

The figures come from ``6_layout_check.rpt`` of each unit, and every driven
pin has a recovery and a removal path at both corners. Each register with an
asynchronous clear is a ``DFFASRHQNx1_ASAP7_75t_R``, whose unused set or
clear pin a tie cell holds high, so half of the asynchronous pins are tied.
``slv_soft_gain``, ``slv_qr_col`` and ``slv_qr_conv_row`` have no register
with an asynchronous clear. The worst removal path of ``slv_timing`` at BC
(+24.8 ps) runs from ``rst_n`` through the hold buffers that the repair put
at the port and the unit's reset tree to the set pin of
``tm_sym_next_q[2]``. It is also the worst path of the minimum-delay report
in ``6_finish.rpt``.

.. list-table:: Whole layouts past the limit
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after routing
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Routed nets
     - DRC
     - Equivalence
     - Run time (s)
     - Target
   * - ``slv_soft_llr``
     - 49,051
     - 66,390
     - +368
     - +39
     - +1,140
     - +4
     - 73,873
     - 0
     - equivalent
     - 214
     - ``make pnr``
   * - ``slv_kbest_level``
     - 70,910
     - 118,047
     - +185
     - +49
     - +1,066
     - +1
     - 119,750
     - 0
     - equivalent
     - 297
     - ``make pnr``

``slv_soft_llr`` and ``slv_kbest_level`` were laid out at commit ``7dcd772``,
with minimum port delays of 136 ps and ``rst_n`` untimed, by ``make pnr
NUM_CORES=2`` with each of them in ``PNR_UNITS``, and have not been laid out
since. The worst setup slack at WC of the level (+185 ps) is on a path from
its input ``lv_in_b`` into PE-II, timed with the port delay of 0.30 of the
period, and its paths from register to register close with 573 ps.
``slv_soft_llr`` closes with 368 ps, so the level's head slot read and the
gain product of the LLRs keep a margin after layout.

The cell count after routing is 1.1 to 5.0 times that of synthesis, and most
of the difference is hold buffers. Nearly every short path needs one,
because ``syn/constraints.sdc`` applies the 50 ps clock uncertainty to hold as
well as to setup and a register's clock-to-output delay at BC is about 35 ps.
The ports add more. An input reaches a register that sits at the end of the
unit's clock tree (about 60 to 170 ps at BC) only 32 ps after the clock edge,
and a path from an input to an output needs 53 ps (see Constraints). Units
with wide inputs into registers or macros take the most (``slv_irc_store``
8.8 and ``slv_dispatch`` 6.1 hold buffers for every register), and
``slv_soft_gain`` the fewest (1.1). A
buffer is about twice as slow at WC as at BC, so the hold buffers at the
ports also take setup slack from paths that start at an input. The worst
setup slack at WC of ``slv_irc``, from ``irc_in_user[12]`` to ``ws_clr_en``,
is +104 ps.

Not run
-------

The lane and the statistics unit have not been laid out whole, nor has
``slv_top``. The synthesis figures of the other units are estimates of
synthesis alone.

The real-valued QR engine has not been laid out whole, so the paths that no
passing sub-unit holds whole, the hand-over from the main array to the tail
array, the conversion of the resolve cycle and the path through t, have only
the figures of the layout estimate of ``make synth SYNTH_TOP=slv_qr``. The
engine has about a million cells, several times the largest unit laid out
here.

The netlist of ``slv_top`` is simulated at gate level without timing only
(Verification, section Netlist test).
