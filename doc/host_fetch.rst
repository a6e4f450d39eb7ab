Host descriptor fetch and registers
===================================

The descriptor fetch (``cnmp_host_desc_fetch``) reads each tenant's
descriptors, prefetches the offset, index and weight arrays into a 32 KiB
buffer and presents one head item per tenant to the splitter. The registers
(``cnmp_host_regs``) hold the APB map, the tenant configuration and the error
logs, and decode the doorbell slave. Their ports are the ``regs`` and ``df``
signals of the host unit interfaces, with ``s_apb``, ``s_axi_db`` and ``irq``
for the registers and the ``m_axi`` read channels for the fetch.

Descriptor fetch
----------------

====================== =============================================================================
Module                 Work
====================== =============================================================================
``cnmp_host_df_rings`` ring heads, descriptor reads and check, the read slot's descriptor of each
                        tenant in flops and the next in a RAM, ``SQ_HEAD``
``cnmp_host_df_axi``   weighted AR arbitration, 32 read IDs, R path into the buffer
``cnmp_host_df_pf``    offset, index and weight streams, reservations, drains and restarts
``cnmp_host_df_items`` item builder and the per-tenant head item queues
====================== =============================================================================

Reads
~~~~~

Every tenant offers at most one registered read request per cycle. It is a
descriptor read when the tenant is enabled, its ring is not empty and fewer
than two of its descriptors await completion (``mg_df_cpl_valid``), and
otherwise the first of its offset, weight and index streams with data left
and ring space. A weighted round robin (``TCFG`` weight) picks one request per
cycle among tenants below their ``AXI_RD_CAP`` and gives it the lowest free ID
of 32. A tenant is skipped in the cycle after its issue, when its
registered request is stale. A stream waits until 8 lines (at most half
its ring) are free, to avoid one-beat reads. A tenant whose ``AXI_RD_CAP`` is
0, the reset value, issues no read.

An R beat is written straight into buffer space reserved at issue, so
``m_axi_rready`` is tied high. Reads of one stream are linked in issue order,
and a beat of the oldest read makes its line readable at once. An R beat with ``rresp`` other than OKAY
marks its stream, and no line at or past it in stream order becomes readable.

Prefetch buffer
~~~~~~~~~~~~~~~

The buffer is two ``cnmp_ram_1r1w`` banks of 256 x 512 bits, and line ``L`` is
row ``L/2`` of bank ``L mod 2``. The even lines of a tenant's ``PREFETCH``
region form its index ring in bank 0. The odd lines form its offset ring and,
for WSUM, its weight ring in bank 1, so the item builder reads an index line
and a weight line in the same cycle.

======= =======================================================
Ring    Lines (``n`` odd lines in the region)
======= =======================================================
index   every even line of the region
offsets ``max(1, n/4)`` odd lines for WSUM, all ``n`` otherwise
weights the remaining odd lines, WSUM only
======= =======================================================

A region must hold at least 4 lines and end inside the buffer, or every
descriptor of the tenant is refused with ``CAUSE_DESC``. Regions of different
tenants must not overlap.

The offset stream of a descriptor covers ``bags + 1`` entries. The index and
weight streams start at the first offset and read up to the larger of the last
offset that has arrived in order and the end of the current bag. A bag that
does not start where the previous good bag ended restarts both streams at its
first offset. A restart and the start of a descriptor wait until no read of
the tenant is outstanding, because the rings of bank 1 are laid out again for
each descriptor.

Items
~~~~~

The item builder serves one tenant per cycle by round robin over two stages,
reading both banks in g0 and building and pushing the item in g1. An
``ITEM_IDX`` takes up to four pairs and stops at the end of the bag and of the
current lines. An ``ITEM_BAG`` blocks its tenant for one cycle, because its
length is known only in g1. Each tenant has a three-entry head queue in flops,
so a new head is present in the cycle after a pop.

Descriptors and errors
~~~~~~~~~~~~~~~~~~~~~~

A descriptor is checked as it lands (op, format and dim against the host
table, dim range, table valid and owned, pointer alignment, and the prefetch
region). ``SQ_HEAD`` counts descriptors whose data has arrived, in ring order,
so software may reuse every ring entry below it. ``desc_index`` is the ring
position.

Each tenant has two descriptor slots. The read slot's descriptor is held in
flops and the other in a RAM word, which moves into the flops in the cycle
after a retire, so the next descriptor is offered one cycle after the retire.
A descriptor checked in the retire cycle into the slot that becomes current
goes straight to the flops, because the RAM read of that cycle returns the old
word.

.. list-table::
   :header-rows: 1

   * - Case
     - Items
     - ``df_regs_err``
   * - malformed descriptor
     - ``ITEM_DESC`` with error and ``CAUSE_DESC``, nothing more
     - ``CAUSE_DESC``
   * - decreasing offsets, bag over 65,535
     - ``ITEM_BAG`` with error and ``CAUSE_OFFSETS`` or ``CAUSE_BAG_LEN``, no
       ``ITEM_IDX``
     - none, the merge logs the aborted bag
   * - AXI error on the descriptor read
     - ``ITEM_DESC`` without error, then ``ITEM_END`` with error
     - ``CAUSE_AXI_RD``
   * - AXI error on offsets
     - ``ITEM_BAG`` with error and ``CAUSE_AXI_RD``, then ``ITEM_END`` with
       error
     - ``CAUSE_AXI_RD``, once
   * - AXI error on indices or weights
     - ``ITEM_IDX`` with error, ``last`` and ``CAUSE_AXI_RD``, then
       ``ITEM_END`` with error
     - ``CAUSE_AXI_RD``, once
   * - teardown
     - an open bag gets ``ITEM_IDX`` with error and ``CAUSE_TEARDOWN``, the
       descriptor ``ITEM_END`` without error, and a descriptor read but not
       announced ``ITEM_DESC`` and ``ITEM_END`` at once
     - none

