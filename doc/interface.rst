Centaury-NMP interface specification
====================================

The host merge reducer (``cnmp_host_top``) reads each tenant's descriptors and
arrays over AXI4 and sends every index through a channel port to the rank that
holds its row. The rank engine (``cnmp_rank_top``) in each DDR5 buffer chip
gathers and reduces the rows and holds the partial until the host reads it.
``rtl/common/cnmp_pkg.sv`` holds every width, code and packed struct named
here, and the two must agree.

Conventions
-----------

* Both variants run on one clock ``clk`` of 533 MHz (1,876 ps) and one
  active-low asynchronous reset ``rst_n``, released inside each top through
  ``cnmp_rst_sync``. Inputs are sampled and outputs driven on the rising edge.
* The host's ``rst_n`` also resets its AXI4 interconnect, the doorbell and APB
  masters, and they leave reset together.
* Multi-byte fields in memory, packets and DRAM rows are little-endian. Byte
  ``k`` of a 64-byte payload is bits ``[8k+7:8k]``.
* A valid with no ready has no backpressure, and the sender guarantees room
  as stated for each port.
* Struct fields are listed from bit 0 upward. Reserved fields are written as
  zero and ignored on read.

Rank engine ports
-----------------

============================ === ======================= ===========================================
Port                         Dir Width                   Meaning
============================ === ======================= ===========================================
``clk``, ``rst_n``           in  1                       clock and asynchronous active-low reset
``ctl_rank_pkt_wr_valid``    in  1                       packet write, never backpressured
``ctl_rank_pkt_wr_hdr``      in  128 (``pkt_hdr_t``)     packet header
``ctl_rank_pkt_wr_payload``  in  512                     packet payload
``ctl_rank_pkt_rd_valid``    in  1                       read request, never backpressured
``ctl_rank_pkt_rd_req``      in  11 (``pkt_rd_req_t``)   status read or chunk read (slot, chunk)
``rank_ctl_pkt_rsp_valid``   out 1                       one response per read request, in request
                                                          order
``rank_ctl_pkt_rsp_hdr``     out 128 (``rsp_hdr_t``)     response header
``rank_ctl_pkt_rsp_payload`` out 512                     status or 16 FP32 of a chunk
``ctl_rank_win_grant``       in  1                       window granted (level)
``ctl_rank_win_close``       in  1                       close request (level, only while granted)
``rank_ctl_win_released``    out 1                       rank holds no window (level, high out of
                                                          reset)
``rank_dram_cmd_valid``      out 2                       one command per subchannel and cycle
``rank_dram_cmd``            out 2 x 29 (``dram_cmd_t``) op, bank group, bank, row, column
``dram_rank_rd_valid``       in  2                       read data valid per subchannel
``dram_rank_rd_data``        in  2 x 320                 eight 40-bit beats per cycle
============================ === ======================= ===========================================

Packet port
~~~~~~~~~~~

The host DDR5 controller carries each packet as one write burst to the rank's
reserved window. A write is accepted in the cycle ``ctl_rank_pkt_wr_valid`` is
high, at most one per cycle, and is handled in arrival order. A read request
is accepted in the cycle ``ctl_rank_pkt_rd_valid`` is high. Its response is on
``rank_ctl_pkt_rsp_*`` for exactly one cycle, in request order, at most
``PKT_RD_LATENCY_MAX`` (32) cycles after the request. The host keeps at most
``PKT_RD_OUTSTANDING`` (8) reads in flight per rank.

A read request is ordered after every packet written in an earlier cycle and
before a packet written in the same cycle. A status read therefore shows the
slot of every earlier ``first`` packet as taken and counts every earlier
instruction packet in its tenant's FIFO, even one cycle after the write. A
completion or a term shows only once its rows have been reduced.

This order governs what a read shows. A status issued before the response of
a chunk read that frees a slot may still show the slot taken, and the host
reuses a slot, or the quota it held, only after that read's unflagged
response.

Window handshake
~~~~~~~~~~~~~~~~

The controller owns the DRAM until it grants a window.

#. Out of reset ``rank_ctl_win_released`` is high and the rank issues nothing.
#. The controller raises ``ctl_rank_win_grant``. The rank may issue commands
   from the first cycle in which it samples grant high, and lowers released in
   the next cycle.
#. The controller raises ``ctl_rank_win_close`` and keeps grant high. From the
   cycle close is first sampled high the rank issues no ACT, but may still
   issue RD to open rows and PRE. Once every open bank has met tRAS it issues
   PREA on both subchannels, and it raises released ``t_rp`` cycles after the
   later PREA. The last command is due within 48 cycles of the close request
   with the default timing set.
#. The controller lowers grant and close once it sees released, which stays
   high until the next grant.

Neither side's timers know the other's commands. The controller grants a
window only with every bank precharged and its own tRP, tRC, tRRD and tFAW
intervals expired, and after released it counts tRC and tFAW from the rank's
last activates as if it had issued them. With the default timing set released
already covers tRC, because tRC equals tRAS plus tRP.

A command is legal only in a cycle in which grant is high and released is low.
Read data of an RD issued inside a window can return after the window closes.
Reads that did not issue stay queued for the next window, so a row's bursts
can span windows.

A rank reset ends its window at once, with its banks left open. The
controller holds grant and close low from the fall of the rank's ``rst_n``
until 4 cycles after it rises, and closes every bank itself (PREA once tRAS
is met, then tRP) before it grants again.

