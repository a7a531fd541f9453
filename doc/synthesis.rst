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

``syn/constraints.sdc`` serves every top. It names only ``clk``, ``rst_n`` and
the port lists, so it applies unchanged to a unit and to ``slv_top``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,713 ps (368.64 MHz)
   * - Clock uncertainty
     - 50 ps
   * - Input delay on every input but ``clk`` and ``rst_n``
     - 814 ps maximum, 136 ps minimum (0.30 and 0.05 of the period)
   * - Output delay on every output
     - 814 ps maximum, 136 ps minimum
   * - Output load
     - 2 fF
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - ``rst_n``
     - false path

The port delays assume that the neighbouring logic launches and captures on
``clk`` with registers near its ports. A path from an input of a unit to one
of its outputs therefore has 0.40 of the period less the uncertainty, which
is about 1,035 ps. ``rst_n`` of the top only clears the reset synchronizer,
and ``rst_n`` of a unit is the synchronized reset, so neither is timed here.
The synchronized reset of the top reaches 12,914 asynchronous clear pins and
is left without a buffer tree. Its slew, load, recovery and removal are
therefore left to the layout, where the tree is built.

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
     - 2,614
     - 942
     - 421
     - +49
     - +99
     - 1,002
   * - ``slv_ingest``
     - 6,361
     - 1,510
     - 897
     - +40
     - +35
     - 1,208
   * - ``slv_chan_store``
     - 14,924
     - 2,889
     - 45,991
     - +7
     - -591
     - 978
   * - ``slv_dispatch``
     - 4,324
     - 2,074
     - 804
     - +44
     - +82
     - 1,493
   * - ``slv_qr``
     - 141,181
     - 6,745
     - 14,807
     - +22
     - -506
     - 1,774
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
   * - ``slv_top``
     - 2,540,463
     - 462,255
     - 386,164
     - +88
     - -611
     - not run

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
builds were not run. The ``slv_top`` row is from ``make synth`` at commit
aba6642, where the latest path (+88 ps) runs from the vector count of the lane
quality unit into its signal energy sum. At commit afcfb3b ``slv_top`` had
2,409,439 cells and +1 ps on the same path. At commit 62cef9c ``slv_top`` had 2,306,330 cells and +95 ps. The other rows were
not synthesized again after that change. At commit eae4b94, the first with the detection order, it had
2,291,693 cells and +64 ps, and before the detection order, at commit bae3609,
2,056,684 cells and +39 ps.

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
     - ``ing_ts_sym[0]``
     - ``tm_ts[34]``
     - 6
   * - ``slv_ingest``
     - ``s_re_tuser[3]``
     - ``ing_issue``
     - 11
   * - ``slv_chan_store``
     - ``u_nrec.nrec_norm_s1[8]``
     - ``u_nrec.nrec_product_s2[26]``
     - 44
   * - ``slv_dispatch``
     - ``ing_tile_desc[55]``
     - ``dsp_can_issue``
     - 16
   * - ``slv_qr``
     - ``qr_ctrl_q[15]``
     - ``qr_re_q[573]``
     - 53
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
   * - ``slv_top``
     - ``g_lane[1].u_lane.u_quality.lq_p4_vec_q[0]``
     - ``g_lane[1].u_lane.u_quality.lq_sig_acc_q[199]``
     - 45

Open timing misses
------------------

No unit misses 2.713 ns at the slow corner by the layout estimate, so no
timing case is open. The shortest margins are those of ``slv_kbest`` (0 ps)
and ``slv_top`` (1 ps) at commit afcfb3b. Before the
detection order, its build for speed reached 1,906 ps, limited by the
column norm stage of the QR sorter. With the detection order, ``slv_qr``
built for speed reaches 1,960 ps, limited by the comparisons within a triple
of the order pipeline (``slv_qr_order``).

