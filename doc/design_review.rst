Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. Each row is a fault they showed
with its failing case, and the last column names the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A deterministic SUM bag of five rows on one rank with element 0 equal
       to 1.0 and four times 2^-24. The index-order FP32 chain gives
       0x3F800000, but four copies folded give 0x3F800001, and merging
       per-rank partials in source order breaks index order the same way.
     - high
     - In deterministic mode the rank returns every row's term unsummed, in
       index order per slot, and the host adds the bag in one FP32 chain in
       index order from a per-tenant order trace written by the splitter.
       Copies, fold and arrival-order merge stay in default mode.
     - Golden case in ``model_golden`` (the model's chain gives 0x3F800000,
       the one-rank fold 0x3F800001). Deterministic bags of every op and
       format run bit-exact end to end in ``sys_formats`` and
       ``sys_long_bag``, and random deterministic rank traffic in
       ``rank_det_random_5`` to ``rank_det_random_7``. ``sys_det_r1`` runs
       exactly this bag end to end, on one rank and over two ranks, and
       passes.
   * - R2
     - A bag's last row is still in the address generator, or its later
       bursts wait for a full read queue, when every burst counted so far has
       been added. The slot reads as complete, the host frees it, and the late
       bursts land in the next bag.
     - high
     - The last allocation of a bag's last row carries an end mark (a refused
       row sends a poison marker with the mark). A slot completes only when
       the mark has been processed and every allocation has been added.
     - ``rank_one_row_bags`` (one-row bags on two tenants, split rows, with
       the reduction checker asserting that no burst is added to an inactive
       slot) and ``rank_one_row_full_queue``, which holds the other
       subchannel's read queue full while one-row bags split across both.
       ``sys_err_r2`` runs split one-row bags of both modes end to end next
       to a tenant that keeps the other subchannel busy, and passes.
   * - R3
     - Both subchannels at 70% deliver 1.4 half-bursts per cycle into a
       return buffer with one write port.
     - high
     - Each subchannel assembles whole bursts in its own staging register, and
       whole bursts share the write port with a one-burst skid per
       subchannel.
     - ``rank_bus_busy`` on both subchannels with the read return checker
       asserting that no beat is dropped, and the unit test
       ``rank_read_return``.
   * - R4
     - Fifteen tenants at weight 15 are backlogged and a sixteenth arrives
       just after its turn. A 900-burst round plus carried deficit and queued
       bursts, or an in-order stream blocked behind one tenant's rows on one
       bank, or INT4 rows at one burst per four cycles, each exceed 1,500
       cycles to its first burst.
     - high
     - The quantum is ``weight * 2`` bursts, a newly backlogged tenant goes
       next in the round, and the scheduler picks only a tenant whose head row
       fits now in the read queues and the return buffer, with one queue entry
       reserved for every backlogged tenant holding none.
     - ``rank_first_burst`` (BF16), ``rank_first_burst_int4``,
       ``rank_first_burst_one_bank``, ``rank_first_burst_all_one_bank``
       (every tenant's rows on one bank) and ``rank_first_burst_large_rows``
       pass. The first of these to run with every row on one bank missed the
       target at 2,253 cycles, because the holder's turn drained at one burst
       per row cycle and other new tenants each took a whole quantum first.
       The fix, not reviewed by a second team: a new tenant takes one row on
       credit, new tenants go oldest first, the holder of an ordinary turn
       leaves room for the new tenant's row and is passed by it when its own
       row does not fit, and the new tenant's first burst is picked ahead of
       older misses in its read queue (bound in the control unit notes). The
       scheduler unit tests ``rank_sched_first_pick``,
       ``rank_sched_first_pick_int4``, ``rank_sched_first_pick_slow`` and
       ``rank_sched_first_pick_refill`` check the pick latency alone.
   * - R5
     - Twenty-four ranks at 70% on 256-byte rows deliver 4.2 rows per cycle
       against a four-index splitter, and small bags over 24 ranks return up
       to 6.3 chunks per cycle against a merge that took one.
     - high
     - Per-table interleave regions (one rank up to 24) and a merge that takes
       up to four chunks per cycle with the bank chosen from slot and chunk.
       Four indices per cycle stays as the host's design point.
     - The splitter rate test ``host_splitter_rate`` reports indices per
       cycle. The all-channel system run ``sys_all_channels``, outside CI
       because its build does not fit the CI time, passes and reports 1.52
       indices and 2.44 chunks per cycle in its busiest 1,024 cycles, at a
       load below the design points.
   * - R6
     - Accumulator banks asked for up to 7 accesses per cycle out of 4 by the
       read-modify-write of every burst plus a four-copy fold per chunk read
       on one-row bags.
     - high
     - The fold reads only the copies a bag touched, each word once, into a
       one-word staging register that serves the word's second chunk, and the
       write-back goes through a buffer with forwarding.
     - ``rank_bus_busy`` measures the bus with partials read concurrently,
       on four-row bags, and passes. ``rank_full_rate`` runs one- and
       two-row BF16 bags and is a known issue at 37% per data bus, because
       the host's chunk reads of each bag's FP32 partial, eight in flight per
       rank, bound the rate before the accumulator banks do.
   * - R7
     - A mid-bag tenant switch leaves an open packet of tenant 3 in channel
       queue 6 with tenant 9's entry behind it, and channel 6 stops for every
       tenant.
     - high
     - An entry of another bag, a bag end or a close marker closes the open
       packet, which goes out short under its reserved credit. The splitter
       pushes close markers on a switch.
     - Splitter unit test ``host_splitter_stall`` and system test
       ``sys_mid_bag_switch``, which passes.
   * - R8
     - An AXI read error or a teardown in the middle of a long bag leaves rank
       slots open with no last instruction and no timeout, so the completion
       never posts and teardown waits forever. Abort tenant could also
       overtake the tenant's queued packets.
     - high
     - The splitter always ends an open bag with an abort-marked bag end to
       every touched destination, under one credit per tenant and rank held
       back for it. Abort tenant goes out after the tenant's last queued
       packet and frees the tenant's slots without a last instruction.
     - Splitter unit tests ``host_splitter_errors`` and
       ``host_splitter_teardown`` end every bag. ``sys_err_axi_read`` puts
       an AXI read error in the middle of a 3,000-index bag and checks that
       every rank slot is free, every credit returned and every bag counted in
       the completion entry. ``sys_teardown`` tears a tenant down with slots
       held at both ranks of a channel, with the same checks and every bag of
       a fetched descriptor completed, and ``sys_teardown_all`` does the same
       over 24 ranks.
   * - R9
     - A bag aborted at the merge leaves its other partials alive. With a
       merge quota of 1 the 4-bit generation wraps in 16 bags and the old
       partial is accepted into a new bag, even another tenant's.
     - high
     - Each port with an unread source sends abort slot, fences that rank
       slot until the rank reports it free, and acknowledges. The merge frees
       the slot only after every acknowledgment, and chunks are matched on
       tenant as well.
     - Protocol model (``make model``) and the channel port unit tests
       ``host_chan_abort`` and ``host_chan_timeout``. ``sys_err_gen_wrap``
       runs this case at a merge quota of 1 until the aborted part's slot
       comes back to its tenant with its generation, and
       ``sys_err_stale_reuse`` after a timeout, both with every vector
       exact.
   * - R10
     - The host is reset while ranks keep their state, so credits, slots and
       generations disagree and an old partial can pass the generation check.
       A rank reset alone fails the other way.
     - high
     - Link start. The rank's status carries a reset epoch, and on its own
       reset or an epoch change the host aborts bags with state at that rank,
       sends reset rank, waits for a clean status and takes its counters as
       the credit baseline.
     - Protocol model (``make model``) and the channel port unit tests
       ``host_chan_host_reset``, ``host_chan_host_reset_traffic``,
       ``host_chan_rank_reset`` and ``host_chan_rank_reset_traffic``. System
       tests ``sys_rst_host``, ``sys_rst_rank`` and ``sys_rst_both`` (host
       reset, one rank reset, and host and rank reset together, under
       traffic) pass. Bags that reach a reset rank before its tables are
       written again are refused there and their slots freed by abort slot,
       which ``rank_invalid_table`` checks at the rank.

Second review
-------------

A second review of the plan found six more faults.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A long deterministic bag is merged while it is still being split. Its
       first term comes back poisoned, the merge aborts the bag and frees the
       slot, and another tenant's bag takes it. The splitter, never told,
       later writes the first bag's source set into the reused slot.
     - high
     - A poisoned or timed-out term stops the bag at the splitter
       (``mg_sp_stop``). The merge slot stays allocated until the splitter's
       abort-marked bag end arrives with the final source set, and only then
       is every source fenced and the slot freed. The merge checker asserts
       that no slot is freed while the order unit still holds it.
     - ``sys_err_poison_splitting`` poisons the first term of a 2,000-index
       bag while it is split, next to a second tenant at a merge quota of 4,
       and passes. ``sys_det_ecc_first_split`` does the same to a
       5,000-index bag next to a tenant at a merge quota of 1. The poisoned
       bag aborts alone and the test passes.
   * - S2
     - Fifteen tenants with 64-byte rows keep both read queues full down to
       the reserved entries, and a tenant with 1 KiB rows never finds the 16
       free entries its row needs.
     - high
     - A tenant whose row is short of shared queue or return space keeps its
       turn until the row fits. A tenant blocked only by its own term places
       is skipped.
     - ``rank_large_row_share`` (a 1 KiB tenant and a 64-byte tenant at equal
       weight, both backlogged). ``sys_det_slow_reader`` holds a
       deterministic tenant on its own term places next to a default-mode
       tenant at equal weight, which keeps 0.90 of the bursts.
   * - S3
     - Reset gives the reset epoch the same value every time, so a rank reset
       between two polls goes unseen.
     - high
     - The epoch field is a link tag chosen by the host, never zero, written
       by reset rank and cleared to zero by a rank reset. A zero or changed
       tag restarts the link.
     - ``host_chan_rank_reset``, ``host_chan_rank_reset_traffic`` and
       ``host_chan_host_reset_traffic``.
   * - S4
     - One tenant, a 2,000-index deterministic bag with index 0 on rank A and
       the rest on rank B. The one-entry packet for A stays open, the merge
       waits for term 0, B fills, and the splitter stalls with no tenant to
       switch to.
     - high
     - A bag that stalls for any reason closes its open packets, at once when
       it waits for resources and after 7 cycles when no index has arrived.
     - Splitter unit test ``host_splitter_det``, and end to end
       ``sys_det_one_tenant_2000``, which passes.
   * - S5
     - Two tenants that empty and refill their FIFOs in turn are each placed
       next in the round on every refill, so an always-backlogged tenant is
       never reached.
     - medium
     - The deficit is signed. A newly backlogged tenant takes an early turn
       only when it owes nothing, and its debt is kept while it is idle.
     - ``rank_reentry``.
   * - S6
     - The rank raises released at its PREA without waiting for tRP, and the
       host's own commands before a grant are unknown to the rank's timers.
     - high
     - Released rises tRP after the later PREA. The controller grants a
       window only with every bank precharged and its own intervals expired,
       as the interface specification states.
     - ``rank_window_handover`` (the controller model issues its own commands
       between windows and the device model checks both), ``rank_window_close``.

Merge forwarding and side-by-side deterministic bags
----------------------------------------------------

The same-address forward path of the merge and the bag windows of the
deterministic order unit were reviewed from the requirements, the
architecture and the merge notes before their RTL was tested. Row M8 was
found when the unit was tested.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Chunk c of a fresh slot comes from two ports in one cycle, and the
       younger is accepted three cycles later for a forward. If the written
       bit were set by the write in s6, the younger chunk would take -0.0 and
       overwrite the older partial. A teardown that frees a slot while its
       last update is in the adder would likewise let that write mark chunk c
       as written for the next bag on the slot, which would then add its
       first chunk to another tenant's sum.
     - high
     - The written bit is set in s1 when the first update of a chunk in the
       bag is accepted, cleared at bag start and never set by the write in
       s6, which is how the RTL already worked. The notes say so, and the
       checker's first-update flags are set at acceptance in the same way.
     - ``a_no_lost_update``, which compares every adder operand with -0.0 or
       the previous sum of its address, on in every system test run.
   * - M2
     - A bag is stopped while some of its indices are between selection and
       the trace write. If those entries reached the trace after the bag end,
       the next bag of the tenant would read them as its own and grant terms
       of fenced rank slots, and the tenant would hang.
     - high
     - The notes require every trace entry of a bag to arrive before its bag
       end and after its bag start. The splitter meets this because it writes
       the trace at its commit stage, where a stopped bag's later items are
       dropped. The checker asserts that a trace write names a tenant with an
       open deterministic bag (``a_trace_write_open``) and that a tenant's
       deterministic bag starts only after the previous one ended
       (``a_det_start_closed``).
     - ``sys_det_ecc_first_split`` and ``sys_err_poison_splitting`` stop a
       bag in the middle of its split with these assertions on.
   * - M3
     - An empty deterministic bag would reach the writer both directly and
       through its context's pop, and a late pop could hand a reused slot to
       the writer before its bag is complete.
     - medium
     - None needed in the RTL. A deterministic slot is handed to the writer
       only after its pop, empty or not. The notes now say so.
     - ``sys_det_repeat_empty``.
   * - M4
     - A flagged term or a timeout report arrives in the cycle of its bag's
       end. The end moved the slot to collecting and dropped the cause, so
       the bag could be written as good with the poisoned term left out.
     - medium
     - The slot now moves to abort at that end with the flag's or the
       report's cause (``cnmp_host_mg_slots``). A stop for a slot that is not
       the splitter's open bag is already ignored by the splitter.
     - No test yet places a flagged term exactly in the bag-end cycle.
   * - M5
     - The ninth bag of a tenant enters the ring in the cycle its bag end
       arrives. The end search covers only contexts already in the ring, so
       the context would never see its end and would read the next bag's
       entries.
     - medium
     - The entering context takes a bag end of the same cycle directly, as
       the RTL does. The notes say so.
     - ``host_merge_det_window``, in which 20 bags entered the ring in the
       cycle of their own end (counted by ``cnmp_host_mg_det_chk``), each
       checked against the checker's copy of the trace.
   * - M6
     - An entry is read in the cycle its stage word is written to the trace
       RAM, and the RAM returns the entry of the previous lap.
     - low
     - None needed in the RTL. The stage is the source while the tenant's
       write position is in its word, which includes the cycle of the RAM
       write. The notes say so.
     - ``sys_det_long_spread`` and ``sys_det_one_tenant_2000``, whose bags
       read entries as soon as they are written.
   * - M7
     - Seven contexts of a tenant wait on a rank whose window is closed, and
       the eighth has a ready term. The tenant offers its contexts in turn,
       so the ready term waits up to seven cycles for every grant.
     - low
     - An offered context whose term count is zero is parked and left out
       of its tenant's offers until a nonzero flag of its destination rises
       (``cnmp_host_mg_det``). The seven contexts on the closed window are
       then offered once each, and the ready term is granted within four
       cycles. Contexts on one busy rank are still offered in turn, which
       the notes list under the limits.
     - ``host_merge_det_park`` (longest wait 4 cycles, 7 on the order unit
       before parking) and ``a_parked_not_ready`` of the order checker. With
       the merge's port buffers the test measures 5 cycles from the port
       handshake and is a listed known issue.
   * - M8
     - A term is granted shortly before its bag fails on a flagged chunk, a
       timeout report, an abort-marked end or a teardown. Its chunks that
       arrive afterwards are dropped and counted as stale, as the interface
       specification requires, but the merge testbench allowed such a drop
       only once the stop or the abort had reached the ports. With terms of
       several bags in flight this happens often, and ``host_merge_stop``,
       ``host_merge_teardown`` and ``host_merge_random_a`` failed on the
       stale drop count.
     - low
     - No change in the RTL. The testbench now allows a dropped term chunk
       of any deterministic bag that fails, as it already did for default
       bags.
     - ``host_merge_stop``, ``host_merge_teardown``, ``host_merge_random_a``.

Merge write buffer and lane pick
--------------------------------

The write buffer of the merge slot banks and the lane pick that skips taken
banks were reviewed from the merge notes before their RTL was tested, and the
pick again once it ran.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A lane's port holds a chunk for bank 3 while a lane that picks earlier
       takes bank 3 in every cycle where this lane is not first. The later
       picks skip bank 3 and still move the round-robin pointer, so in the
       cycles where the lane is first the pointer can always point past the
       waiting port, which then waits without bound.
     - medium
     - Only the first lane's pick, which is plain round robin over the
       candidates, moves the pointer (``cnmp_host_mg_in``). A port that stays
       a candidate is then taken within three turns of its lane.
     - ``a_port_wait_bound`` of the merge checker (1,024 cycles), bound in
       the merge unit and system testbenches. The longest wait in the merge
       unit tests is 39 cycles. No test builds the adversarial case itself.
   * - W2
     - Bank 5 holds a sum of slot 20 in its entry, a lane reads bank 5 in
       s1 and a sum of slot 37 arrives in s6 in the same cycle. The bank can
       take neither write, and the entry holds only one.
     - high
     - The selection holds back a read of a bank whose entry will be full in
       the next cycle while an update of another word of that bank is in s5
       (``add_in_wb_block``). A sum of the held word replaces the entry.
     - ``a_wb_no_overflow`` and ``a_wb_write_owed`` of the add checker. A
       copy with the hold-back removed fails ``host_merge_rate``.
   * - W3
     - A chunk is accepted five cycles after the previous chunk of its
       address, which the bank write in s6 used to prevent. Its read in s1
       meets that sum in s6, the sum goes to the entry, and the bank returns
       the word without it. The writer's read meets the same case when the
       last update of its word is in s6.
     - high
     - A read of a word whose newest value is in the entry takes the entry in
       s2, selected in s1 from the entry and the s6 sum. Lanes and writer
       share the per-bank select.
     - ``a_wb_read_newest`` of the add checker and ``a_no_lost_update``. A
       copy without the entry select fails ``host_merge_rate``.

Registered pick of the rank scheduler
-------------------------------------

The registered scheduler pick and the accounting of the pick in flight were
reviewed from the requirements and the rank control notes before their RTL
was tested. Cases worked through without a fault were back to back picks of
one tenant with one, two and three rows queued, a deterministic ring with one
place left under two and three picks in a row, read queue and return buffer
counts with one entry left next to reservations for others, a tenant newly
backlogged during another tenant's pick in flight, deficits across a pick in
flight, a flush in the pick cycle, an abort marker loaded next to a row pick
of its tenant, a discarded head and an end-only head with a pick in flight, a
head picked in the cycle of its abort, a packet accepted in the cycle of its
tenant's pick, a marker due for a slot that a last chunk read frees, and the
pick rate after an address generator stall. The table keeps every case that
was reported.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Two packets are queued and a pop meets an accepted arrival. As the
       notes gave the copy refill, next takes the stale third copy instead of
       the arriving packet, so a later pick reads the wrong packet's length
       and the rest of that packet is lost.
     - high
     - The notes had the rule wrong, and the RTL already loads the copies by
       the rule now written under Write side: on a pop, next takes third
       only when three or more packets were queued, and the input register
       otherwise. The next flags are computed from the value that the next
       copy takes.
     - ``a_next_entry`` and ``a_third_entry`` of the mailbox checker in every
       rank and system test, and the same equalities in
       ``formal-rank_mailbox_entries`` (bounded, depth 8), which reaches a pop
       and an arrival with two packets queued.
   * - P2
     - A flush in the pick cycle drops the pick, but in the next cycle the
       tenant's head was not on its last row, so as written it is still
       ready after and is picked again for an empty FIFO.
     - medium
     - None needed in the RTL. Both cases of the "after" flags need a
       nonzero FIFO count, which is zero in the cycle after a flush. The
       notes now say so.
     - ``a_pick_has_row`` and ``a_pick_outcome`` of the mailbox checker, and
       ``a_pick_has_row`` in ``formal-rank_mailbox_flags`` (bounded, depth
       8).
   * - P3
     - Nothing in the listed checkers compares the "after" flags or the
       third copy with a lookup or bounds a ring, so a ``next_fits`` that left
       out the term in flight would put a third term into a full ring
       unseen.
     - medium
     - The decoder checker asserts that every pick carried out was offered
       in its pick cycle, that it finds a row or marker of the cost charged,
       that a deterministic row finds a place for its term, that no ring
       passes 64 halves and that a drop is neither a row nor a marker. The
       five flags are compared with a lookup, and the third copy with its
       flop entry. The candidate clause is gone from the notes.
     - The decoder and mailbox checkers in every rank and system test, and
       ``a_pick_cost``, ``a_ring_bound`` and the flag equalities in
       ``formal-rank_mailbox_flags``.
   * - P4
     - A pick is carried out in the cycle of an abort tenant of its tenant,
       so a pop and a flush meet on one FIFO, and the notes do not say
       whether the popped packet is credited twice.
     - low
     - None needed in the RTL. The flush adds the count from before the
       pop and the pop adds nothing, and the flush clears the per-slot counts
       of the tenant's slots. The notes now say so. The row still leaves,
       ahead of the slot's abort marker.
     - ``rank_abort`` and ``sys_teardown`` with the credit and queued-count
       checks of the testbenches. No test forces the meeting itself.
   * - P5
     - A weight-1 tenant of 1 KiB rows takes its first row on credit
       (deficit -32) and the pick is dropped by a flush. Restarted soon
       after, it is no longer new and waits more than 10,000 cycles for its
       first burst behind 15 backlogged tenants.
     - low
     - The scheduler registers the deficit charge of each pick and gives it
       back on ``mbx_sched_cancel`` while the tenant has no row to offer, so
       the deficit ends between its old value and zero and the tenant is new
       again when it next becomes backlogged.
     - ``rank_sched_first_pick_drop`` (first pick dropped, tenant back 1 to
       50 cycles later, first pick within 1,500 cycles). A copy without the
       give-back fails it at 6,000 cycles. ``formal-rank_sched_deficit``
       keeps the deficit bounds with drops allowed.
   * - P6
     - The rule that makes the pick in flight a marker pick named neither
       the cycle nor the tenant, and one reading sends a marker for a row
       pick made before the marker was on offer.
     - low
     - None needed in the RTL. A loaded marker is new for exactly the next
       cycle, and the pick in flight is a marker pick exactly when the
       marker of its own tenant is on offer and not new. The notes now state
       that rule.
     - ``a_pick_cost`` and ``a_marker_held`` of the decoder checker, and
       ``a_pick_cost`` in ``formal-rank_mailbox_flags``.
   * - P7
     - The first-burst bound counted 14 reserved return buffer entries,
       but the turn holder holds a reserve too, so a 1 KiB newcomer with 15
       others needs 31 entries and 124 cycles, not 120.
     - low
     - The notes now give 124 cycles. The return buffer still does not set
       the bound.
     - ``rank_first_burst_int4`` and ``rank_sched_first_pick_int4``.
