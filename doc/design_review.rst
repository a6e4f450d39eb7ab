Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. The plan was fixed as
below. The last column names the test or run that covers each row, or says
that none exists yet.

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
       the one-rank fold 0x3F800001). The system test of this bag does not
       exist yet, and random deterministic rank bags run in ``rank_random_2``,
       which is on the known-issues list.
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
       slot). It does not force the other subchannel's queue full.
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
     - ``rank_first_burst`` (BF16) and ``rank_first_burst_int4`` pass.
       ``rank_first_burst_one_bank`` is on the known-issues list. The
       scheduler unit tests ``rank_sched_first_pick`` and
       ``rank_sched_first_pick_int4`` check the pick latency alone.
   * - R5
     - Twenty-four ranks at 70% on 256-byte rows deliver 4.2 rows per cycle
       against a four-index splitter, and small bags over 24 ranks return up
       to 6.3 chunks per cycle against a merge that took one.
     - high
     - Per-table interleave regions (one rank up to 24) and a merge that takes
       up to four chunks per cycle with the bank chosen from slot and chunk.
       Four indices per cycle stays as the host's design point.
     - The splitter rate test ``host_splitter_rate`` reports indices per
       cycle. The all-channel system throughput run does not exist yet.
   * - R6
     - Accumulator banks asked for up to 7 accesses per cycle out of 4 by the
       read-modify-write of every burst plus a four-copy fold per chunk read
       on one-row bags.
     - high
     - The fold reads only the copies a bag touched, each word once, into a
       one-word staging register that serves the word's second chunk, and the
       write-back goes through a buffer with forwarding.
     - ``rank_bus_busy`` measures the bus with partials read concurrently,
       on four-row bags. The one- and two-row bag variant does not exist yet.
   * - R7
     - A mid-bag tenant switch leaves an open packet of tenant 3 in channel
       queue 6 with tenant 9's entry behind it, and channel 6 stops for every
       tenant.
     - high
     - An entry of another bag, a bag end or a close marker closes the open
       packet, which goes out short under its reserved credit. The splitter
       pushes close markers on a switch.
     - Splitter unit test ``host_splitter_stall``. The system test does not
       exist yet.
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
       ``host_splitter_teardown`` end every bag. The system tests do not
       exist yet.
   * - R9
     - A bag aborted at the merge leaves its other partials alive. With a
       merge quota of 1 the 4-bit generation wraps in 16 bags and the old
       partial is accepted into a new bag, even another tenant's.
     - high
     - Each port with an unread source sends abort slot, fences that rank
       slot until the rank reports it free, and acknowledges. The merge frees
       the slot only after every acknowledgment, and chunks are matched on
       tenant as well.
     - Protocol model (``make model``). No system test yet.
   * - R10
     - The host is reset while ranks keep their state, so credits, slots and
       generations disagree and an old partial can pass the generation check.
       A rank reset alone fails the other way.
     - high
     - Link start. The rank's status carries a reset epoch, and on its own
       reset or an epoch change the host aborts bags with state at that rank,
       sends reset rank, waits for a clean status and takes its counters as
       the credit baseline.
     - Protocol model (``make model``). No system test yet.