The rotation step of the QR engine is the latest path of ``slv_qr`` and
``slv_lane``, and it was that of ``slv_top`` before the counter-hypothesis
change. It starts at the row control register
``qr_ctrl_q``, selects the partner row's state (``rtl/lane/slv_qr.v``, the
``g_row`` generate block), takes the direction from the leading element in
``slv_cordic_dir`` and applies two micro-rotations in ``slv_cordic_pair``
before it reaches ``qr_re_q`` and ``qr_im_q``. It runs through 44 to 56
cells and meets the clock in the balanced build. It is the first path to
check after a change to the rotation arithmetic.

Findings
--------

.. list-table::
   :header-rows: 1

   * - Unit
     - Finding
     - Effect
   * - ``slv_lane``
     - ``lane_feed_idx`` selects one of the three vectors held in
       ``lane_z_q`` (``rtl/lane/slv_lane.v``) but has two bits, so the
       value 3 reads past the end.
     - Simulation reads X there and the netlist any value. An assertion that
       the index stays below 3 would close it.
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
``DESIGN_NAME``, and ``syn/constraints.sdc`` as it stands for synthesis. The
layout is timed at two corners, WC with the SS libraries and BC with the FF
libraries, with propagated clocks and the parasitics extracted from the
routed layout. Synthesis for layout keeps every register in its own polarity
and keeps its inner stages for the equivalence check, and is otherwise the
same as ``make synth``.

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
     - 45 %
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``PLACE_PINS_ARGS``
     - pins on every track
   * - ``POST_CTS_TCL``
     - ``syn/hold_repair.tcl``
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/layout_report.tcl``

``slv_dispatch`` and ``slv_ingest`` have about 2,500 port bits, which is more
than every second track of their die edge holds, so pins are placed on every
track. The stock hold repair stops after adding a fifth of the instance
count in buffers, which leaves hundreds of hold violations at BC. The hook
after clock tree synthesis therefore repeats the repair with a higher limit
before routing.

Every port has its own minimum and maximum delay (see Constraints), so hold
at the unit's edge is checked against the earliest arrival that a
neighbouring register can give, and setup against the latest. The only
timing exception is the false path from ``rst_n``.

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

``slv_output`` synthesizes to 40,093 cells for layout. It is only just over
the limit, so it is laid out whole.

.. list-table:: Sub-units laid out in place of a large unit
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out as
     - Deepest paths held
   * - ``slv_lane``
     - 718,674
     - ``slv_kbest_root``, ``slv_ped_sort``, ``slv_kbest_compl``,
       ``slv_lane_quality``, ``slv_soft_gain``
     - PED and residual multiply-add of the first-child stage, the
       multiply-add that updates the residuals of the rows below, the
       sorter, the completion residual, the signal squares of the quality
       estimate, the gain mantissa
   * - ``slv_stats``
     - 55,536
     - ``slv_stats_acc``, ``slv_stats_form``, ``slv_stats_page``
     - lane select and energy sums ahead of the register-file macros, the
       SINR and EVM dividers, the host read path

The root holds a first-child stage (``slv_kbest_pe2`` with
``slv_kbest_residual``) for the widest column and the residual update of all
seven rows below it, and every K-best level repeats the same two circuits for
fewer rows. Its deepest path (36 cells, ``rt_dsel_sym_q`` to ``rt_dupd_c_q``)
is that update. With the PED sorter, the completion stage and the quality
unit, whose square of a diagonal product runs through 46 cells, the chosen
sub-units hold the deepest arithmetic of the K-best search and of the
quality estimate. In the statistics unit the accumulator holds the lane and
position select and the sum of two levels' energies that feed the
register-file macros (44 cells), the formatter holds both dividers (51 cells
for one quotient bit), and the page holds the host read multiplexer, which
is the latest path of ``slv_stats`` from port to port. Together the three
hold all of ``slv_stats`` but its set control and per-set counts.

Three paths of the lane are not held by any laid-out sub-unit, because no
module under 40,000 cells contains them:

