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
     - 15,235
     - 4,475
     - 2,577
     - +11
     - -322
     - 1,480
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
     - 395,589
     - 103,919
     - 58,569
     - +11
     - -511
     - 1,277
   * - ``slv_soft``
     - 56,668
     - 6,954
     - 7,255
     - +5
     - -353
     - 1,183
   * - ``slv_lane``
     - 579,095
     - 114,474
     - 79,854
     - +3
     - -594
     - 1,906
   * - ``slv_output``
     - 31,589
     - 8,206
     - 4,967
     - +39
     - +245
     - 914
   * - ``slv_top``
     - 1,874,773
     - 362,858
     - 298,529
     - +75
     - -891
     - not run

.. list-table:: Latest path of the layout estimate
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Depth
   * - ``slv_host``
     - ``s_apb_paddr[5]``
     - ``s_apb_prdata[20]``
     - 12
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
     - ``kb_tl_q[51][3]``
     - ``g_compl[4].u_compl.cp_ovf_s1[9]``
     - 34
   * - ``slv_soft``
     - ``u_llr.soft_gain_s1[9]``
     - ``u_llr.soft_pp_hi_s2[927]``
     - 41
   * - ``slv_lane``
     - ``u_qr.qr_ctrl_q[8]``
     - ``u_qr.qr_re_q[349]``
     - 44
   * - ``slv_output``
     - ``g_lane[1].u_lane.out_lane_rd_ptr_q[0]``
     - ``g_lane[1].u_lane.out_lane_slot_q[0][213]``
     - 22
   * - ``slv_top``
     - ``g_lane[2].u_lane.u_qr.qr_ctrl_q[15]``
     - ``g_lane[2].u_lane.u_qr.qr_im_q[546]``
     - 56

Open timing misses
------------------

No unit misses 2.713 ns at the slow corner by the layout estimate, so no
timing case is open. The shortest margin is that of ``slv_lane``, whose
build for speed reaches 1,906 ps. There the limit is the column norm stage
of the QR sorter (``u_qr.u_sort.sort_power_s1`` to ``sort_norm_s2``).

The rotation step of the QR engine is the latest path of ``slv_qr``,
``slv_lane`` and ``slv_top``. It starts at the row control register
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
synthesis. All units share ``syn/config.mk``, with the unit as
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

The figures below were measured with ``make pnr`` at its default settings
on the RTL of commit ``fd24685``, with 4 threads. Cells and area are those
of the routed layout, with the hold buffers and tap cells and without the
fill. Utilization is that area over the core area. Slacks are in ps.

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
   * - ``slv_output``
     - 40,017
     - 68,421
     - 21,525
     - 8,336
     - 61 %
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
   * - ``slv_dispatch``
     - +307
     - +40
     - +684
     - +8
     - 14,166
     - 0
     - equivalent
     - 98
   * - ``slv_timing``
     - +604
     - +51
     - +826
     - +8
     - 7,400
     - 0
     - equivalent
     - 84
   * - ``slv_host``
     - +486
     - +16
     - +799
     - +5
     - 37,008
     - 0
     - equivalent
     - 175
   * - ``slv_output``
     - +899
     - +24
     - +970
     - +7
     - 67,913
     - 628
     - equivalent
     - 288
   * - ``slv_chan_store``
     - +499
     - +70
     - +843
     - +7
     - 36,217
     - 0
     - equivalent
     - 248
   * - ``slv_ingest``
     - +234
     - +25
     - +715
     - +7
     - 14,051
     - 0
     - equivalent
     - 99

The run time is that of the whole target for one unit, with synthesis, the
layout and the equivalence check.

Open layout failures
~~~~~~~~~~~~~~~~~~~~

``slv_output`` fails the router DRC with 628 violations. All of them lie on
M4 at the edge of the two ``fakeregfile_128x64`` macros, between the wires
that reach the signal pins and the ends of the power pins. The abstract of
the macro places its signal pins 24 nm from the ends of its M4 power pins,
which leaves no room for the end-of-line and corner spacing rules. A global
routing halo of two gcells around the macros was tried and did not change
the count. The fix belongs in the abstract of the register file, and no
setting of the flow was found to clear it.

``slv_output`` also synthesizes to 40,017 cells, just over the limit for a
unit laid out whole. Its figures above are of a whole layout and do not
replace the layout at reduced size that the rule asks for.

Hold repair adds 1.5 to 3.3 hold buffers for every register, and the cell
count after routing is 1.7 to 2.5 times that of synthesis. The reason is the
50 ps clock uncertainty, which ``syn/constraints.sdc`` applies to hold as well
as to setup. At BC a
register's clock-to-output delay alone is about 40 ps, so nearly every short
path needs a buffer.

Not run
-------

Placement and routing, both corners and equivalence have been run only for
the six units of the layout results. The units above 40,000 cells have not
been laid out, and simulation of the netlists has not been run. The synthesis
figures of the other units are estimates of synthesis alone.
