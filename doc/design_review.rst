Design review
=============

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - R1
     - Deterministic SUM bag of five rows on one rank, element 0 equal to 1.0
       and four times 2^-24. The index-order chain gives 0x3F800000 and four
       folded copies 0x3F800001.
     - high
     - The rank returns every term unsummed in index order, and the host adds
       them in one chain along the splitter's order trace.
     - Golden case in ``model_golden``, ``sys_det_r1`` on one and two ranks,
       ``sys_formats``, ``sys_long_bag``, ``rank_det_random_5`` to ``_7``
   * - R2
     - Every burst counted so far is added while the last row is still in the
       address generator, so the slot reads complete and late bursts land in
       the next bag.
     - high
     - An end mark on the last allocation of the bag's last row. A slot
       completes when the mark is processed and every allocation is added.
     - ``rank_one_row_bags``, ``rank_one_row_full_queue``, ``sys_err_r2``
   * - R3
     - Both subchannels at 70% deliver 1.4 half-bursts per cycle into a
       return buffer with one write port.
     - high
     - Whole bursts are assembled per subchannel and share the write port
       with a one-burst skid each.
     - ``rank_bus_busy`` with no dropped beat asserted, ``rank_read_return``
   * - R4
     - Fifteen tenants at weight 15 are backlogged and a sixteenth arrives
       after its turn. A 900-burst round, a stream blocked behind one bank or
       INT4 rows each exceed 1,500 cycles to its first burst.
     - high
     - Quantum of ``weight * 2`` bursts, a new tenant goes next, only a head
       row that fits is picked, and one queue entry is reserved per
       backlogged tenant. Not reviewed separately: a new tenant
       takes one row on credit, oldest first, the turn holder leaves room for
       it, and its first burst passes older misses.
     - ``rank_first_burst`` and its ``_int4``, ``_one_bank``,
       ``_all_one_bank`` and ``_large_rows`` variants,
       ``rank_sched_first_pick`` and its ``_int4``, ``_slow`` and
       ``_refill`` variants
   * - R5
     - Twenty-four ranks at 70% deliver 4.2 rows per cycle to a four-index
       splitter and up to 6.3 chunks per cycle to a one-chunk merge.
     - high
     - Interleave regions of 1 to 24 ranks per table, and a four-chunk merge.
       Four indices per cycle is the host design point.
     - ``host_splitter_rate``, ``host_merge_rate``, ``sys_all_channels`` and
       ``sys_all_channels_rate`` (outside CI)
   * - R6
     - Read-modify-write plus a four-copy fold per chunk read ask 7
       accumulator accesses per cycle of 4 on one-row bags.
     - high
     - The fold reads each word once, all four copies at one address, into a
       staging register that serves the word's second chunk, and write-back
       goes through a forwarding buffer. Untouched copies are not skipped at
       the banks, so one-row bags at 70% ask about 3.5 accesses per cycle.
     - ``rank_bus_busy``, and ``rank_full_rate`` (a known issue)
   * - R7
     - A tenant switch mid-bag leaves an open packet in a channel queue with
       another tenant's entry behind it, and the channel stops.
     - high
     - Another bag's entry, a bag end or a close marker sends the open packet
       short, and the splitter pushes close markers on a switch.
     - ``host_splitter_stall``, ``sys_mid_bag_switch``
   * - R8
     - An AXI read error or teardown mid-bag leaves rank slots open with no
       last instruction, so nothing completes, and abort tenant could pass
       queued packets.
     - high
     - Every open bag ends with an abort-marked end on a held-back credit, and
       abort tenant follows the last queued packet.
     - ``host_splitter_errors``, ``host_splitter_teardown``,
       ``sys_err_axi_read``, ``sys_teardown``, ``sys_teardown_all``
   * - R9
     - A bag aborted at the merge leaves its other partials alive, and at
       merge quota 1 the generation wraps in 16 bags and takes one into a new
       bag.
     - high
     - Ports send abort slot, fence until the rank shows the slot free, and
       acknowledge. The merge frees after every acknowledgment and matches
       chunks on tenant too.
     - ``make model``, ``host_chan_abort``, ``host_chan_timeout``,
       ``sys_err_gen_wrap``, ``sys_err_stale_reuse``
   * - R10
     - A host reset while ranks keep state leaves credits, slots and
       generations out of step, and a rank reset alone fails the other way.
     - high
     - Link start with a status epoch, reset rank, a clean status and a
       credit baseline from it.
     - ``make model``, ``host_chan_host_reset`` and ``_traffic``,
       ``host_chan_rank_reset`` and ``_traffic``, ``sys_rst_host``,
       ``sys_rst_rank``, ``sys_rst_both``, ``rank_invalid_table``