DRAM command and data ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each subchannel has 8 bank groups of 4 banks. ``dram_cmd_t`` carries ``col``
(bits 4:0, the 64-byte burst within the page), ``row`` (20:5), ``bank``
(22:21), ``bg`` (25:23) and ``op`` (28:26, ``DRAM_NOP`` 0, ``DRAM_ACT`` 1,
``DRAM_RD`` 2, ``DRAM_PRE`` 3, ``DRAM_PREA`` 4). ``col`` is unused by ACT, PRE
and PREA, ``row`` by RD, PRE and PREA, and ``bg`` and ``bank`` by PREA.

The device model checks these rules on each subchannel, in cycles between the
issue cycles of the two commands:

====== =========== =========== =============================== ===========
Rule   From        To          Scope                           Minimum
====== =========== =========== =============================== ===========
tRCD   ACT         RD          same bank                       ``t_rcd``
tRAS   ACT         PRE or PREA same bank                       ``t_ras``
tRC    ACT         ACT         same bank                       ``t_rc``
tRP    PRE or PREA ACT         same bank (every bank for PREA) ``t_rp``
tCCD_L RD          RD          same bank group                 ``t_ccd_l``
tCCD_S RD          RD          any bank group                  ``t_ccd_s``
tRRD_L ACT         ACT         same bank group                 ``t_rrd_l``
tRRD_S ACT         ACT         any bank group                  ``t_rrd_s``
tFAW   ACT         fifth ACT   subchannel                      ``t_faw``
====== =========== =========== =============================== ===========

An RD must address the open row of its bank, and an ACT a closed bank. PRE of
a closed bank is allowed and does nothing. PREA closes every bank, and tRAS
applies to each bank open when it issues.

