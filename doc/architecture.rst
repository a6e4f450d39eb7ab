Centaury-NMP architecture
=========================

Centaury-NMP splits an embedding-bag call in two. The host merge reducer
(``cnmp_host_top``) fetches a tenant's descriptor with its index, offset and
weight arrays, sends each index to the rank that holds its row, and merges
the partial sums that come back. A rank engine (``cnmp_rank_top``) sits in
each DDR5 buffer chip, gathers rows from its own DRAM over two subchannels,
reduces them per bag and keeps the partial until the host reads it. Both run
on one 533 MHz clock with one asynchronous reset, and there is no other clock
domain.

.. code-block:: text

    tenant rings   +----------------------- cnmp_host_top -----------------------+
    doorbell AXI ->| regs  desc_fetch -> splitter -> chan_port x12 <-> DDR5 ctrl |<-> ranks
    APB ---------->|        ^  AXI4 512b master  <-  merge <- chunks             |   (2 per channel)
                   +---------------------------------------------------------------+
                   +------------------------ cnmp_rank_top ---------------------------+
    packet port -->| mailbox -> sched -> addr_gen -> dram_sched x2 -> DRAM cmd x2     |
    window ------->| regs      result <- reduce <- read_return (ECC, buffer) <- data  |
                   +-------------------------------------------------------------------+

We keep tenants apart at every shared resource. Each tenant has a weight,
quotas of merge slots and rank slots, its own mailbox region at each rank, its
own table descriptors with bounds and its own error log. Rank slots and merge
slots are reserved before any index is dispatched, so a partial always has a
home and one tenant cannot stall another.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Tenants, submission rings, completion rings
     - 16 each
   * - Channels, ranks per channel
     - 12, 2 (24 destinations)
   * - Merge slots
     - 256 of 1 KiB, named by an 8-bit slot and a 4-bit generation
   * - Rank bag slots
     - 32 per rank, assigned by the host
   * - Table descriptors
     - 64 at the host, 64 at each rank
   * - Row size
     - 64 B to 1,024 B in steps of 64 B, one row in one rank
   * - dim
     - 16 to 256, a multiple of 16
   * - Bag length
     - 0 to 65,535 indices
   * - DRAM per subchannel
     - 8 bank groups of 4 banks, 64 B per burst over two cycles
   * - Read queue
     - 48 entries per subchannel
   * - Accumulators
     - 128 KiB (32 slots, 4 copies, 256 FP32)

Rank engine
-----------

* The mailbox writes instruction packets into per-tenant FIFOs held in one
  1R1W SRAM of 128 packets, each tenant in its own programmed region. A
  packet's row cost is looked up when it is written, so the scheduler sees
  the cost of every head row. Control packets act on arrival.
* The tenant scheduler runs deficit round robin on bursts with a quantum of
  ``weight * 2``. A newly backlogged tenant goes next, and a tenant is picked
  only if its head row fits in both read queues and the return buffer, with
  one entry held for every other backlogged tenant that holds none.
* The decoder expands the picked packet at one row per cycle. The address
  generator checks ownership and bounds, splits rows into bursts through the
  programmed address map, allocates a return buffer entry for each burst
  before it is queued, and marks the last allocation of a bag. A refused row
  sends a poison marker instead of reads.
* Each subchannel has a DRAM scheduler with a 48-entry queue, FR-FCFS with a
  row-hit cap of four and all nine timing parameters. A shared window
  controller stops activates on a close request, waits for tRAS, issues PREA
  on both subchannels and reports the window released.
* Read return corrects one bit and flags two in every 40-bit beat, assembles
  whole bursts and writes them into the 128-entry return buffer. Default-mode
  bursts leave in any order, deterministic ones in allocation order.
* The reduction has 32 FP32 lanes for unpack, dequantization, weight multiply
  and add. Each bag has four accumulator copies (row ``j`` to copy
  ``j mod 4``) to hide the adder latency, and a write-back buffer with
  forwarding covers read-after-write hazards.
* The result unit answers status and chunk reads. A chunk read folds the
  touched copies as ``(c0 + c1) + (c2 + c3)``, and reading the last chunk
  frees the slot.

Host
----

* Descriptor fetch keeps the 16 ring states, picks tenants by weighted round
  robin, checks each descriptor and prefetches offsets, indices and weights
  into a 32 KiB buffer of per-tenant regions. Up to 32 AXI reads are
  outstanding, each landing in space reserved at issue.
* The bag splitter takes bags of one tenant at a time, allocates a merge slot
  and generation at bag start, maps up to four indices per cycle through the
  per-table interleave, allocates a rank slot at each destination on its
  first index, and decides packet boundaries with one mailbox credit per
  packet. One credit per tenant and rank is held back so a bag can always be
  ended.
* Each of the 12 channel ports packs entries into packets, keeps one ordered
  stream per rank, polls rank status while it has work, returns credits and
  forwards partials or terms to the merge, with a timeout per rank slot from
  its bag end.
* The merge keeps 256 slots in 16 single-port banks, takes up to four chunks
  per cycle, drops any chunk whose tenant, generation, source or chunk index
  does not match, adds in FP32 and writes each finished vector, through the
  MEAN division where asked. Completion entries post in descriptor order per
  tenant.

Deterministic mode
------------------

FP32 addition does not associate, so a bag whose terms sit on several ranks
cannot be summed bit-exactly in index order by the ranks. In deterministic
mode every rank returns each row's term unsummed and in index order, and the
merge adds the bag's terms in one chain following the order trace that the
splitter wrote. Parallelism comes from many bags in flight.

Flow control
------------

* Wide selects (the 48-entry FR-FCFS, the merge input arbitration, 32-slot
  status) are flop-based and may take two stages.
* The host never backpressures AXI R or channel responses, and the rank never
  backpressures packet writes or DRAM data, because space for each transfer
  is reserved before it is requested.
* Inside the rank the only backpressure runs from the reduction to the read
  side of the return buffer, which always drains because every burst holds
  its entry before it is queued.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organization
     - Ports
   * - Host merge slots
     - 256 KiB
     - 16 banks of 256 x 512 bits
     - single-port
   * - Host prefetch buffer
     - 32 KiB
     - 2 banks of 256 x 512 bits (indices, and offsets with weights), in
       per-tenant regions
     - 1R1W
   * - Host order trace
     - 20 KiB
     - 16 tenants x 1,024 entries of 10 bits, 2048 x 80 bits
     - 1R1W
   * - Host chunk buffers
     - 13.4 KiB
     - 12 channel ports x 16 x 573 bits
     - 1R1W
   * - Rank accumulators
     - 128 KiB
     - 4 banks, each two halves of 256 x 512 bits
     - single-port
   * - Rank return buffer
     - 8 KiB
     - 128 x 512 bits
     - 1R1W
   * - Rank mailbox
     - 10 KiB
     - 128 x 640 bits
     - 1R1W

Every RAM sits behind ``cnmp_ram_1rw`` or ``cnmp_ram_1r1w``. Simulation uses
the behavioral models in ``rtl/common/ram_model``, and synthesis uses the
variant in ``syn/asap7/ram``, which tiles arrays over 4,096 bits onto the
ASAP7 fakeram7 and fakeregfile macros. RAM contents are not reset, so every
valid bit lives in reset flops.

Timing
------

An FP32 multiply takes three stages and an FP32 add three, SRAM outputs are
registered, and configuration fans out from local registered copies.