An AXI error is reported only when the builder needs the failed line, so an
error on data read ahead and dropped by a restart has no effect. Under
teardown no read is issued for the tenant and its reads drain.
``df_regs_tenant_idle`` is set when the tenant has no descriptor, no queued
item and no read outstanding.

Registers
---------

The map comes from ``cnmp_host_regs_pkg``, and the error logs, bag counters
and ``IRQ_STATUS`` sit in ``cnmp_host_regs_log``. A read is decoded in the APB
setup cycle and registered, so ``pready`` is always high and every transfer
takes two cycles. A write merges the strobed bytes into the value read in its
setup cycle, and ``pslverr`` is never set. Two rules of the interface
specification map onto unit signals:

* a ``RANK_REG_CTRL`` go is taken only while not busy and pulses
  ``regs_cp_rreg_valid`` in the next cycle, and busy holds until
  ``cp_regs_rreg_done`` of channel ``dest/2``, which for a read also loads
  ``RANK_REG_RDATA``;
* ``ERR_DESC`` takes the ring position from a ``df`` error, and for an ``mg``
  error the position kept from ``sp_regs_desc_*`` for its descriptor slot.

The doorbell slave (``cnmp_host_regs_db``) takes one write burst and one read
burst at a time, with beat addresses following the burst type. A beat
addressed to bytes 0 to 3 of page ``t`` writes the strobed bytes of the tail,
other beats are dropped, and every response is OKAY. Reads return the tail at
bytes 0 to 3 and 0 elsewhere.

Checks and tests
----------------

``cnmp_host_desc_fetch_chk`` asserts at most 32 reads outstanding, each tenant
within ``AXI_RD_CAP`` and the sum equal to the IDs in use, no R beat without a
reserved read, ``rlast`` on the counted last beat, every buffer write inside
its read's ring, AR stable while stalled, INCR bursts inside a 4 KiB page,
``m_axi_rready`` high, pops only of valid and stable heads, and 1 to 4 pairs
per clean ``ITEM_IDX``. ``cnmp_host_df_rings_chk`` keeps both slots of every
tenant as written and asserts that the offered descriptor is the read slot's,
that a moved descriptor is offered in the next cycle, that a check never lands
on a held slot, and that no retire or check of the same tenant meets a move.
``cnmp_host_regs_chk`` asserts the APB and doorbell handshakes, OKAY
responses, ``irq``, the interrupt bit of every error and completion, and the
rank access request, issued only from idle with busy held until done.

The testbench in ``dv/unit/host_desc_fetch`` drives the fetch from a splitter
model that pops random tenants and an AXI memory with random AR backpressure,
latency and R beats interleaved across IDs. A failing beat returns inverted
data, so data taken from it is caught. A merge model posts each completion up
to 40 cycles after the descriptor's last item, and a third descriptor
announced before a completion fails the test. Indices and weights are
compared as one sequence per bag, because item boundaries are free. Every test
runs on seeds 1 and 7.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``host_desc_fetch_basic``
     - 2 tenants, 12 descriptors of short bags
   * - ``host_desc_fetch_random``
     - 16 tenants with random weights, caps, rings and regions, long bags,
       misaligned arrays, 60% AR ready, 70% R valid, 50% pops
   * - ``host_desc_fetch_errors``
     - every refusal rule, decreasing offsets, bags past 65,535, AXI errors on
       descriptors, offsets and indices
   * - ``host_desc_fetch_offsets_error``
     - six descriptors of 40 bags with the second of three offset lines
       failing, every index read checked against the end that the first line
       covers
   * - ``host_desc_fetch_offsets_split``
     - offsets two lines before a 4 KiB boundary, so three lines take two
       reads, the second line failing. Whichever read returns first, the index
       stream must not pass the offsets of the first line
   * - ``host_desc_fetch_teardown``, ``host_desc_fetch_reset``
     - teardown of one tenant of four inside 3,000-index bags, and reset under
       traffic
   * - ``host_desc_fetch_rate``
     - one tenant, four bags of 4,000 indices, latency 30, pops every cycle.
       At least 3.6 indices per cycle for SUM and 3.0 for WSUM with weights
       misaligned against the indices
   * - ``host_regs_directed``
     - reset values, unmapped reads, masks and strobes, read-only registers,
       log, interrupts, counters, link up, teardown, rank access, doorbell
       bursts with backpressure
   * - ``host_regs_errlog``, ``host_regs_irq``
     - errors of one and two tenants in one cycle, clear against set, then
       random events, masks and clears against a log model, ``irq`` compared
       every cycle
   * - ``host_regs_rank_access``
     - 88 accesses to every destination answered after 1 to 40 cycles, writes
       and a done of another channel while busy, absent ranks
   * - ``host_regs_header``
     - every macro and enumerator of ``include/cnmp_regs.h`` through DPI-C
       against ``cnmp_host_regs_pkg`` and the ``cnmp_pkg`` codes and layouts
   * - ``host_regs_doorbell_bursts``
     - WRAP writes and reads of 2, 4, 8 and 16 words at every start offset,
       then 120 random INCR, FIXED and WRAP bursts of 1, 2 and 4 byte beats
       with random strobes. The expected tail follows the AXI4 beat addresses,
       computed in the testbench