A device returns the data of each RD a fixed number of cycles later (at most
``DRAM_RL_MAX``, 40), on two consecutive cycles, in RD order, never
backpressured. The first cycle carries beats 0 to 7 (bytes 0 to 31 of the
burst) and the second beats 8 to 15. Beat ``j`` of a cycle is
``dram_rank_rd_data[40j+39:40j]`` and holds ``{1'b0, check[6:0], data[31:0]}``,
where ``data`` is bytes ``4i`` to ``4i+3`` of the burst for beat ``i`` and
``check`` is the Hsiao (39,32) code of ``data`` ("Arithmetic and ECC", section
"Hsiao matrix"). The rank corrects one flipped bit and flags two in each beat.
Bit 39 is ignored.

Address map
~~~~~~~~~~~

Burst ``b`` of a row has the burst address ``A = base + local_row * row_bursts
+ b`` (27 bits, in 64-byte units) from its rank table descriptor. With ``c =
col_bits`` (1 to 5, reset 5) the fields are ``col = A[c-1:0]``, ``subchannel =
A[c]``, ``bg = A[c+3:c+1]``, ``bank = A[c+5:c+4]`` and ``row = A[c+21:c+6]``.
Column bits above ``c`` are zero. Software keeps every table below burst
address ``2^(c+22)``. A row that crosses a page or alternates subchannels is
split burst by burst.

Host variant ports
------------------

The parameter ``NUM_CHANNELS`` (default 12) sets the number of channel ports
built. The splitter and merge inputs of channels not built are tied off, and
``CHANNEL_MASK`` must not name a channel at or past ``NUM_CHANNELS``. A bus
channel is one row, with widths named by signal suffix (``m_axi_aw*`` with
``id 6`` is ``m_axi_awid``, 6 bits).

====================== ============ ============================================== ================================
Port                   Dir          Width                                          Meaning
====================== ============ ============================================== ================================
``clk``, ``rst_n``     in           1                                              533 MHz clock, asynchronous
                                                                                   active-low reset
``m_axi_aw*``          out, ready   id 6, addr 64, len 8, size 3, burst 2          AXI4 master write address
                       in
``m_axi_w*``           out, ready   data 512, strb 64, last 1                      AXI4 master write data
                       in
``m_axi_b*``           in, ready    id 6, resp 2                                   AXI4 master write response
                       out
``m_axi_ar*``          out, ready   id 6, addr 64, len 8, size 3, burst 2          AXI4 master read address
                       in
``m_axi_r*``           in, ready    id 6, data 512, resp 2, last 1                 AXI4 master read data
                       out
``s_axi_db_aw*``       in, ready    id 4, addr 16, len 8, size 3, burst 2          doorbell slave write address
                       out
``s_axi_db_w*``        in, ready    data 32, strb 4, last 1                        doorbell slave write data
                       out
``s_axi_db_b*``        out, ready   id 4, resp 2                                   doorbell slave write response
                       in
``s_axi_db_ar*``       in, ready    id 4, addr 16, len 8, size 3, burst 2          doorbell slave read address
                       out
``s_axi_db_r*``        out, ready   id 4, data 32, resp 2, last 1                  doorbell slave read data
                       in
``s_apb_p*``           in, rdata,   sel 1, enable 1, write 1, addr 16, wdata 32,   APB4 register slave
                       ready,       strb 4, prot 3, rdata 32, ready 1, slverr 1
                       slverr out
``host_ctl_req_valid`` out          ``NUM_CHANNELS``                               request of channel ``c`` in bit
                                                                                   ``c``
``ctl_host_req_ready`` in           ``NUM_CHANNELS``                               the controller takes channel
                                                                                   ``c``'s request
``host_ctl_req``       out          ``NUM_CHANNELS`` x ``chan_req_t`` (653)        packet write or read request
``ctl_host_rsp_valid`` in           ``NUM_CHANNELS``                               response, never backpressured
``ctl_host_rsp``       in           ``NUM_CHANNELS`` x ``chan_rsp_t`` (641)        response header and payload
``irq``                out          1                                              any enabled ``IRQ_STATUS`` bit
                                                                                   set
====================== ============ ============================================== ================================

Every AXI4 channel also has ``valid`` and ``ready`` of 1 bit, and none carries
lock, cache, protection, QoS, region or user signals. The channel arrays are
packed with channel 0 in the lowest bits, so ``host_ctl_req[c]`` is a whole
``chan_req_t`` for channel ``c``.

On the AXI4 master, reads use INCR bursts of up to 64 beats within a 4 KiB
page, with ``arsize`` 6, and up to 32 are outstanding. R data may return in
any order across IDs and in order within one ID, and ``m_axi_rready`` is high
whenever reset is released. Writes (result vectors and completion entries) use
INCR bursts with every strobe set. A completion entry is written only after
the B responses of every vector it covers. ``rresp`` or ``bresp`` other than
OKAY is an error (see Errors).

``host_ctl_req`` holds a packet write (``write`` 1, header and payload) or a
read request (``write`` 0, ``rd_req``) for the rank given by ``rank``. The
controller moves it to that rank's packet port in the cycle it is accepted, so
requests to one rank keep their order. A rank's responses come back in order
and are never backpressured.

Packets
-------

Host to rank header (``pkt_hdr_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ============== ==============================================================================
Bits   Field          Meaning
====== ============== ==============================================================================
3:0    ``pkt_type``   1 instruction, 2 register write, 3 register read, 4 abort slot, 5 abort
                       tenant, 6 reset rank. Packets of other types are ignored.
7:4    ``tenant``     owner of the packet
12:8   ``rank_slot``  rank bag slot (instruction, abort slot)
20:13  ``merge_slot`` host merge slot of the bag
24:21  ``gen``        generation of the merge slot
30:25  ``table_id``   rank table descriptor
31     ``weighted``   entries carry FP32 weights
32     ``det``        deterministic bag
33     ``first``      first packet of the bag at this rank
34     ``last``       last packet of the bag at this rank
35     ``abort_bag``  with ``last``, the bag ends aborted
40:36  ``count``      entries in the payload, 0 to 16 (0 to 8 when weighted)
48:41  ``epoch``      link tag of reset rank, chosen by the host, never 0
64:49  ``reg_addr``   register write and register read
96:65  ``reg_data``   register write data
127:97 reserved
====== ============== ==============================================================================

An instruction's payload holds ``count`` entries. Weighted entry ``k`` (0 to 7)
is ``{weight[31:0], local_row[31:0]}`` in bits ``[64k+63:64k]``, and
unweighted entry ``k`` (0 to 15) is ``local_row`` in bits ``[32k+31:32k]``. A
packet with ``count`` 0 must have ``last`` set (an end-only packet). A packet
that breaks either count rule is dropped as a protocol error. Every packet of
a bag at a rank carries the same tenant, slot, merge slot, generation, table
and flags. Every burst of a row is read, including bursts of padding only, so
an uncorrectable error anywhere in the row poisons it.

Read request (``pkt_rd_req_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chunk`` is bits 3:0, ``rank_slot`` 8:4 and ``kind`` 10:9 (0 status, 1
chunk).

Response header (``rsp_hdr_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ============== ======================================================================
Bits   Field          Meaning
====== ============== ======================================================================
3:0    ``rsp_type``   1 status, 2 chunk, 3 empty (chunk read of a slot with nothing to read)
4      ``det``        the slot is in deterministic mode
7:5    pad
11:8   ``tenant``     chunk tags, copied from the bag's first packet
19:12  ``merge_slot``
23:20  ``gen``
28:24  ``rank_id``    ``RANK_ID`` register
33:29  ``rank_slot``
37:34  ``chunk``      chunk index, elements ``16*chunk`` to ``16*chunk+15``
38     ``term``       a deterministic term rather than a folded partial
39     ``error``      the bag is poisoned
43:40  ``cause``      first cause seen for the bag (see Errors)
59:44  ``term_seq``   number of the term within the bag at this rank, from 0
127:60 reserved
====== ============== ======================================================================

A status response carries only ``rsp_type`` and ``rank_id``, and an empty
response ``rsp_type``, ``rank_id`` and ``rank_slot``.

Status payload (``status_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ================= ==========================================================================
Bits    Field             Meaning
======= ================= ==========================================================================
7:0     ``epoch``         link tag, 0 after the rank leaves reset, then the tag of the last reset
                           rank
15:8    ``reg_rd_seq``    counts finished register reads
31:16   ``reg_rd_addr``   address of the last finished register read
63:32   ``reg_rd_data``   its data
95:64   ``slot_complete`` slot ``s`` has a partial or a term to read
127:96  ``slot_free``     slot ``s`` may be given to a new bag
143:128 ``tenant_idle``   tenant ``t`` has no queued packet and no slot in use
159:144 ``fifo_empty``    tenant ``t``'s mailbox FIFO is empty
287:160 ``credits``       8-bit cumulative counter of tenant ``t`` at ``[160+8t+7:160+8t]``
511:288 ``term_avail``    terms ready in deterministic slot ``s`` at ``[288+7s+6:288+7s]``
======= ================= ==========================================================================

Credits, slots and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Each instruction packet takes one entry of its tenant's mailbox FIFO, and
  the host sends one only while it holds a credit for that tenant and rank.
  ``credits[t]`` counts, modulo 256, every instruction packet of tenant ``t``
  that has left the FIFO or was dropped on arrival. Control packets take no
  credit and act on arrival.
* The host assigns rank slots. A ``first`` packet opens its slot for a bag,
  which needs the slot free and the tenant below its ``slot_quota`` of open
  slots. A packet without ``first`` must find its slot open for that tenant
  with no ``last`` packet yet. A packet that breaks either rule, or finds no
  room in its tenant's FIFO, is dropped on arrival and counted in the
  tenant's ``ERR_PROTOCOL``.
* Rows enter the bag in packet order and entry order. Row ``j`` of the bag at
  this rank (from 0) goes to accumulator copy ``j mod 4``.
* A default-mode slot becomes complete once every row of its ``last`` packet
  has been reduced. The host reads chunks ``0`` to ``dim/16 - 1`` of a
  complete slot in any order and any number of times, and reading chunk
  ``dim/16 - 1`` frees the slot unless its table is not valid. A chunk read of
  a slot not complete, or with ``chunk`` at or past ``dim/16`` of a valid
  table, returns an empty response and changes nothing.
* A deterministic slot holds one term per row in index order, in a FIFO of
  ``1024 / dim`` places (4 at dim 256, 64 at dim 16). A row is admitted only
  when its term has a place. A row that finds every place taken waits at the
  head of its tenant's FIFO, and the tenant's later packets at this rank wait
  behind it until the host pops a term.
* ``term_avail`` counts terms ready to read, and ``slot_complete`` is set
  while it is nonzero. A chunk read returns chunk ``c`` of the head term, and
  reading chunk ``dim/16 - 1`` pops it. Terms leave in row order, numbered by
  ``term_seq`` from 0.
* A deterministic slot stays taken until its ``last`` packet has been handled
  and every term popped, in either order. A status issued after the bag's last
  packet that shows the slot free lets the host reuse it.
* A row refused by the bounds or owner check, or with an uncorrectable error
  in any burst, still takes a place and gives a term of undefined data, so
  later terms keep their numbers. The poisoned term and every later chunk read
  from the slot carry ``error`` and the bag's first ``cause``, and the host
  must abort the bag when it sees one.
* A default-mode slot whose bag brought no row (only an end-only packet) reads
  as +0.0 in every chunk. A deterministic slot with no row becomes free once
  its end-only packet is handled and has nothing to read.
* ``dim`` is that of the slot's table descriptor when the chunk is read. A
  table that is not valid, or of ``dim`` 0, has no chunk count at the rank,
  and every table is in that state after a rank reset until software writes
  it again. Its rows fail the owner check, so the bag is poisoned with cause 2
  and no DRAM read is made for them.
* Every chunk read of a complete slot whose table is not valid, whatever its
  ``chunk``, returns the slot's partial or head term with ``error`` and the
  bag's first ``cause`` (cause 2 when no row was refused). No such read frees
  the slot or pops a term, so the slot stays complete, its terms counted in
  ``term_avail``, until abort slot, abort tenant or reset rank frees it. A
  deterministic slot of a table of ``dim`` 0 has 64 places.
* A flagged chunk does not show whether its read freed the slot. On a flagged
  chunk the host aborts the bag, sends abort slot, and reuses the slot only
  once a status issued after that abort slot shows it free.
* Abort slot (``tenant``, ``rank_slot``) marks the slot aborted. Rows not yet
  read from DRAM are discarded, and later instruction packets of the slot are
  discarded up to the one with ``last``. The slot becomes free once that
  packet has been discarded or handled and every read already issued has
  drained, and terms it still holds are dropped then. Abort slot of a slot
  that is free or open for another tenant is ignored and is not an error.
* Abort tenant discards the tenant's FIFO and frees every slot of the tenant
  once its reads have drained, without waiting for a ``last`` packet, and
  ``tenant_idle`` then rises. The host sends nothing more for the tenant until
  its teardown is done.
* Reset rank (``epoch``) discards every FIFO, aborts every slot and sets the
  status epoch to the packet's ``epoch``. The credit counters keep counting,
  and registers and error counters keep their values. The new tag is visible
  to a status read issued 8 or more cycles after the packet.
* Packets discarded by abort slot, abort tenant or reset rank count in
  ``credits`` and are not protocol errors. The host assigns epochs by
  incrementing and skipping 0.
* Register write sets ``reg_addr`` to ``reg_data``. Register read makes
  ``reg_rd_addr`` and ``reg_rd_data`` of later status reads show the register
  and increments ``reg_rd_seq``, visible to a status read issued 8 or more
  cycles after the packet.

Link start
~~~~~~~~~~

The status ``epoch`` is the link tag. The host writes a nonzero tag with reset
rank, and a rank reset clears it to 0, so a rank reset is always seen.

While the tag is 0 the rank drops every instruction packet, counting it in
``credits`` and in its tenant's ``ERR_PROTOCOL``, and ignores abort slot and
abort tenant. Register packets, reset rank and reads are handled as usual, and
since no slot is in use every chunk read returns an empty response.

When the host leaves reset, or sees a rank's tag differ from the one it
assigned, it aborts every bag with state at that rank, sends reset rank with a
new tag, and polls until a status shows that tag, every slot free and every
FIFO empty. It takes that status's credit counters as its baseline before it
sends any instruction. A status issued after reset rank that shows another tag
means the rank was reset again, and reset rank is sent anew. An instruction
presented when a status shows another tag, or first presented in the next
cycle, is still sent, and the rank drops it under tag 0. No instruction is
first presented later.

A rank in reset answers no read. Reads the rank has not answered when its
``rst_n`` falls, and reads issued while it is in reset or in the 4 cycles
after, get no response from the controller. A rank reset also clears every
rank register (``RANK_ID``, tenant configuration, table descriptors, timing
and address map), and software writes them again through indirect access once
the link is up. Bags that reach the rank before that fail the owner check at
every row and are aborted with cause 2 or the link start cause, and their
slots are freed by abort slot as for a table that is not valid. Bags of other
tenants or at other ranks are not affected.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two chunks for one merge chunk in the same cycle or close together
     - Both are added. In default mode the order is free. The merge takes the
       chunks of one cycle in ascending channel order.
   * - Abort of a bag against its last chunk arriving
     - Whichever the merge handles first decides. If the chunk completes the
       bag first, the vector is written and the abort report is dropped as
       stale. If the abort comes first, the chunk is dropped. The completion
       entry counts the bag once, as written or aborted.
   * - Abort slot against a chunk read already issued
     - The channel port discards the response of every read to that rank slot
       from the abort until status shows the slot free.
   * - Doorbell write against a descriptor read of the same ring
     - The new tail is used from the cycle after the write. Software must make
       the descriptor visible in memory before it rings.
   * - Register write against traffic
     - Tenant configuration, table descriptors and the pattern table may be
       changed only while every tenant that uses them is disabled and idle.
       ``POLL_INTERVAL``, ``TIMEOUT``, weights and interrupt registers may be
       written at any time and apply from the next use. Other writes under
       traffic give undefined results for the tenants concerned and never
       affect another tenant's isolation.
   * - Window close against a command being selected
     - No ACT issues from the cycle close is sampled. An RD or PRE selected in
       that cycle may issue.
   * - Packet write and read request in the same cycle
     - The read is ordered before the write. A slot freed by a chunk read is
       reused only as stated in Packet port.
   * - Rank register write against traffic
     - Timing, address map and a tenant's configuration or tables may be
       changed only while no window is open or that tenant is idle.

Rank registers
--------------

Rank registers are 32 bits wide, reached only through register write and
register read packets, at byte addresses in ``reg_addr``. A read of an
unmapped address returns 0, and a write to one is ignored. Bits not named in a
field read 0 and ignore writes.

============ ===================== =================================================================
Address      Name                  Fields (reset value)
============ ===================== =================================================================
0x0000       ``RANK_ID``           [4:0] id used in chunk tags (0)
0x0004       ``TIMING0``           [7:0] tRCD (9), [15:8] tRP (9), [23:16] tRAS (18), [31:24] tRC
                                    (27)
0x0008       ``TIMING1``           [7:0] tCCD_S (2), [15:8] tCCD_L (3), [23:16] tRRD_S (2), [31:24]
                                    tRRD_L (3)
0x000C       ``TIMING2``           [7:0] tFAW (10)
0x0010       ``ADDRMAP``           [2:0] ``col_bits``, 1 to 5 (5)
0x0100 + 4t  ``TENANT_CFG[t]``     [3:0] weight, 1 to 15 (1), [13:8] slot quota, 0 to 32 (2),
                                    [22:16] mailbox base (8t), [31:24] mailbox depth (8)
0x0200 + 16t ``ERR_ECC_CORR[t]``   corrected ECC beats, read-only, wraps
0x0204 + 16t ``ERR_ECC_UNCORR[t]`` bursts with an uncorrectable beat, read-only
0x0208 + 16t ``ERR_BOUNDS[t]``     rows refused by the bounds or owner check, read-only
0x020C + 16t ``ERR_PROTOCOL[t]``   instruction packets dropped on arrival (including those dropped
                                    while the link tag is 0), read-only
0x1000 + 16n ``TABLE_CFG[n]``      [0] valid, [7:4] owner, [11:8] format, [20:12] dim, [28:24] row
                                    bursts, 1 to 16 (all 0)
0x1004 + 16n ``TABLE_BASE[n]``     [26:0] base burst address (0)
0x1008 + 16n ``TABLE_ROWS[n]``     [31:0] local row count (0)
============ ===================== =================================================================

tCCD_S and tCCD_L are at least 2, and every other timing field is at least 1.
A row of a table whose row bursts is 0 or over 16 fails the owner check and
reads nothing.
Mailbox regions of different tenants must not overlap and must lie within the
128 entries. A depth of 0 gives the tenant no FIFO.

Row formats and numerics
------------------------

A row of table ``n`` is ``64 * row_bursts`` bytes with ``dim`` elements from
byte 0. Bytes past the elements and the parameters are ignored. ``R`` is the
row size in bytes.

============ ============================================================ ===========================
Format       Element ``e``                                                Parameters
============ ============================================================ ===========================
FP32 (0)     bytes ``4e`` to ``4e+3``                                     none
FP16 (1)     bytes ``2e``, ``2e+1``, converted exactly                    none
BF16 (2)     bytes ``2e``, ``2e+1``, converted exactly                    none
INT8 (3)     unsigned byte ``e``                                          FP32 scale at byte ``R-8``,
                                                                          FP32 bias at ``R-4``
INT4 (4)     unsigned nibble, the low nibble of byte ``e/2`` for even     FP16 scale at ``R-4``, FP16
             ``e``                                                        bias at ``R-2``
============ ============================================================ ===========================

Every add, multiply and dequantization is IEEE binary32 with round to nearest
even, and subnormals are kept. Every NaN result is 0x7FC00000, and NaN inputs
are never passed through unchanged. A NaN element reads as 0x7FC00000 even
where no arithmetic touches it.

* Unpack gives ``x``. For INT rows ``x = scale*q + bias`` with one rounding,
  and FP16 scale and bias convert to FP32 exactly first.
* The term is ``p = w*x`` (rounded) for a weighted bag and ``p = x``
  otherwise.
* Default mode, rank. Copy ``c`` of a bag starts from its first term (not
  from +0.0) and adds the copy's later terms in an order that is free. A
  chunk read returns ``(c0 + c1) + (c2 + c3)``, where an empty copy is
  skipped, not added (one copy is returned as it is, and ``c0`` and ``c2``
  alone give ``c0 + c2``).
* Default mode, host. The first partial of a chunk is written, and later ones
  are added in arrival order.
* Deterministic mode. The rank returns each row's ``p`` unsummed in index
  order, and the host adds a bag's terms in one chain in index order, ``s =
  p0``, then ``s = s + p1`` and so on, following its order trace.
* MEAN divides the sum by the bag length with a correctly rounded FP32
  division. SUM and MEAN are unweighted.
* An empty bag writes a +0.0 vector for every op.
* In default mode every result is within ``(n+1) * 2^-24 * sum(|w*x|)`` of the
  float64 sum of the same terms, where ``n`` is the bag length. In
  deterministic mode the result is bit-exact against the index-order FP32
  chain.

Host descriptor and rings
-------------------------

Descriptor (``desc_t``, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============ =================================================================
Bits    Field        Meaning
======= ============ =================================================================
3:0     ``op``       0 SUM, 1 WSUM, 2 MEAN
7:4     ``fmt``      row format, must match the host table descriptor
8       ``det``      deterministic mode
21:16   ``table_id`` host and rank table descriptor
47:32   ``dim``      16 to 256, a multiple of 16, must match the host table descriptor
63:48   ``tag``      returned in the completion entry
95:64   ``bags``     number of bags
191:128 ``idx_ptr``  32-bit unsigned indices, 4-byte aligned
255:192 ``off_ptr``  ``bags + 1`` 32-bit unsigned offsets, 4-byte aligned
319:256 ``wgt_ptr``  FP32 weights, one per index, 4-byte aligned, read for WSUM only
383:320 ``out_ptr``  FP32 results, 64-byte aligned, bag ``b`` at ``out_ptr + 4*b*dim``
======= ============ =================================================================

Other bits are reserved. Bag ``b`` holds indices ``off[b]`` to ``off[b+1] -
1``. A bag with ``off[b+1] < off[b]`` or longer than 65,535 indices is
aborted.

Completion entry (``cpl_t``, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ================ =================================================================
Bits   Field            Meaning
====== ================ =================================================================
15:0   ``tag``          from the descriptor
19:16  ``status``       0 OK, 1 some bags aborted, 2 descriptor refused, 3 AXI read error
23:20  ``first_cause``  cause of the first aborted bag or of the refusal
63:32  ``desc_index``   the descriptor's place in the submission ring, its position
                        modulo ``2^SQ_LOG2``
95:64  ``bags_written`` vectors written with an OKAY response
127:96 ``bags_aborted`` bags not written
511    ``phase``        1 on the first pass of the completion ring, flipping on each wrap
====== ================ =================================================================

Every bag of a descriptor that is not written counts as aborted, dispatched or
not, so ``bags_written + bags_aborted`` equals ``bags`` for every descriptor
that was read. The same bags, counted once each, move ``BAGS_ABORTED`` and the
error log. A descriptor whose own ring line returns an AXI read error
completes with status 3, first cause 5, ``bags_written`` and ``bags_aborted``
0 and an undefined ``tag``. A completion entry whose write gets an error
response is not written again. ``CQ_TAIL`` still counts it, the error is
logged with cause 6, and later entries post as usual.

Rings and doorbells
~~~~~~~~~~~~~~~~~~~

Each tenant has a submission ring of ``2^SQ_LOG2`` descriptors at ``SQ_BASE``
and a completion ring of ``2^CQ_LOG2`` entries at ``CQ_BASE``, both 64-byte
aligned. Software writes descriptors at the tail and then writes the new tail
(a free-running 32-bit count) to offset 0 of the tenant's doorbell page
(``s_axi_db`` address ``0x1000*t``). A beat addressed to bytes 0 to 3 of page
``t`` writes its strobed bytes of the tail. The block reads descriptors from
``SQ_HEAD`` onward and publishes ``SQ_HEAD`` as it fetches them. Completion
entries are written at ``CQ_TAIL`` in descriptor order per tenant. While
``CQ_TAIL - CQ_HEAD`` equals the ring size, the tenant's next completion waits
and only that tenant is held back. Software consumes entries and writes
``CQ_HEAD``. A doorbell read returns the last tail written, other offsets of
the page read 0 and ignore writes, and the doorbell slave answers OKAY.

Interleave
----------

Host table descriptor ``n`` names a region of the 256-entry pattern table
starting at ``pattern_base`` with ``2^k`` entries. For index ``i`` the entry
``E = pattern[pattern_base + (i mod 2^k)]`` gives the destination (channel,
rank), its ``ordinal`` and ``count``, the number of the region's entries that
name that destination. The local row is ``(i >> k) * count + ordinal``.
Ordinals count from 0 in ascending entry order within the region for each
destination. ``pattern_base + 2^k`` must not exceed 256. An index whose entry
is not valid aborts its bag with cause bounds.

Host registers
--------------

APB registers are 32 bits, at byte addresses. A read of an unmapped address
returns 0 with ``pslverr`` low, and ``pready`` may be low for wait states.
``include/cnmp_regs.h`` lists the same map for software.

======================== ==================== ==============================================================
Address                  Name                 Fields (reset value)
======================== ==================== ==============================================================
0x0000                   ``CTRL``             [0] enable (0)
0x0004                   ``STATUS``           [0] idle (1), [1] link up on every populated rank, read-only
0x0008                   ``IRQ_STATUS``       [15:0] completion posted for tenant ``t``, [31:16] error logged
                                              for tenant ``t``, write 1 to clear
0x000C                   ``IRQ_ENABLE``       same bits (0)
0x0010                   ``POLL_INTERVAL``    [15:0] cycles between status polls of a rank with work (16)
0x0014                   ``TIMEOUT``          cycles from bag end to partial read before abort, 0 disables
                                              (0). With the controller ready and no other bag in flight
                                              on the channel or being aborted, the abort slot request of
                                              a timed-out default-mode slot is presented on
                                              ``host_ctl_req`` at most ``1.25 * TIMEOUT + 9`` cycles after
                                              the bag's last packet
0x0018                   ``CHANNEL_MASK``     [11:0] populated channels, [23:12] channels with a second
                                              rank (0)
0x001C                   ``RANK_REG_CTRL``    [4:0] destination ``2*channel + rank``, [8] write, [9] go
                                              (self clearing), [31] busy (all 0)
0x0020                   ``RANK_REG_ADDR``    [15:0] rank register address (0)
0x0024                   ``RANK_REG_WDATA``   write data (0)
0x0028                   ``RANK_REG_RDATA``   read data of the last finished indirect read, read-only (0)
0x002C                   ``STALE_DROPS``      chunks dropped by the tag check, read-only (0)
0x0400 + 4e              ``PATTERN[e]``       [0] valid, [4:1] channel, [5] rank, [15:8] ordinal, [24:16]
                                              count (all 0)
0x0800 + 8n              ``HTABLE_CFG[n]``    [0] valid, [7:4] owner, [11:8] format, [24:16] dim (all 0)
0x0804 + 8n              ``HTABLE_MAP[n]``    [7:0] pattern base, [11:8] ``k`` (all 0)
0x1000 + 0x100t          ``TCFG[t]``          [0] enable (0), [1] teardown request (0), [7:4] weight 1 to
                                              15 (1)
0x1004 + 0x100t          ``TSTATUS[t]``       [0] teardown done (0), [1] idle (1), read-only
0x1008 + 0x100t          ``MERGE_QUOTA[t]``   [8:0] merge slots, at least 1 for an enabled tenant (0)
0x100C + 0x100t          ``RANK_QUOTA[t]``    [5:0] rank slots per rank, at least 1 for an enabled tenant
                                              (0)
0x1010 + 0x100t          ``MBX_CREDITS[t]``   [7:0] mailbox depth of the tenant at every rank (0)
0x1014 + 0x100t          ``PREFETCH[t]``      [8:0] base, [24:16] size, in 64-byte lines of the 32 KiB
                                              buffer (0)
0x1018 + 0x100t          ``AXI_RD_CAP[t]``    [5:0] reads outstanding (0)
0x1020, 0x1024 + 0x100t  ``SQ_BASE_LO``,      submission ring base (0)
                         ``SQ_BASE_HI``
0x1028 + 0x100t          ``SQ_LOG2``          [4:0] ring size (0)
0x102C + 0x100t          ``SQ_HEAD``          descriptors fetched, read-only (0)
0x1030 + 0x100t          ``SQ_TAIL``          last doorbell value, read-only (0)
0x1040, 0x1044 + 0x100t  ``CQ_BASE_LO``,      completion ring base (0)
                         ``CQ_BASE_HI``
0x1048 + 0x100t          ``CQ_LOG2``          [4:0] ring size (0)
0x104C + 0x100t          ``CQ_HEAD``          entries consumed, written by software (0)
0x1050 + 0x100t          ``CQ_TAIL``          entries posted, read-only (0)
0x1060 + 0x100t          ``ERR_COUNT[t]``     errors logged, read-only, wraps (0)
0x1064 + 0x100t          ``ERR_LAST[t]``      [3:0] cause, [15:8] merge slot, [31:16] low bits of the bag
                                              number, read-only (0)
0x1068 + 0x100t          ``ERR_CAUSES[t]``    bit ``c`` set once cause ``c`` was logged, write 1 to clear
                                              (0)
0x106C + 0x100t          ``ERR_DESC[t]``      place in the submission ring of the descriptor of the last
                                              error, as in ``desc_index``, read-only (0)
0x1070 + 0x100t          ``BAGS_DONE[t]``     vectors written, read-only, wraps (0)
0x1074 + 0x100t          ``BAGS_ABORTED[t]``  bags not written, as counted in ``bags_aborted``, read-only,
                                              wraps (0)
0x1078 + 0x100t          ``ERR_INFO[t]``      [4:0] destination ``2*channel + rank``, [8] destination
                                              valid, [9] descriptor valid, [10] bag valid, read-only (0)
======================== ==================== ==============================================================

Bits not named in a field read 0 and ignore writes, and a read-only register
ignores writes with ``pslverr`` low. A write merges its strobed bytes into the
register, and a write of 0 to a write-1-to-clear bit has no effect.
``STATUS`` link up is 1 while ``CHANNEL_MASK`` is 0.

A ``TCFG`` write with bit 1 set requests a teardown of the tenant. The request
stays set, and a write with bit 1 clear removes it only once ``TSTATUS`` shows
the teardown done. From the request on, no descriptor read is issued for the
tenant and none of its bags is dispatched. Every descriptor of the tenant that
is fetched (counted in ``SQ_HEAD``, including one whose read was issued before
the request) gets a completion entry. One that has not finished completes with
status 1, every bag not written counted as aborted, and first cause 9 unless
an earlier bag of it was aborted for another cause. A refused descriptor keeps
status 2 and one stopped by an AXI read error status 3. A descriptor not yet
fetched gets no completion entry. Once the request is removed, fetching
resumes at ``SQ_HEAD``.

Teardown done is set once every such completion entry has posted, every bag of
the tenant has been aborted or written and no unit holds work of the tenant,
and no sooner than 3 cycles after the request. Note that a full completion
ring holds it back until software consumes entries.

``STALE_DROPS`` counts for every tenant together and wraps. It counts only
chunks dropped by the merge's tag check, not responses that a channel port
discards under an abort fence. ``IRQ_STATUS`` bit ``t`` is set when a
completion entry of tenant ``t`` has been written. Every ``IRQ_STATUS`` bit is
set by its event whatever ``IRQ_ENABLE`` holds, and the enable only gates
``irq``.

Error log
~~~~~~~~~

Every tenant has its own log, and an error is logged only against the tenant
that owns the bag or descriptor. One error is logged for each of these events:

* a dispatched bag that is aborted, for any cause, logged once by the merge
  when it gives the bag up;
* every bag of a descriptor never dispatched because of a refusal, an AXI
  read error or a teardown, with cause 10, 5 or 9, logged when the
  descriptor's completion entry is written;
* a refused descriptor (cause 10);
* a descriptor whose reads stop on an AXI read error (cause 5), once;
* a completion entry whose write gets an error response (cause 6).

Every bag counted in ``BAGS_ABORTED`` is therefore logged exactly once. For
example, a refused descriptor of 3 bags adds 4 to ``ERR_COUNT`` and 3 to
``BAGS_ABORTED``.

Causes found at a rank reach the log through the bag they abort. A chunk
flagged by the rank (causes 1, 2, 3 and 13) and a timeout or link restart
reported by a channel port (causes 4 and 12) abort the bag with that cause. A
packet dropped by a rank (cause 11) is counted only in its ``ERR_PROTOCOL``.

A logged error adds 1 to ``ERR_COUNT``, sets bit ``cause`` of ``ERR_CAUSES``
and bit ``16 + t`` of ``IRQ_STATUS``, and replaces ``ERR_LAST``, ``ERR_DESC``
and ``ERR_INFO`` together with its own record, so software that sees
``ERR_COUNT`` unchanged before and after reading them has read one record. A
field that the error does not give reads 0 with its valid bit in ``ERR_INFO``
clear. The never-dispatched bags of one descriptor are logged together in one
cycle. They add their number to ``ERR_COUNT`` and set their cause bit and the
interrupt bit, but leave ``ERR_LAST``, ``ERR_DESC`` and ``ERR_INFO`` as they
were.

=============================================================================== ============ ========== ===========
Error                                                                           Slot and bag Descriptor Destination
=============================================================================== ============ ========== ===========
refused descriptor, AXI read error                                              no           yes        no
aborted bag, cause from a flagged chunk, a port report or a splitter link loss  yes          yes        yes
aborted bag, any other cause                                                    yes          yes        no
completion entry write error                                                    no           no         no
=============================================================================== ============ ========== ===========

The bag number is the bag's position within its descriptor, and the
descriptor is named by its place in the submission ring, as in
``desc_index``. The destination is the rank that flagged the chunk, whose
channel port reported the timeout or link restart, or whose link the splitter
saw go down under the bag (the lowest such destination when there are
several).

The descriptor fetch and the merge can each log one error per cycle, and the
merge can also log the never-dispatched bags of one descriptor in the same
cycle. When several errors of one tenant are logged in one cycle,
``ERR_COUNT`` grows by their sum, every cause is set in ``ERR_CAUSES``, and
the record is the merge's for an aborted bag if there is one, else the
descriptor fetch's.

A bit of ``ERR_CAUSES`` or ``IRQ_STATUS`` that an event sets in the cycle its
clear is written stays set. ``ERR_COUNT``, ``ERR_LAST``, ``ERR_DESC``,
``ERR_INFO`` and the bag counters are cleared only by reset. ``irq`` is a
registered OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``. It rises in the cycle
after a bit is set in both and falls in the cycle after the last such bit is
cleared or masked.

Indirect rank register access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software reaches a rank register through ``RANK_REG_*``:

#. Write ``RANK_REG_ADDR`` and, for a write, ``RANK_REG_WDATA``.
#. Write ``RANK_REG_CTRL`` with the destination, the write bit and go.
#. Poll ``RANK_REG_CTRL`` until busy reads 0. A read's data is then in
   ``RANK_REG_RDATA``.

Busy reads 1 from the cycle after the go write until the access finishes, and
go always reads 0. While busy is set, writes to ``RANK_REG_CTRL``,
``RANK_REG_ADDR`` and ``RANK_REG_WDATA`` are ignored, and a go among them is
dropped, not queued. A write of ``RANK_REG_CTRL`` without go while idle sets
the destination and the write bit only. A write finishes when its register
write packet has been sent. A read finishes when a status issued after its
register read packet shows a new ``reg_rd_seq``, and ``RANK_REG_RDATA`` takes
that status's ``reg_rd_data`` and keeps it until the next finished read. An
access to a rank that is not populated, or to a destination at or past
``2*NUM_CHANNELS`` (24 to 31), finishes at once, and a read of one returns 0.

Errors
------

==== ==================================================== ======================== =====================================
Code Cause                                                Detected in              Effect
==== ==================================================== ======================== =====================================
1    bounds: local row at or past the table's row count,  rank address generator,  no read for that row, bag poisoned
     or an invalid pattern entry                          host splitter            and aborted at the host
2    owner: table not valid or owned by another tenant    rank address generator,  as bounds
                                                          host descriptor check
3    uncorrectable ECC error in a beat                    rank read return         burst poisoned, bag aborted at the
                                                                                   host
4    timeout: partial not read in ``TIMEOUT`` cycles      host channel port        abort sent to the rank, bag aborted
     after bag end
5    AXI read error                                       host descriptor fetch    descriptor completes with status 3,
                                                                                   no bag dispatched after it
6    AXI write error                                      host merge               bag counted as aborted
7    decreasing offsets                                   host splitter            bag aborted
8    bag over 65,535 indices                              host splitter            bag aborted
9    tenant teardown                                      host registers           every bag of the tenant aborted
10   malformed descriptor (op, format, dim, table,        host descriptor fetch    descriptor completes with status 2
     alignment, owner)
11   rank protocol error (no room, quota, unknown slot)   rank mailbox             packet dropped, counted
12   link start (host or rank reset)                      host channel port        bags with state at that rank aborted
13   abort-marked bag end from the splitter               rank                     chunks of the slot flagged
==== ==================================================== ======================== =====================================

A single-bit ECC error is corrected and counted in ``ERR_ECC_CORR`` of the
tenant whose row it hit.
