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
       and four times 2^-24. The index-order chain gives 0x3F800000, four
       folded copies give 0x3F800001, and a source-order merge of partials
       breaks index order too.
     - high
     - In deterministic mode the rank returns every term unsummed in index
       order, and the host adds the bag in one FP32 chain following the
       splitter's order trace. Copies, fold and arrival-order merge remain
       for default mode.
     - Golden case in ``model_golden``, ``sys_det_r1`` on one and two ranks,
       ``sys_formats``, ``sys_long_bag``, ``rank_det_random_5`` to ``_7``
   * - R2
     - The bag's last row is still in the address generator, or its bursts
       wait on a full read queue, when every burst counted so far is added.
       The slot reads complete and late bursts land in the next bag.
     - high
     - The last allocation of the bag's last row carries an end mark (a
       refused row sends a poisoned marker with it). A slot completes when
       the mark is processed and every allocation is added.
     - ``rank_one_row_bags``, ``rank_one_row_full_queue``, ``sys_err_r2``
   * - R3
     - Both subchannels at 70% deliver 1.4 half-bursts per cycle into a
       return buffer with one write port.
     - high
     - Each subchannel assembles whole bursts in its own staging register,
       and whole bursts share the write port with a one-burst skid each.
     - ``rank_bus_busy`` with no dropped beat asserted, ``rank_read_return``
   * - R4
     - Fifteen tenants at weight 15 are backlogged and a sixteenth arrives
       just after its turn. A 900-burst round with carried deficit, a stream
       blocked behind one bank, or INT4 rows at one burst per four cycles
       each exceed 1,500 cycles to its first burst.
     - high
     - Quantum of ``weight * 2`` bursts, a newly backlogged tenant goes next,
       and only a tenant whose head row fits now is picked, with one queue
       entry reserved per backlogged tenant holding none. A new tenant also
       takes one row on credit, new tenants go oldest first, the turn holder
       leaves room for the newcomer's row, and the new tenant's first burst
       passes older misses in its read queue. This second part has had no
       separate review.
     - ``rank_first_burst`` and its ``_int4``, ``_one_bank``,
       ``_all_one_bank`` and ``_large_rows`` variants,
       ``rank_sched_first_pick`` and its ``_int4``, ``_slow`` and
       ``_refill`` variants
   * - R5
     - Twenty-four ranks at 70% on 256-byte rows deliver 4.2 rows per cycle
       against a four-index splitter, and small bags return up to 6.3 chunks
       per cycle against a one-chunk merge.
     - high
     - Per-table interleave regions of 1 to 24 ranks and a merge that takes
       up to four chunks per cycle, bank chosen from slot and chunk. Four
       indices per cycle is the host design point.
     - ``host_splitter_rate``, ``host_merge_rate``, ``sys_all_channels`` and
       ``sys_all_channels_rate`` (outside CI)
   * - R6
     - Read-modify-write of every burst plus a four-copy fold per chunk read
       ask up to 7 accumulator accesses per cycle of 4 on one-row bags.
     - high
     - The fold reads only touched copies, each word once, into a staging
       register that serves the word's second chunk. Write-back goes through
       a forwarding buffer.
     - ``rank_bus_busy`` with concurrent chunk reads. ``rank_full_rate`` is a
       known issue, bound by the host's chunk reads, not the banks.
   * - R7
     - A tenant switch mid-bag leaves tenant 3's open packet in channel
       queue 6 with tenant 9's entry behind it, and channel 6 stops.
     - high
     - An entry of another bag, a bag end or a close marker closes the open
       packet short under its reserved credit. The splitter pushes close
       markers on a switch.
     - ``host_splitter_stall``, ``sys_mid_bag_switch``
   * - R8
     - An AXI read error or teardown mid-bag leaves rank slots open with no
       last instruction and no timeout, so nothing completes. Abort tenant
       could also pass the tenant's queued packets.
     - high
     - The splitter ends every open bag with an abort-marked end to each
       touched destination, under one credit per tenant and rank held back.
       Abort tenant follows the tenant's last queued packet and frees its
       slots without a last instruction.
     - ``host_splitter_errors``, ``host_splitter_teardown``,
       ``sys_err_axi_read``, ``sys_teardown``, ``sys_teardown_all``
   * - R9
     - A bag aborted at the merge leaves its other partials alive. At merge
       quota 1 the 4-bit generation wraps in 16 bags and an old partial is
       taken into a new bag, even another tenant's.
     - high
     - Each port with an unread source sends abort slot, fences the rank slot
       until the rank shows it free, and acknowledges. The merge frees the
       slot after every acknowledgment and matches chunks on tenant too.
     - ``make model``, ``host_chan_abort``, ``host_chan_timeout``,
       ``sys_err_gen_wrap``, ``sys_err_stale_reuse``
   * - R10
     - The host is reset while ranks keep state, so credits, slots and
       generations disagree and an old partial passes the generation check.
       A rank reset alone fails the other way.
     - high
     - Link start. On its own reset or a changed status epoch the host aborts
       bags with state at the rank, sends reset rank, waits for a clean
       status and takes its counters as the credit baseline.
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
     - A long deterministic bag is merged while still being split. Its first
       term is poisoned, the merge frees the slot, another tenant takes it,
       and the splitter later writes the first bag's source set into it.
     - high
     - A poisoned or timed-out term stops the bag at the splitter
       (``mg_sp_stop``). The slot stays allocated until the abort-marked bag
       end brings the final source set, and only then is every source fenced
       and the slot freed.
     - ``sys_err_poison_splitting``, ``sys_det_ecc_first_split``
   * - S2
     - Fifteen tenants of 64-byte rows keep both read queues full down to the
       reserved entries, and a 1 KiB tenant never finds its 16 entries.
     - high
     - A tenant short of shared queue or return space keeps its turn until
       its row fits. A tenant blocked only by its own term places is skipped.
     - ``rank_large_row_share``, ``sys_det_slow_reader``
   * - S3
     - Reset gives the epoch the same value every time, so a rank reset
       between two polls is missed.
     - high
     - The epoch is a host-chosen nonzero link tag, written by reset rank and
       cleared by a rank reset. A zero or changed tag restarts the link.
     - ``host_chan_rank_reset`` and ``_traffic``,
       ``host_chan_host_reset_traffic``
   * - S4
     - One tenant, a 2,000-index deterministic bag with index 0 on rank A and
       the rest on B. A's one-entry packet stays open, the merge waits for
       term 0, B fills and the splitter stalls.
     - high
     - A stalled bag closes its open packets, at once when it waits for
       resources and after 7 cycles when no index has arrived.
     - ``host_splitter_det``, ``sys_det_one_tenant_2000``
   * - S5
     - Two tenants that empty and refill in turn are each placed next on
       every refill, so a backlogged tenant is never reached.
     - medium
     - Signed deficit. A newly backlogged tenant takes an early turn only
       when it owes nothing, and keeps its debt while idle.
     - ``rank_reentry``
   * - S6
     - The rank raises released at its PREA without tRP, and the
       controller's own commands before a grant are unknown to its timers.
     - high
     - Released rises tRP after the later PREA, and the controller grants
       only with every bank precharged and its own intervals expired.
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
     - Chunk c of a fresh slot comes from two ports in one cycle and the
       younger is taken three cycles later as a forward. A written bit set by
       the s6 write would give it -0.0 and overwrite the older partial, and a
       teardown free during the last add would mark chunk c written for the
       next bag.
     - high
     - The written bit is set in s1 when the chunk's first update is
       accepted, cleared at bag start and never set by the s6 write. The RTL
       already did this. The checker sets its first-update flags the same way.
     - ``a_no_lost_update`` in every system test
   * - M2
     - A bag is stopped with indices between selection and the trace write.
       Entries written after its end would be read by the tenant's next bag,
       which would grant terms of fenced slots and hang.
     - high
     - Every trace entry of a bag must arrive after its start and before its
       end. The splitter writes the trace at commit, where a stopped bag's
       later items are dropped.
     - ``a_trace_write_open``, ``a_det_start_closed`` in
       ``sys_det_ecc_first_split`` and ``sys_err_poison_splitting``
   * - M3
     - An empty deterministic bag would reach the writer directly and through
       its context's pop, and a late pop could hand a reused slot over early.
     - medium
     - No RTL change. A deterministic slot goes to the writer only after its
       pop, empty or not.
     - ``sys_det_repeat_empty``
   * - M4
     - A flagged term or timeout report arrives in its bag's end cycle. The
       end moved the slot to collecting and dropped the cause, so the bag
       could be written without the poisoned term.
     - medium
     - The slot moves to abort at that end with the flag's or report's cause
       (``cnmp_host_mg_slots``).
     - No test places a flagged term exactly in the bag-end cycle.
   * - M5
     - A tenant's ninth bag enters the ring in the cycle its end arrives. The
       end search covers only contexts already in the ring, so the context
       reads the next bag's entries.
     - medium
     - The entering context takes a same-cycle bag end directly, as the RTL
       does.
     - ``host_merge_det_window``
   * - M6
     - An entry is read in the cycle its stage word is written to the trace
       RAM, which returns the previous lap's entry.
     - low
     - No RTL change. The stage is the source while the write position is in
       its word, including the RAM write cycle.
     - ``sys_det_long_spread``, ``sys_det_one_tenant_2000``
   * - M7
     - Seven contexts wait on a rank with a closed window and the eighth has a
       ready term. Contexts are offered in turn, so every grant of the ready
       term waits up to seven cycles.
     - low
     - A context offered with a zero term count is parked until a nonzero
       flag of its destination rises (``cnmp_host_mg_det``). Contexts on one
       busy rank are still offered in turn.
     - ``host_merge_det_park``, ``a_parked_not_ready``
   * - M8
     - A term is granted shortly before its bag fails. Its later chunks are
       dropped as stale, as specified, but the testbench allowed that only
       after the stop had reached the ports, and three merge tests failed on
       the stale count. Found in unit test.
     - low
     - No RTL change. The testbench allows a dropped term chunk of any failed
       deterministic bag, as for default bags.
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
     - A port holds a chunk for bank 3 while an earlier lane takes bank 3
       whenever this lane is not first. Skipping picks still move the
       pointer, so the port can wait without bound.
     - medium
     - Only the first lane's plain round-robin pick moves the pointer
       (``cnmp_host_mg_in``), so a waiting port is taken within three turns
       of its lane.
     - ``a_port_wait_bound`` (1,024 cycles) in the merge and system
       testbenches. No test builds the adversarial case.
   * - W2
     - Bank 5 holds a sum of slot 20 in its entry, a lane reads bank 5 in s1
       and a sum of slot 37 arrives in s6. The bank takes neither write and
       the entry holds one.
     - high
     - A read of a bank whose entry will be full next cycle is held back
       while an update of another word of that bank is in s5
       (``add_in_wb_block``). A sum of the held word replaces the entry.
     - ``a_wb_no_overflow``, ``a_wb_write_owed``. A copy without the
       hold-back fails ``host_merge_rate``.
   * - W3
     - A chunk is accepted five cycles after the previous one of its address.
       Its s1 read meets that sum in s6, the sum goes to the entry and the
       bank returns the word without it. The writer's read has the same case.
     - high
     - A read of a word whose newest value is in the entry takes the entry in
       s2, selected in s1 from the entry and the s6 sum. Lanes and writer
       share the per-bank select.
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
     - Two packets are queued and a pop meets an arrival. By the refill rule
       as written, next takes the stale third copy, so a later pick reads
       the wrong length and loses the rest of the packet.
     - high
     - The rule was wrong in the notes, not in the RTL. On a pop, next takes
       third only with three or more packets queued, else the input
       register, and the next flags follow the value next takes.
     - ``a_next_entry``, ``a_third_entry``,
       ``formal-rank_mailbox_entries`` (bounded, depth 8)
   * - P2
     - A flush in the pick cycle drops the pick, and the head, not on its
       last row, still reads ready and is picked for an empty FIFO.
     - medium
     - No RTL change. Both cases of the after flags need a nonzero FIFO
       count, which is zero after a flush.
     - ``a_pick_has_row``, ``a_pick_outcome``,
       ``formal-rank_mailbox_flags`` (bounded, depth 8)
   * - P3
     - No checker compares the after flags or the third copy with a lookup
       or bounds a ring, so a ``next_fits`` without the term in flight would
       put a third term in a full ring unseen.
     - medium
     - The decoder checker asserts that every pick carried out was offered,
       finds a row or marker of its charged cost, finds a term place, that no
       ring passes 64 halves and that a drop is neither row nor marker. The
       five flags and the third copy are compared with a lookup.
     - Decoder and mailbox checkers, ``a_pick_cost``, ``a_ring_bound`` in
       ``formal-rank_mailbox_flags``
   * - P4
     - A pick is carried out in the cycle of an abort tenant of its tenant,
       so a pop and a flush meet on one FIFO and the credit count was not
       defined.
     - low
     - No RTL change. The flush adds the count from before the pop, the pop
       adds nothing, and the row leaves ahead of the slot's abort marker.
     - ``rank_abort``, ``sys_teardown``. No test forces the meeting.
   * - P5
     - A weight-1 tenant of 1 KiB rows takes its first row on credit
       (deficit -32) and a flush drops the pick. Back soon after, it is no
       longer new and waits over 10,000 cycles behind 15 tenants.
     - low
     - The charge of each pick is registered and given back on
       ``mbx_sched_cancel`` while the tenant has no row, so the tenant is new
       again at its next backlog.
     - ``rank_sched_first_pick_drop`` (fails without the give-back),
       ``formal-rank_sched_deficit``
   * - P6
     - The rule that makes the pick in flight a marker pick named neither
       cycle nor tenant, and one reading sends a marker for an earlier row
       pick.
     - low
     - No RTL change. A loaded marker is new for the next cycle only, and the
       pick in flight is a marker pick when its tenant's marker is on offer
       and not new.
     - ``a_pick_cost``, ``a_marker_held``, ``formal-rank_mailbox_flags``
   * - P7
     - The first-burst bound counted 14 reserved return buffer entries, but
       the turn holder holds one too, so a 1 KiB newcomer with 15 others
       needs 31 entries and 124 cycles.
     - low
     - The bound is 124 cycles. The return buffer still does not set it.
     - ``rank_first_burst_int4``, ``rank_sched_first_pick_int4``