Second plan review
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - S1
     - A long deterministic bag's first term is poisoned while it is split.
       The merge frees the slot, another tenant takes it, and the splitter
       later writes the old bag's sources into it.
     - high
     - ``mg_sp_stop`` stops the bag at the splitter, and the slot is freed
       only after the abort-marked end brings the final source set.
     - ``sys_err_poison_splitting``, ``sys_det_ecc_first_split``
   * - S2
     - Fifteen tenants of 64-byte rows keep the read queues full, and a 1 KiB
       tenant never finds its 16 entries.
     - high
     - A tenant short of shared space keeps its turn until its row fits, and
       one blocked only by its own term places is skipped.
     - ``rank_large_row_share``, ``sys_det_slow_reader``
   * - S3
     - The epoch has the same value after every reset, so a rank reset
       between polls is missed.
     - high
     - A nonzero host-chosen link tag, cleared by a rank reset.
     - ``host_chan_rank_reset`` and ``_traffic``,
       ``host_chan_host_reset_traffic``
   * - S4
     - A 2,000-index deterministic bag with index 0 alone on rank A. A's
       packet stays open, the merge waits for term 0 and the splitter stalls.
     - high
     - A stalled bag closes its open packets, at once or after 7 cycles
       without an index.
     - ``host_splitter_det``, ``sys_det_one_tenant_2000``
   * - S5
     - Two tenants refilling in turn always go next, so a backlogged tenant
       is never reached.
     - medium
     - Signed deficit, an early turn only without debt, debt kept while
       idle.
     - ``rank_reentry``
   * - S6
     - Released rises at PREA without tRP, and the controller's commands are
       unknown to the rank's timers.
     - high
     - Released rises tRP after the later PREA, and the controller grants only
       with its own intervals expired.
     - ``rank_window_handover``, ``rank_window_close``

Merge forwarding and deterministic bags
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - M1
     - Chunk c of a fresh slot comes from two ports at once and the younger
       is forwarded three cycles later. A written bit set by the s6 write
       would overwrite the older partial, or mark chunk c written for the
       next bag after a teardown free.
     - high
     - The written bit is set in s1 at the first accepted update and cleared
       at bag start, as the RTL already did.
     - ``a_no_lost_update`` in every system test
   * - M2
     - A bag stops with indices between selection and trace write. Entries
       written after its end would be read by the next bag, which would hang.
     - high
     - Trace entries must arrive between bag start and end, which the
       splitter meets by writing at commit.
     - ``a_trace_write_open``, ``a_det_start_closed`` in
       ``sys_det_ecc_first_split`` and ``sys_err_poison_splitting``
   * - M3
     - An empty deterministic bag could reach the writer twice, and a late pop
       could hand a reused slot over early.
     - medium
     - No RTL change. The slot goes to the writer only after its pop.
     - ``sys_det_repeat_empty``
   * - M4
     - A flagged term or timeout report in the bag-end cycle lost its cause,
       so the bag could be written without the poisoned term.
     - medium
     - The slot moves to abort with that cause (``cnmp_host_mg_slots``).
     - No test places a flagged term exactly in the bag-end cycle.
   * - M5
     - A ninth bag enters the ring in the cycle of its end, which the end
       search misses, so it reads the next bag's entries.
     - medium
     - No RTL change. The entering context takes a same-cycle end.
     - ``host_merge_det_window``
   * - M6
     - An entry read in the cycle its word is written returns the previous
       lap's entry.
     - low
     - No RTL change. The stage word is the source in that cycle.
     - ``sys_det_long_spread``, ``sys_det_one_tenant_2000``
   * - M7
     - Seven contexts wait on a closed window, so the eighth's ready term
       waits up to seven cycles for each grant.
     - low
     - A context with a zero count is parked until its destination's flag
       rises (``cnmp_host_mg_det``).
     - ``host_merge_det_park``, ``a_parked_not_ready``
   * - M8
     - A term granted just before its bag fails has its chunks dropped as
       stale, which the testbench did not allow. Found in unit test.
     - low
     - No RTL change. The testbench allows such drops.
     - ``host_merge_stop``, ``host_merge_teardown``, ``host_merge_random_a``

