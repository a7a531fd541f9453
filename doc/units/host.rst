Host interface
==============

``slv_host`` is the APB4 slave of the block. It holds the control registers,
the event counters, the interrupt status and the three allocation tables
(shadow, pending and active, 16 entries each in flops). The register map and
the rules for accesses that meet other activity are given in the interface
document, section Registers. The allocation tables and their validation live
in the submodule ``slv_host_tables``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``slv_host``
     - address decode, PSLVERR, read data multiplexer, ALLOC_COUNT, ARM,
       SLOT_NEXT load pulse, IRQ_STATUS, IRQ_MASK, ``irq``, eight 32-bit
       counters
   * - ``slv_host_tables``
     - shadow, pending and active tables, descriptor word packing, validation,
       invalid and valid entry counts

The read data is a combinational function of PADDR and the register state, so
a read returns the state before the edge that completes it. The decode and the
table word multiplexer (16 entries by 4 words of three tables) are the deepest
path from the APB inputs.

Entries are stored in the table entry format of ``slv_alloc.vh``. The shadow
keeps only the descriptor fields. The pending and active entries add the valid
bit, and an entry that is not valid is held at all zeros.

Validation
----------

A commit can follow its capture by one cycle, so validation is done in the
capture cycle on the shadow table, which is exactly what is being copied. For
each listed entry the field checks and the comparison with the end of the
entry before it are one 10-bit addition and one comparison deep. The pass bits
are stored with the pending table, and the counts of failing and passing entries
are formed by a 16-input adder in the same cycle and stored too. The commit then
only selects entries, adds the stored failing count to counter INVALID_DESC and
copies the passing count into STATUS.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``port_en``
     - in
     - 1
     - APB enable from the reset guard, drives PREADY
   * - ``s_apb_*``
     - in, out
     -
     - APB4 slave, 12-bit address, 32-bit data
   * - ``tm_capture``, ``tm_commit``
     - in
     - 1
     - one-cycle pulses from the timing controller, never in the same cycle
   * - ``tm_pend_valid``, ``tm_act_valid``, ``tm_deferred``
     - in
     - 1
     - STATUS bits
   * - ``tm_slot_next``, ``tm_pend_slot``, ``tm_act_slot``
     - in
     - 8
     - SLOT_NEXT readback and STATUS fields
   * - ``host_armed``
     - out
     - 1
     - the ARM bit
   * - ``host_slot_load``, ``host_slot_value``
     - out
     - 1, 8
     - one-cycle load of the slot number, the cycle after a SLOT_NEXT write
   * - ``host_act_table``
     - out
     - 16 x 87
     - active table, entry ``e`` at ``[87e+86:87e]``
   * - ``ev_pulse``
     - in
     - 7
     - event pulses, indices from ``slv_events.vh``
   * - ``irq``
     - out
     - 1
     - registered interrupt

.. list-table:: Timing
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - APB write completing
     - register, counter or shadow updated
     - 0 (same edge)
   * - SLOT_NEXT write completing
     - ``host_slot_load`` high
     - 1
   * - ``tm_capture``
     - pending table readable
     - 1
   * - ``tm_commit``
     - ``host_act_table`` and ACTIVE updated
     - 1
   * - event pulse
     - counter, IRQ_STATUS and ``irq`` updated
     - 1

Verification
------------

The testbench (``dv/tests/unit/host/test_host.py``) drives ``slv_host`` alone,
one clock at a time, and compares PRDATA, PSLVERR, PREADY, ``irq``,
``host_armed``, the slot load and the whole active table with a register model
(``host_model.py``) in every cycle. The model is written from the register map
and reads addresses and field positions from ``slv_regs.vh``. The first test
goes through the cocotbext-apb master. The checker ``slv_host_chk`` is bound in
every run. It checks the APB handshake, PREADY, that ``irq`` matches the status
and mask, that ALLOC_COUNT never exceeds 16, that every valid active entry
passes the field checks and that every invalid one is zero.

.. list-table:: Results of ``cd dv && SLV_BUILD_DIR=<build> python3 -m pytest -q tests/unit/host``
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``host_reset_and_apb_master``
     - reset values, every register read and written with random PSTRB, every
       shadow word, ALLOC_COUNT above 16, writes to read-only registers, holes
       and misaligned addresses, nothing changed afterwards
     - pass
   * - ``host_port_enable``
     - no access completes while ``port_en`` is low
     - pass
   * - ``host_counter_and_irq_races``
     - counter read, clear and W1C in the cycle of an event, each interrupt bit
       masked alone
     - pass
   * - ``host_capture_commit_tables``
     - commit one cycle after capture, a count shrinking from 5 to 3, an
       unarmed slot, ARM and shadow writes in the capture cycle, a replaced
       pending table
     - pass
   * - ``host_validation_rules``
     - each validation rule alone and at its limits, ordering against invalid
       entries, sixteen random entries at one commit
     - pass
   * - ``host_random_soak``
     - 4,000 cycles of random accesses, events, captures and commits
     - pass
   * - ``host_reset_mid_traffic``
     - reset during a write with tables and counters in use, a read on the
       first ready cycle
     - pass
   * - ``test_header_matches_include``
     - every constant of ``sw/slv_regs.h`` against ``slv_regs.vh``, and every
       field mask against its shift and width
     - pass

With ``SLV_COVERAGE=1`` set for the same command, ``verilator_coverage`` reports
every line coverage point (30 of 30) and every branch point (62 of
62) of the unit covered.

The counter wrap from ``0xFFFFFFFF`` to 0 is not reached in simulation.