.. list-table::
   :header-rows: 1

   * - Path
     - Module and size
     - Reason
   * - QR rotation, ``qr_ctrl_q`` through ``slv_cordic_dir`` and
       ``slv_cordic_pair`` to ``qr_re_q`` (53 cells)
     - ``slv_qr``, over 140,000 cells. Its column sorter ``slv_qr_sort`` has
       106,561 and the order unit inside it, ``slv_qr_order``, 88,217.
     - ``slv_cordic_pair`` has no register. Laid out alone it would get
       0.40 of the period from input to output instead of nearly the whole
       cycle between the registers of ``slv_qr``, and misses that by 292 ps
       in synthesis.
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
separately below and are not part of ``make pnr``. ``slv_qr`` is laid out
whole, past the limit, because the QR rotation is the latest path of the lane
and of the top and no smaller module holds it. It is one of the default units
of ``make pnr``.

Passing a layout
~~~~~~~~~~~~~~~~

A unit passes when every signal net is routed, the router reports no DRC
violation, and the worst setup and hold slack are not negative at WC or at
BC. ``syn/check_layout.py`` reads these figures from the reports of the flow
and prints one line for each unit. A missing report or figure fails the
unit. The routed netlist must also be proved equal to the RTL, and only a
completed proof passes. The proof matches registers by their function rather
than by name and lets the RTL start in any state that serves, so it covers
the buffers, resizing and rebuilt logic of the layout.

.. code-block:: sh

   make pnr BUILD=/work/build NUM_CORES=4
   make pnr PNR_UNITS=slv_timing BUILD=/work/build

Each unit is laid out in ``$(BUILD)/pnr/<unit>``. The variables and the files
of a run are listed in ``tools/README.rst``.

Layout results
~~~~~~~~~~~~~~

Cells and area are those of the routed layout, with the hold buffers and tap
cells and without the fill. Utilization is that area over the core area.
Slacks are in ps. All fourteen units were measured by one call of
``make pnr NUM_CORES=2`` with ``PNR_UNITS`` set to the units of the tables.
Commits were made while it ran, so the sources range from commit
``76fe9fe`` to ``742124c``, and the commit of each unit is given in
``tools/logs/pnr.txt``. ``slv_lane_quality`` was first measured with
uncommitted changes to ``rtl/lane/slv_lane_quality.v``. It was laid out again
alone by ``make pnr PNR_UNITS=slv_lane_quality`` at the commit that holds
them, with the same figures.

