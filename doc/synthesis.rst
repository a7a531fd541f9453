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
The synchronized reset of the top reaches about 360,000 asynchronous clear
pins with no buffer tree. Its recovery and removal checks are left to the
layout, where the tree is built.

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
``tools/README.rst``. The K-best search holds an array of more than 4,096
bits in flops, and the default run refuses it (see the findings below). The
figures of ``slv_kbest``, ``slv_lane`` and ``slv_top`` were therefore taken
with ``SYNTH_MEMORY_BITS=8192``, marked (a) in the table.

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
constraints. A unit whose period for speed is far below 2,713 ps can absorb
the difference between the estimate and the layout.

Logic depth counts the cells from the launching register or input buffer to
the capturing pin, including the buffers that the estimate leaves to the
layout.

Results
-------

The figures below were measured at commit ``d7539e6`` with
``make synth-unit``, ``make synth-unit SYNTH_GOAL=speed`` and ``make synth``
(the rows marked (a) with ``SYNTH_MEMORY_BITS=8192``). ``slv_top`` was not
built for speed.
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
     - 6,362
     - 1,509
     - 898
     - +21
     - +17
     - 1,193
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
   * - ``slv_kbest`` (a)
     - 405,757
     - 102,968
     - 59,315
     - +0
     - -630
     - 1,405
   * - ``slv_soft``
     - 56,668
     - 6,954
     - 7,255
     - +5
     - -353
     - 1,183
   * - ``slv_lane`` (a)
     - 595,276
     - 113,575
     - 80,878
     - +12
     - -642
     - 1,920
   * - ``slv_output``
     - 31,589
     - 8,206
     - 4,967
     - +39
     - +245
     - 914
   * - ``slv_top`` (a)
     - 1,916,398
     - 360,136
     - 300,505
     - +34
     - -986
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
     - 8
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
     - ``g_level[6].u_level.g_bank[0].u_sort.ps_tag_q[0][0]``
     - ``g_compl[5].u_compl.cp_ovf_s1[8]``
     - 39
   * - ``slv_soft``
     - ``u_llr.soft_gain_s1[9]``
     - ``u_llr.soft_pp_hi_s2[927]``
     - 41
   * - ``slv_lane``
     - ``u_qr.qr_ctrl_q[15]``
     - ``u_qr.qr_re_q[746]``
     - 48
   * - ``slv_output``
     - ``g_lane[1].u_lane.lane_rd_ptr_q[0]``
     - ``g_lane[1].u_lane.lane_slot_q[0][213]``
     - 22
   * - ``slv_top``
     - ``g_lane[1].u_lane.u_qr.qr_ctrl_q[15]``
     - ``g_lane[1].u_lane.u_qr.qr_im_q[349]``
     - 60

Open timing misses
------------------

No unit misses 2.713 ns at the slow corner by the layout estimate, so no
timing case is open. The shortest margin is that of ``slv_lane``, whose
build for speed reaches 1,920 ps.

The rotation step of the QR engine is the latest path of ``slv_qr``,
``slv_lane`` and ``slv_top``. It starts at the row control register
``qr_ctrl_q``, selects the partner row's state (``rtl/lane/slv_qr.v``, the
``g_row`` generate block), takes the direction from the leading element in
``slv_cordic_dir`` and applies two micro-rotations in ``slv_cordic_pair``
before it reaches ``qr_re_q`` and ``qr_im_q``. It runs through 48 to 60
cells and meets the clock in the balanced build. It is the first path to
check after a change to the rotation arithmetic.

Findings
--------

.. list-table::
   :header-rows: 1

   * - Unit
     - Finding
     - Effect
   * - ``slv_kbest``
     - The parent slot array ``lv_slot_keys_q`` of every level
       (``rtl/lane/slv_kbest_level.v``) holds 20 words of 240 bits, 4,800 bits
       in flops.
     - The default run refuses ``slv_kbest``, ``slv_lane`` and ``slv_top``,
       because arrays over 4,096 bits belong in the RAM wrappers. Splitting
       the array by bank gives two arrays of 2,400 bits.
   * - ``slv_kbest``
     - The index of the slot arrays (``lv_slot_*_q``, 20 entries) and of the
       three-entry ``kb_flip_*_q`` arrays in ``rtl/lane/slv_kbest.v`` can
       pass the last entry.
     - Simulation reads X there and the netlist any value. The index must be
       shown never to pass the end, by an assertion or a guard.
   * - ``slv_lane``, ``slv_dispatch``
     - The same holds for the read of ``lane_z_q`` in ``rtl/lane/slv_lane.v``
       and of ``dsp_lane_age_q`` (three entries) in
       ``rtl/front/slv_dispatch.v``.
     - As above.
   * - ``slv_top``
     - The synchronized reset drives 12,892 asynchronous clear pins with no
       buffer tree.
     - Expected before placement. Its slew and load limits are met only once
       the layout builds the tree.

Not run
-------

Placement and routing, the fast corner, hold timing, equivalence of the
netlists to the RTL and simulation of the netlists have not been run. The
figures above are estimates of synthesis alone.