Merge write buffer and lane pick
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - W1
     - An earlier lane takes the bank a port waits for whenever its lane is
       not first, and skipping picks move the pointer, so the port can wait
       without bound.
     - medium
     - Only the first lane's pick moves the pointer (``cnmp_host_mg_in``).
     - ``a_port_wait_bound`` (1,024 cycles) in the merge and system
       testbenches. No test builds the adversarial case.
   * - W2
     - A bank's write buffer entry is full, a lane reads the bank in s1 and a
       sum of another word arrives in s6, with room for neither.
     - high
     - Such a read is held back while an update of another word of the bank
       is in s5 (``add_in_wb_block``).
     - ``a_wb_no_overflow``, ``a_wb_write_owed``. A copy without the
       hold-back fails ``host_merge_rate``.
   * - W3
     - A chunk accepted five cycles after the previous one of its address
       reads the bank while that sum goes to the write buffer entry.
     - high
     - Such a read takes the entry in s2. Lanes and writer share the select.
     - ``a_wb_read_newest``, ``a_no_lost_update``. A copy without the select
       fails ``host_merge_rate``.

Registered scheduler pick
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - P1
     - With two packets queued a pop meets an arrival, and the refill rule as
       written takes the stale third copy.
     - high
     - No RTL change. On a pop, next takes third only with three or more
       packets queued.
     - ``a_next_entry``, ``a_third_entry``,
       ``formal-rank_mailbox_entries`` (bounded, depth 8)
   * - P2
     - After a flush in the pick cycle the head still reads ready and is
       picked for an empty FIFO.
     - medium
     - No RTL change. The after flags need a nonzero FIFO count.
     - ``a_pick_has_row``, ``a_pick_outcome``,
       ``formal-rank_mailbox_flags`` (bounded, depth 8)
   * - P3
     - No checker compares the after flags or third copy with a lookup, so a
       wrong ``next_fits`` would overfill a ring unseen.
     - medium
     - The decoder checker compares the flags and third copy with a lookup
       and asserts every pick's offer, cost, term place and ring bound.
     - Decoder and mailbox checkers, ``a_pick_cost``, ``a_ring_bound`` in
       ``formal-rank_mailbox_flags``
   * - P4
     - A pick meets an abort tenant of its tenant, so a pop and a flush meet
       on one FIFO.
     - low
     - No RTL change. The flush credits the count from before the pop.
     - ``rank_abort``, ``sys_teardown``. No test forces the meeting.
   * - P5
     - A weight-1 tenant's first row on credit (deficit -32) is flushed, and
       back soon after it waits over 10,000 cycles behind 15 tenants.
     - low
     - The charge is given back on ``mbx_sched_cancel``, so the tenant is new
       again.
     - ``rank_sched_first_pick_drop`` (fails without the give-back),
       ``formal-rank_sched_deficit``
   * - P6
     - The marker pick rule named neither cycle nor tenant.
     - low
     - No RTL change. The pick in flight is a marker pick when its tenant's
       marker is on offer and not new.
     - ``a_pick_cost``, ``a_marker_held``, ``formal-rank_mailbox_flags``
   * - P7
     - The first-burst bound missed the turn holder's reserve, so a 1 KiB
       newcomer needs 31 entries and 124 cycles.
     - low
     - The bound is 124 cycles, still not set by the return buffer.
     - ``rank_first_burst_int4``, ``rank_sched_first_pick_int4``

Charge in flight of the rank scheduler
--------------------------------------

