Centaury-NMP architecture
=========================

Centaury-NMP splits an embedding-bag call in two. The host merge reducer
(``cnmp_host_top``) fetches a tenant's descriptor with its index, offset and
weight arrays, sends each index to the rank that holds its row, and merges the
partial sums that come back. A rank engine (``cnmp_rank_top``) in each DDR5
buffer chip gathers rows from its own DRAM over two subchannels, reduces them
per bag and keeps the partial until the host reads it. Both run on one
533 MHz clock with one asynchronous reset, and there is no other clock domain.

.. code-block:: text

    tenant rings   +----------------------- cnmp_host_top -----------------------+
    doorbell AXI ->| regs  desc_fetch -> splitter -> chan_port x12 <-> DDR5 ctrl |<-> ranks
    APB ---------->|        ^  AXI4 512b master  <-  merge <- chunks             |   (2 per channel)
                   +---------------------------------------------------------------+
                   +------------------------ cnmp_rank_top ---------------------------+
    packet port -->| mailbox -> sched -> addr_gen -> dram_sched x2 -> DRAM cmd x2     |
    window ------->| regs      result <- reduce <- read_return (ECC, buffer) <- data  |
                   +-------------------------------------------------------------------+

Tenants are kept apart at every shared resource. Each tenant has a weight,
quotas of merge slots and rank slots, its own mailbox region at each rank, its
own table descriptors with bounds and its own error log. Rank slots and merge
slots are reserved before any index is dispatched, so a partial always has a
home and one tenant cannot stall another.

Sizes
-----

=========================================== ========================================================
Item                                        Value
=========================================== ========================================================
Tenants, submission rings, completion rings 16 each
Channels, ranks per channel                 12, 2 (24 destinations)
Merge slots                                 256 of 1 KiB, named by an 8-bit slot and a 4-bit
                                             generation
Rank bag slots                              32 per rank, assigned by the host
Table descriptors                           64 at the host, 64 at each rank
Row size                                    64 B to 1,024 B in steps of 64 B, one row in one rank
dim                                         16 to 256, a multiple of 16
Bag length                                  0 to 65,535 indices
DRAM per subchannel                         8 bank groups of 4 banks, 64 B per burst over two cycles
Read queue                                  48 entries per subchannel
Accumulators                                128 KiB (32 slots, 4 copies, 256 FP32)
=========================================== ========================================================

Units
-----

The rank engine takes instruction packets into per-tenant mailbox FIFOs in one
shared SRAM and schedules tenants by deficit round robin on bursts. A tenant is
picked only when its head row fits in both read queues and the return buffer,
so nothing downstream is refused. The address generator checks bounds and
ownership and splits rows into bursts, and one FR-FCFS DRAM scheduler per
subchannel issues them inside the granted window. Read return corrects ECC and
buffers whole bursts. The 32-lane reduction adds row ``j`` of a bag into
accumulator copy ``j mod 4``, and the result unit folds the copies when the
host reads a chunk.

The host fetches descriptors and prefetches their arrays for 16 rings. The
splitter maps up to four indices per cycle to their ranks, reserves a merge
slot and a rank slot at every destination before dispatch, and decides every
packet boundary under mailbox credits. Each of the 12 channel ports packs
packets, polls rank status and reads partials. The merge adds up to four
chunks per cycle into 256 slots and writes the finished vectors and the
completion entries.

FP32 addition does not associate, so a bag whose terms sit on several ranks
cannot be summed in index order by the ranks. In deterministic mode every rank
returns each row's term unsummed and in index order, and the merge adds the
bag's terms in one chain following the order trace that the splitter wrote.
Parallelism comes from many bags in flight.

Flow control
------------

* The host never backpressures AXI R or channel responses, and the rank never
  backpressures packet writes or DRAM data, because space for each transfer is
  reserved before it is requested.
* Inside the rank the only backpressure runs from the reduction to the read
  side of the return buffer, which always drains because every burst holds its
  entry before it is queued.
* Wide selects (the 48-entry FR-FCFS, the merge input pick, 32-slot status)
  are flop-based and may take two stages.
* An FP32 multiply takes three stages and an FP32 add three, SRAM outputs are
  registered, and configuration fans out from local registered copies.

Every RAM sits behind ``cnmp_ram_1rw`` or ``cnmp_ram_1r1w``. RAM contents are
not reset, so every valid bit lives in reset flops. The RAMs and their ASAP7
tiling are listed in "RAM wrappers, FIFOs and arbiters", section "ASAP7
mapping".