.. list-table:: Size after routing
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after routing
     - Hold buffers
     - Area (um²)
     - Utilization
   * - ``slv_dispatch``
     - 6,456
     - 13,354
     - 3,834
     - 1,462
     - 70 %
   * - ``slv_timing``
     - 3,997
     - 7,676
     - 2,764
     - 942
     - 63 %
   * - ``slv_host``
     - 22,188
     - 37,693
     - 10,223
     - 4,833
     - 60 %
   * - ``slv_chan_store``
     - 15,579
     - 39,053
     - 9,593
     - 48,452
     - 47 %
   * - ``slv_ingest``
     - 6,492
     - 12,368
     - 2,599
     - 1,382
     - 66 %
   * - ``slv_output``
     - 40,093
     - 68,958
     - 22,003
     - 8,377
     - 61 %
   * - ``slv_kbest_root``
     - 26,467
     - 39,355
     - 7,661
     - 4,338
     - 58 %
   * - ``slv_ped_sort``
     - 2,411
     - 2,969
     - 99
     - 311
     - 52 %
   * - ``slv_kbest_compl``
     - 5,303
     - 8,024
     - 764
     - 914
     - 58 %
   * - ``slv_soft_gain``
     - 1,306
     - 1,602
     - 77
     - 180
     - 51 %
   * - ``slv_lane_quality``
     - 35,307
     - 59,647
     - 18,780
     - 6,984
     - 64 %
   * - ``slv_stats_acc``
     - 12,464
     - 28,111
     - 11,447
     - 3,750
     - 68 %
   * - ``slv_stats_form``
     - 5,267
     - 7,947
     - 687
     - 779
     - 60 %
   * - ``slv_stats_page``
     - 30,969
     - 57,802
     - 22,664
     - 6,970
     - 64 %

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
     - Target
   * - ``slv_dispatch``
     - +307
     - +40
     - +684
     - +8
     - 14,166
     - 0
     - equivalent
     - 161
     - ``make pnr``
   * - ``slv_timing``
     - +604
     - +51
     - +826
     - +8
     - 7,400
     - 0
     - equivalent
     - 174
     - ``make pnr``
   * - ``slv_host``
     - +486
     - +16
     - +799
     - +5
     - 37,008
     - 0
     - equivalent
     - 403
     - ``make pnr``
   * - ``slv_chan_store``
     - +499
     - +70
     - +843
     - +6
     - 36,217
     - 0
     - equivalent
     - 495
     - ``make pnr``
   * - ``slv_ingest``
     - +234
     - +25
     - +715
     - +7
     - 14,051
     - 0
     - equivalent
     - 133
     - ``make pnr``
   * - ``slv_output``
     - +887
     - +31
     - +963
     - +6
     - 68,457
     - 0
     - equivalent
     - 249
     - ``make pnr``
   * - ``slv_kbest_root``
     - +440
     - +31
     - +786
     - +7
     - 41,653
     - 0
     - equivalent
     - 213
     - ``make pnr``
   * - ``slv_ped_sort``
     - +247
     - +42
     - +1,090
     - +9
     - 2,898
     - 0
     - equivalent
     - 72
     - ``make pnr``
   * - ``slv_kbest_compl``
     - +442
     - +21
     - +1,165
     - +5
     - 9,723
     - 0
     - equivalent
     - 93
     - ``make pnr``
   * - ``slv_soft_gain``
     - +309
     - +58
     - +1,103
     - +11
     - 1,759
     - 0
     - equivalent
     - 78
     - ``make pnr``
   * - ``slv_lane_quality``
     - +358
     - +35
     - +1,397
     - +4
     - 62,844
     - 0
     - equivalent
     - 231
     - ``make pnr``
   * - ``slv_stats_acc``
     - +585
     - +56
     - +1,497
     - +7
     - 29,662
     - 0
     - equivalent
     - 123
     - ``make pnr``
   * - ``slv_stats_form``
     - +234
     - +23
     - +787
     - +7
     - 9,180
     - 0
     - equivalent
     - 87
     - ``make pnr``
   * - ``slv_stats_page``
     - +280
     - +74
     - +671
     - +7
     - 56,311
     - 0
     - equivalent
     - 217
     - ``make pnr``

The run time is that of the whole target for one unit, with synthesis, the
layout and the equivalence check. ``tools/logs/pnr.txt`` has the step times
and the lines of ``syn/check_layout.py``.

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
     - 46,908
     - 62,857
     - +367
     - +19
     - +1,138
     - +5
     - 70,552
     - 0
     - equivalent
     - 506
     - ``make pnr``
   * - ``slv_qr`` (a default unit)
     - 213,633
     - 258,948
     - +223
     - +66
     - +1,337
     - +4
     - 293,279
     - 0
     - equivalent
     - 775
     - ``make pnr``
   * - ``slv_kbest_level``
     - 59,161
     - 103,477
     - +368
     - +48
     - +1,146
     - +6
     - 104,842
     - 0
     - equivalent
     - 803
     - ``make pnr``

``slv_soft_llr`` and ``slv_kbest_level`` were measured with
``make pnr PNR_UNITS="slv_soft_llr slv_kbest_level" NUM_CORES=2`` on the RTL
of commit ``76fe9fe``, and ``slv_qr`` with
``make pnr PNR_UNITS=slv_qr NUM_CORES=8`` at commit 62cef9c, the last RTL
change. The QR rotation closes with 223 ps of setup slack at WC. Both close with more than 360 ps of setup slack at WC,
so the level's head slot read and the gain product of the LLRs keep a margin
after layout as well.

Hold repair adds from 0.3 (``slv_ped_sort``) to 3.6 (``slv_stats_acc``)
hold buffers for every register, and the cell count after routing is 1.2 to
2.5 times that of synthesis. The reason is the 50 ps clock uncertainty, which
``syn/constraints.sdc`` applies to hold as well as to setup. At BC a
register's clock-to-output delay alone is about 40 ps, so nearly every short
path needs a buffer.

Not run
-------

The lane and the statistics unit have not been laid out whole, nor has
``slv_top``. The synthesis figures of the other units are
estimates of synthesis alone.