The scheduler charges a pick one cycle late from its pick register and decides
on effective values that net out the charge in flight. Rows C4 and later are
cases that were worked without a fault and that a named test covers.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - C1
     - In the cycle of a drop the notes gave two rules for the next count. Read
       one way, each dropped 16-burst row leaks 16 entries of every read queue.
     - low
     - No RTL change. The notes now give one rule. The effective value has no
       cancel term, and the next value adds back the cost of a dropped pick.
     - ``rank_sched_first_pick_drop``, ``formal-rank_sched_credits``
   * - C2
     - A turn start that adds the quantum to the stored deficit of a tenant
       with its own pick in flight gives it an extra row, and no check fails.
     - low
     - The scheduler checker keeps a shadow deficit per tenant from the rules
       and asserts that every effective deficit equals it.
     - ``a_deficit_shadow`` in every scheduler checker. A copy with the slip
       fails ``rank_sched_rate``.
   * - C3
     - A newcomer with one row of debt is picked on credit and flushed while
       its abort marker is loaded. The marker counts as a row, so the charge
       is kept, and back later the tenant waits for its place in the round.
     - medium
     - Open. The whole-rank timing and netlist were made on the present RTL,
       so the fix waits for the next change of the scheduler. It gives the charge of a dropped pick back in every
       case and clamps only a tenant with no row. The test waits 11,134
       cycles against 1,500 and is listed as a known issue.
     - ``rank_sched_first_pick_drop_marker``
   * - C4
     - Drop in the cycle of a return.
     - none
     - Counts equal those of a charge in the pick cycle.
     - ``rank_sched_first_pick_drop``
   * - C5
     - Turn switch in the cycle after the holder's charge.
     - none
     - The next holder picks on its own quantum.
     - ``rank_sched_rate_turns``
   * - C6
     - Picks, shares and pick rate against the scheme without a charge in
       flight.
     - none
     - Every figure of these tests equals that of the scheme before.
     - ``rank_sched_fair``, ``rank_fairness``, ``rank_pick_rate``

Rotated accumulator placement
-----------------------------

Copy ``c`` of word ``w`` of slot ``s`` is placed in bank ``(c + w + s) mod 4``
at address ``8s + w``, so the bursts of one row and the same row of bags that
advance together fall on different banks. The rows below are the faults found
when the change was worked through before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A1
     - A forward compare that mixes the bank of one stage with the copy of
       another loses a term, and ``a_read_newest`` passes, because the shadow
       is written at the push and a forwarded read is not checked.
     - low
     - The assertion compares the operand that the lane adds, against the
       push of the same slot, copy, word and half in that cycle or else the
       shadow.
     - ``a_read_newest`` in every reduction checker, ``rank_reduce_hazard``
   * - A2
     - One-word rows (64-byte BF16 at ``dim`` 32, FP32 at ``dim`` 16) of 32
       bags whose slot ``s`` is ``s`` rows behind slot 0 put every read of a
       round on one bank. With bags of 32 rows the reduction takes 0.642
       bursts per cycle in either format, at 0.7 offered and at one burst
       per cycle.
     - low
     - No fixed placement avoids it, and the requirement's target is on
       256-byte rows. Listed as a known issue.
     - ``rank_reduce_skew`` (known to fail)
   * - A3
     - The change note said that an INT parameter burst makes no bank access.
       An INT8 table at ``dim`` 48 with one burst per row issues two
       read-modify-writes for its parameter burst.
     - low
     - No RTL change. A parameter burst that holds elements is placed like
       any data burst, and the notes say so.
     - ``rank_formats``, ``rank_row_sizes``
   * - A4
     - The notes still said that a copy is a bank and that the result port
       carries the copies in copy order.
     - low
     - The notes give the bank order of the result port and the fold's
       rotation.
     - none (documents)
   * - A5
     - 256-row bags of 16 tenants with every mailbox FIFO full, the load that
       missed the bus target with one copy per bank.
     - none
     - By count every bank stays under one access per cycle (0.35 at the
       busiest), and the bus measures 74.6% and 75.1%.
     - ``rank_bus_busy_long``

Registered busy flag of the channel port
----------------------------------------

The slot table's busy flag, which starts and stops a rank's status polls, is
registered, because the path from the slot states through the poll decision,
the request select and back into the slot table and the read places missed the
clock. A poll can then start one cycle later after a slot leaves free, and one
more can go out in the cycle after the last slot is free. The change was worked
through the RTL for a slot opened as a poll falls due, the last slot freed at
poll intervals 1 and 16, a link restart and a link done in the same cycle, a
teardown and a register read waiting on a status, credits outstanding with no
slot in use, the timeout bound and a host reset.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - B1
     - The channel port note said that a status is issued ``POLL_INTERVAL``
       cycles after the previous one while a slot is in use. With a register
       read finished by a status at cycle t and a bag opened in the same
       cycle, the next status goes at t+2, 17 cycles after the previous one at
       an interval of 16.
     - low
     - No RTL change. The note says that a slot counts as work one cycle late
       at both ends. Nothing is lost, because the bag's first packet goes out
       in that cycle instead.
     - none (documents), every ``host_chan_`` and system test
