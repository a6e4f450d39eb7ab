Centaury-NMP verification
=========================

We verify the block from the interface specification and the top-level ports.
One transaction-level reference model predicts every result, and every test
compares the design against it or against an independent implementation,
never against the design itself. Every test is self-checking, runs on a fixed
seed with assertions on, and prints ``TEST PASSED`` only after every check has
run. Bound checker modules assert the invariants of the requirements in every
test: each index read once and added once, no command outside a window or
against a timing parameter, no read outside the tenant's table and no quota
exceeded.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Design under test and models
   * - ``dv/rank``
     - ``cnmp_rank_top`` with a host DDR5 controller model (packets, reads,
       windows, ECC injection) and one DRAM device model per subchannel that
       checks every timing and window rule
   * - ``dv/system``
     - ``cnmp_host_top`` with real rank engines (channel 0 in CI, all 12
       channels in the all-channel build), AXI4 memory with backpressure and
       error injection, APB and doorbell models
   * - ``dv/unit/host_chan_port``
     - one channel port with two ``cnmp_rank_top``, splitter and merge models
   * - ``dv/unit/host_merge``
     - the merge alone (see below)
   * - ``dv/unit/host_desc_fetch``, ``host_splitter``, ``rank_sched``, ``rank_dram_sched``, ``rank_reduce``
     - the hardest units alone, described in their unit notes
   * - ``dv/unit/fp``, ``dv/unit/lib``, ``dv/model``
     - FP units and Hsiao code against softfloatpy vectors, RAMs, FIFOs and
       arbiters against reference models, and the reference model itself

The rank and system testbenches feed every packet and register access to the
reference model as it is issued and check every response, output vector and
completion entry with the model's check functions.

Reference model
---------------

The reference model is one SystemVerilog package, ``cnmp_model_pkg``
(``dv/model/cnmp_model_pkg.sv``), written from the interface specification.
It applies every packet, register write and descriptor in arrival order and
predicts what the ports must show once that work has been handled. FP32
arithmetic goes through DPI-C to C ``float`` (``dv/model/cnmp_model_dpi.c``),
because Verilator promotes ``shortreal`` to ``double``. The C file is compiled
with ``-O2 -ffp-contract=off`` so that no multiply and add are fused, and
never with ``-ffast-math`` or ``-march=native``.

A testbench builds with ``rtl/common/cnmp_pkg.sv``,
``dv/model/cnmp_model_pkg.sv`` and ``dv/model/cnmp_model_dpi.c`` and imports
both packages. Every check function returns an empty string on a match and
otherwise a message naming the stimulus, the expected value and the value
seen.

FP32 helpers
~~~~~~~~~~~~

Values are FP32 bit patterns (``fp32_t``), and every NaN result is
0x7FC00000.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``fp32_add(a, b)``, ``fp32_mul(a, b)``
     - one rounding
   * - ``fp32_dequant(scale, q, bias)``
     - ``scale*q + bias`` with one rounding (``fmaf``)
   * - ``fp16_to_fp32(h)``, ``bf16_to_fp32(b)``
     - exact conversion
   * - ``fp32_div_len(sum, len)``
     - ``sum / len`` correctly rounded, +0.0 for ``len`` 0
   * - ``fp32_to_real``, ``fp32_canon``, ``fp32_is_nan``, ``fp32_is_inf``
     - value as a double, NaN handling
   * - ``row_decode(fmt, dim, row_bytes, row)``, ``row_decode_real(...)``
     - elements ``x`` of one row, and the elements before the
       dequantization rounding for the float64 reference
   * - ``chain_terms(terms, dim)``
     - index-order FP32 chain
   * - ``fold_terms(terms, dim)``
     - four copies fed in index order and folded as ``(c0 + c1) + (c2 + c3)``

Vectors are dynamic arrays (``fp32_vec_t``, ``real_vec_t``), a row is a
``byte_vec_t`` with row byte 0 first, and ``line_t`` is 512 bits with byte
``k`` at bits ``[8k+7:8k]``.

Memory images
~~~~~~~~~~~~~

``cnmp_dram_image`` holds one rank's DRAM sparsely by 27-bit burst address
(``write_burst``, ``read_burst``, ``write_bytes``, ``read_bytes``).
``cnmp_axi_image`` holds host memory sparsely by 64-bit byte address
(``write8`` to ``write64``, ``read8`` to ``read64``, ``write_line``,
``read_line`` and ``written``). Unwritten bytes of both read as zero.

Rank model
~~~~~~~~~~

``cnmp_rank_model`` models one ``cnmp_rank_top`` over a DRAM image, which its
constructor makes when none is given.

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``reset()``
     - ``rst_n`` of the rank, every register to its reset value
   * - ``write_packet(hdr, payload, no_room)``
     - applies one packet in arrival order. ``no_room`` states that the
       testbench forced the tenant's FIFO full for this packet
   * - ``set_burst_ecc(burst_addr, corrected_beats, uncorrectable)``, ``clear_burst_ecc``
     - ECC errors injected on every read of a burst from now on
   * - ``reg_write``, ``reg_read``, ``reg_read_min``
     - register access without a packet, and the lowest value an error
       counter can read after aborted rows
   * - ``burst_address``, ``burst_location``, ``read_row``, ``write_row``
     - the address map under the current ``col_bits``, and row bytes through
       the table descriptor
   * - ``make_term(...)``
     - the term of one row with its poison and cause
   * - ``status()``, ``check_status(seen)``
     - status once every packet has been handled and every FIFO has drained
   * - ``chunk_expect(rank_slot, chunk, hdr, payload)``
     - one legal response (the fold of index-order copies, or the head term),
       0 for an empty response
   * - ``check_response(req, hdr, payload, settled)``
     - checks one response and applies the read (a last chunk frees a
       default slot or pops a term). With ``settled`` clear an empty response
       to a slot that may still be filling is accepted
   * - ``terms_left``, ``open_slots``, ``slots``, ``tables``, ``tenant_cfg``, ``credits``, ``epoch``, ``notes``
     - queries and state. ``notes`` lists stimulus that the specification
       leaves undefined, and dropped packets

A slot (``cnmp_rank_slot``) keeps the tags of its first packet and its terms
(``cnmp_term``) in index order, each with its elements ``x``, FP32 term ``p``
and float64 product ``exact``. A default-mode chunk is checked element by
element against the float64 sum of the slot's terms within
``(n+1)*2^-24*sum(|w*x|) + (n+1)*2^-150`` (``n`` the slot's row count), or
equal bit for bit to ``fold_terms``, which covers an overflowing partial sum.
Infinities and NaN are checked exactly, deterministic terms bit for bit, and
the header fields exactly, with the freedoms listed under model readings.

System model
~~~~~~~~~~~~

``cnmp_system_model`` models ``cnmp_host_top`` with the rank engines behind
it. It holds the AXI image ``mem`` and one ``cnmp_rank_model`` per
destination in ``ranks[2*channel + rank]``.

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``reset()``
     - host ``rst_n``. The rank models keep their state
   * - ``apb_write``, ``apb_read``, ``doorbell(tenant, tail)``
     - host registers (with indirect rank access through ``RANK_REG_CTRL``)
       and doorbells
   * - ``fetch(tenant)``, ``predict_descriptor(tenant, desc, desc_index)``
     - predicts every descriptor from ``SQ_HEAD`` to ``SQ_TAIL`` into
       ``expected[tenant]``
   * - ``map_index(table_id, index, dest, local_row)``
     - the interleave, returning the pattern entry's valid bit
   * - ``bag_packets(e, bag, rank_slot, merge_slot, gen)``
     - instruction packets of one bag in a fixed packing, for driving rank
       models
   * - ``note_bag_abort(e, bag, cause)``, ``note_axi_read_error(e)``
     - aborts that the testbench causes (timeout, teardown, AXI errors, link
       start)
   * - ``check_output``, ``check_outputs(e, image, fill)``, ``check_completion``
     - one vector, every vector of a descriptor in an image prefilled with
       ``fill`` (aborted bags must still hold it), one completion entry

A ``cnmp_desc_expect`` holds a descriptor's prediction and gives the expected
``cpl_t`` with ``completion()``. Each of its ``cnmp_bag_expect`` entries holds
the bag's terms in index order, its abort flag and causes, ``det_value`` (the
index-order chain, through the MEAN division) and ``sum_ref`` (the float64
reference with its bound, ``n`` being the bag length, and one value reachable
in default mode).

Model readings
~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the reading below
and accepts nothing wider.

* A NaN element of an FP32, FP16 or BF16 row is returned as 0x7FC00000, even
  in a term that passes through no arithmetic.
* Every burst of a row is read, so an uncorrectable beat in a burst that holds
  neither elements nor parameters still poisons the row.
* ECC injection is tied to a burst address and applies to every read of it.
* The first cause of a bag is the cause of its first poisoned row in index
  order, then the abort mark. Because bounds and ECC errors are found at
  different pipeline points, the check accepts any cause that occurred in the
  bag. A deterministic term must be flagged if it or an earlier term is
  poisoned, must be clean if the bag has no poison, and may be either
  otherwise. Data of a flagged default-mode partial or a poisoned term is not
  compared.
* ``term_seq`` is compared for deterministic terms only. The other fields of
  status and empty responses are not compared.
* The ownership and slot checks of an instruction packet are made in arrival
  order. A packet without ``first`` for a slot whose ``last`` has been seen is
  dropped as a protocol error. Abort slot for a slot that is free or belongs
  to another tenant does nothing.
* Packets discarded by abort slot, abort tenant or reset rank count in
  ``credits``, and none of them counts as a protocol error. Reset rank keeps
  every register and error counter.
* A deterministic bag with no row at a rank frees its slot at its ``last``
  packet and has nothing to read. A default-mode one reads as +0.0.
* The chunk count of a slot is ``dim/16`` of its table when the first packet
  arrives, and at least one.
* ``term_avail`` at rest is the smaller of the terms left and the term
  capacity of a slot, ``1024/dim``.
* The default-mode bound adds ``(n+1)*2^-150`` for rounding in the subnormal
  range, and a result of infinity or NaN is accepted when ``sum(|w*x|)``
  reaches the FP32 maximum. For MEAN the sum and the bound are divided by the
  bag length.
* A refused descriptor reports ``first_cause`` 10 (malformed), also when the
  table owner is wrong, and counts every bag in ``bags_aborted``.
  ``wgt_ptr`` alignment is checked for WSUM only.
* ``desc_index`` is the ring position, ``SQ_HEAD`` modulo the ring size.
* The completion ``first_cause`` is the cause of the aborted bag with the
  lowest number. The check accepts the cause of any aborted bag of the
  descriptor, because aborts are found out of bag order.
* After an AXI read error, only ``bags_written + bags_aborted = bags`` is
  checked.

Golden vectors
--------------

``dv/scripts/gen_golden.py`` writes fixed cases into
``dv/tests/cases/golden/``, one text file per case plus ``index.txt``. It
decodes FP16 and BF16 through NumPy and ml-dtypes, does every FP32 operation
in softfloatpy (round to nearest even, NaN results made canonical), sums the
float64 reference with NumPy in index order, and checks that every
index-order chain lies inside the default-mode bound. It is rerun with no
arguments from the repository root after any change. ``model_golden_fresh``
runs the script into ``build/`` and fails unless its output equals the
committed files.

Each case is one descriptor with its tables, pattern entries, DRAM bursts,
injected ECC errors and arrays, the decoded elements of every row, and per
bag the abort flag and cause, the index-order chain, the float64 sum and
bound, the fold per destination and the completion fields. A vector is
written one 16-element chunk per line, element ``16c+k`` at bits
``[32k+31:32k]`` of the hex value.

.. list-table::
   :header-rows: 1

   * - Cases
     - Content
   * - ``r1_one_rank_det``, ``r1_two_ranks_det``, ``r1_one_rank_default``, ``r1_two_ranks_default``
     - design review R1: element 0 of five rows is 1.0 and four times
       2^-24. The chain gives 0x3F800000 and the fold on one rank 0x3F800001
   * - ``fp32_sum_one_rank``, ``fp16_wsum_two_ranks_det``, ``bf16_mean_four_ranks`` (and ``_det``)
     - FP formats, every op, empty bags and repeated indices
   * - ``int8_wsum_uneven_det``, ``int8_sum_two_bursts``, ``int4_sum_one_rank``, ``int4_wsum_three_bursts_det``
     - INT formats with their scale and bias, an interleave region where one
       destination owns two entries, rows across the subchannel bit
   * - ``fp32_mean_full_row_det``
     - dim 256 on 1 KiB rows
   * - ``fp32_wsum_long_bag``
     - 400 indices with cancellation, the bound at its tightest
   * - ``fp32_specials_*``, ``fp16_specials_det``, ``bf16_specials_det``, ``int4_param_specials_det``
     - NaN (signaling and quiet), infinities, subnormals, -0.0, overflow and
       NaN scale or bias
   * - ``aborts_sum``
     - decreasing offsets, a bag over 65,535 indices, an invalid pattern
       entry, a local row past the rank's bound, a table of another tenant
   * - ``ecc_last_burst_det``
     - an uncorrectable error in the last burst of a deterministic bag, and
       corrected beats

``model_golden`` loads every case into a ``cnmp_system_model``, checks the
predicted bags, vectors, sums, bounds and completion against the golden
values, then drives each bag through the rank models, chains the terms as the
merge does and checks the result and the slot status. Every check function is
also fed a wrong value (one ulp off, just outside the bound, a wrong tag,
flag, credit or completion field) and must reject it. ``model_rank`` checks
the rank model's protocol rules against values typed from the specification.

Test plan
---------

The tables name the tests as ``make test-<name>`` runs them. The tests of the
other unit testbenches are listed in the unit notes, and those that measure a
target are named under Targets. A test on the known-issues list stays in
the suite (``KNOWN_FAIL`` in the ``tests.mk`` of its testbench).

Rank level
~~~~~~~~~~

Every rank test starts from random initial state on a fixed seed and checks
every chunk against the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``rank_smoke``, ``rank_one_bag``
     - one tenant, one FP32 table, short bags, window always open
   * - ``rank_formats``, ``rank_row_sizes``, ``rank_page_cross``
     - every format at dim 16 to 256 in both modes under random windows, rows
       of 64 B to 1 KiB, and rows that start one burst short of a page end so
       that every row crosses a page or a subchannel
   * - ``rank_bags32``, ``rank_tenants16``
     - 32 bags of one tenant in flight (every slot held), and 16 tenants of
       random row shapes and weights under random windows
   * - ``rank_repeat_index``, ``rank_empty_bags``, ``rank_end_packets``
     - bags that repeat rows up to 20 times, empty bags, and bags that end
       with an end-only packet, in both modes
   * - ``rank_random_2`` to ``_4``, ``rank_det_random_5`` to ``_7``, ``rank_mixed_8`` to ``_10``
     - 2 to 16 tenants of random quotas, depths, tables and ECC errors, with a
       quarter, all or half of the bags deterministic. Seeds 2, 5 and 8 add a
       random timing set and seeds 3, 6 and 9 special values. Terms must be
       bit-exact and in index order although their rows return out of order
       across subchannels
   * - ``rank_one_row_bags``, ``rank_one_row_full_queue``
     - one-row bags split across subchannels (R2), the second with the slow
       queue backlogged by another tenant. A slot shows complete only after
       every burst of its row, and a one-row chunk equals its term exactly
   * - ``rank_full_rate``
     - one- and two-row BF16 bags of dim 128 with concurrent chunk reads (R3,
       R6). No beat dropped, each data bus busy at least 70%
   * - ``rank_window``, ``rank_window_close``, ``rank_window_mid_row``
     - random grants and closes with banks open and with none, 60 closes under
       1 KiB rows with the device bank state checked at every release, and
       closes after an RD of a middle burst of a 1 KiB row
   * - ``rank_window_handover``
     - the controller opens and closes banks of its own between windows. The
       device models check both owners' commands together
   * - ``rank_ecc_single``, ``rank_ecc_double``
     - single-bit errors in every beat position, and double-bit errors in a
       parameter burst and in a deterministic bag's last burst
   * - ``rank_errors``, ``rank_bounds``
     - bounds and owner failures, packets without room, quota overrun,
       unknown slot, depth 0. Other tenants unaffected, no RD outside every
       table
   * - ``rank_abort``, ``rank_reset``, ``rank_link_tag``
     - abort slot around the last packet and against an issued chunk read,
       abort tenant with rows in flight, reset rank and ``rst_n`` under
       traffic, and packets before the first reset rank (dropped, credited
       and counted in ``ERR_PROTOCOL``)
   * - ``rank_invalid_table``
     - bags on a table never written or not valid, in both modes. Every chunk
       read is flagged with cause 2, and the slot stays complete until abort
       slot frees it
   * - ``rank_registers``
     - every register at reset, written twice with random data and read
       back, read-only and unmapped addresses, then every counter after
       traffic
   * - ``rank_large_row_share``, ``rank_reentry``
     - 64-byte against 1 KiB rows at equal weight (share within 3 points of
       0.5), and tenants that leave and rejoin during each other's turns
   * - ``rank_mailbox_depths``, ``rank_term_full``
     - every mailbox FIFO held at its reserved depth with the window closed,
       and every dim's term FIFO filled to ``1024/dim`` terms before any read
   * - ``rank_fp_specials``, ``rank_epoch_wrap``, ``rank_shared_rows``
     - special values and overflow in every format, link tags 254, 255 and 1,
       and two tenants' tables over the same rows
   * - ``rank_bus_busy``, ``rank_fairness``, ``rank_fairness_sliding``, ``rank_first_burst`` and its variants
     - the targets below

System level
~~~~~~~~~~~~

The CI build has one channel with both ranks. The all-channel build has all
12 channels of two ranks, and its tests (``sys_all_channels``,
``sys_teardown_all``, ``sys_det_rate_all`` and ``sys_det_formats_all``) run
by name only. Every system test starts from random initial state on a fixed
seed and ends on one of two cycle watchdogs:

* the test watchdog, a cycle budget set by each test and lowered with
  ``+watchdog=N``;
* the stall watchdog, which fires after 20,000 cycles without progress at any
  port (an AXI or APB handshake, a doorbell, an instruction packet, a chunk
  response or a DRAM read). Status polls do not count, so a host that only
  polls still trips it.

Either one names the step of the test, the completion entries still missing
per tenant and the reads in flight. The one-channel build runs at 800 to
1,200 cycles per second on a loaded machine and the all-channel build at
about 80, so the budgets of ``sys_example`` (600,000 cycles) and
``sys_accuracy`` (800,000) exceed their 300 s limit and a slow run that does
not stall stops on the wall clock first. The model bounds its own loops (one
ring of descriptors per fetch), because a loop that never lets time advance
can stop no watchdog.

Every default-mode vector is checked twice: by the model, which accepts its
reachable value or the float64 bound, and by the testbench against the bound
alone, which reports the worst error as a fraction of the bound per format
(``sys_worst_error_over_bound_<format>``).

The testbench can reset the host, with its AXI memory, and each rank on its
own. On a rank reset the controller model closes the rank's banks, ends its
window and drops the reads the rank had not answered. The reset, teardown and
quota tests run a port monitor at the channel ports. It checks link start
(reset rank with a nonzero tag, and no instruction until a later status shows
that tag with every slot free and every FIFO empty), counts each tenant's
instruction packets against the credits returned, and follows every rank slot
from its bag's first packet until its last read or, after an abort, until a
status shows it free.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``sys_smoke``
     - one tenant, one rank, six WSUM bags of BF16 dim 64
   * - ``sys_example``
     - the call {op=WSUM, fmt=BF16, dim=128, table=7, bags=1024} over both
       ranks, bags of 1 to 16 indices
   * - ``sys_formats``
     - every format at dims 16 to 256, every op, both modes
   * - ``sys_empty_repeat``, ``sys_det_repeat_empty``
     - empty bags, descriptors of only empty bags, and bags that repeat one
       row up to 12 times or alternate two rows on the two ranks, every op,
       default and deterministic. Every empty bag +0.0
   * - ``sys_accuracy``
     - bags of 200 to 400 indices of every format and op in default mode,
       every element within the default-mode bound
   * - ``sys_tenants``
     - four tenants at weights 1:2:4:8, four descriptors each, three in
       flight before the doorbell and one rung while they run
   * - ``sys_long_bag``
     - bags of 3,000, 1,200 and 700 indices through a prefetch region of 256
       indices, in both modes
   * - ``sys_bounds_abort``
     - an index past the table in one default and one deterministic bag of
       one of three tenants. Only those bags abort, and the other tenants log
       no error
   * - ``sys_ring_wrap``
     - submission rings of 4 and 2 descriptors, 12 descriptors each, every
       entry rewritten only once ``SQ_HEAD`` shows it fetched
   * - ``sys_all_channels``
     - 12 channels of two ranks, 16 tenants, every format and op, random AXI
       backpressure. Reports the rates at the host ports and per rank, over
       the run and in its busiest 1,024 cycles (R5)
   * - ``sys_det_r1``
     - the R1 bag on one rank and interleaved over both, next to two
       reorderings of it. Element 0 must be 0x3F800000, and the model's fold
       must differ
   * - ``sys_det_long_spread``, ``sys_det_one_tenant_2000``
     - a 3,000-index FP16 WSUM bag over every rank between two short bags
       (prints ``RATE cycles_per_index``), and a 2,000-index bag with its
       first index on rank 0 and the rest on rank 1 (S4)
   * - ``sys_det_ecc_last``
     - two flipped bits in the last burst of one bag's last row and one in
       another bag, next to a default-mode descriptor and a second tenant.
       Only that bag aborts (status 1, cause 3), one error is logged, and the
       rank ECC counters are exact
   * - ``sys_det_ecc_first_split``, ``sys_err_poison_splitting``
     - an uncorrectable beat in the first row of a 5,000-index (and a
       2,000-index) deterministic bag that is still being split, while a
       second tenant at a small merge quota keeps asking for slots (S1). Only
       that bag aborts
   * - ``sys_det_slow_reader``
     - a deterministic tenant whose chunk reads are held 48 cycles each,
       sharing rank 0 at equal weight with a backlogged default-mode tenant,
       whose burst share over 8,192 cycles must stay within 3 points of its
       weight share
   * - ``sys_det_random``
     - three tenants with random quotas, mixed deterministic and default
       descriptors of short bags over tables of 64, 16 and 4 term places,
       and a random poll interval, channel ready rate and chunk read hold
   * - ``sys_det_out_of_order``, ``sys_det_rank_speed``
     - one tenant's deterministic descriptors over ranks of different speeds
       (rank 1's window held closed for long spans, or rank 1's timing slow),
       so that later bags are ready first. Completions in descriptor order on
       AW, and in ``sys_det_rank_speed`` at least one vector written before
       that of a bag started ahead of it
   * - ``sys_det_rate``, ``sys_det_rate_all``
     - the example call in deterministic mode over one channel and over all
       24 ranks (``make TEST_TIMEOUT=6600 test-sys_det_rate_all``). Prints
       ``RATE cycles_per_index`` from the doorbell to the completion entry
   * - ``sys_det_formats_all``
     - every format and op in deterministic mode over all 24 ranks. The
       testbench fails on a table number that does not fit the 64 descriptors
   * - ``sys_det_teardown``, ``sys_det_teardown_all``
     - tenant 0's four deterministic descriptors torn down with bags in
       flight on every channel of the build, while tenant 1 runs four
       deterministic descriptors of 16 bags. Tenant 1 must still be busy at
       the teardown and finish bit-exact with no error logged
   * - ``sys_abort_last_chunk``
     - 576 one-chunk bags while ``TIMEOUT`` steps from 24 to 261 cycles
       across their round trip, so that timeouts meet bags' last chunks.
       Every bag is written or aborted, and ``ERR_COUNT`` equals the aborted
       count
   * - ``sys_mid_bag_switch``
     - the index reads of tenant 1 past its 24th line are held, so its
       900-index bag stops in the split while tenant 2 runs 72 bags on the
       same channel (R7). Tenant 2 must finish while the reads are held, and
       tenant 1 must have sent exactly the entries it could read
   * - ``sys_teardown``, ``sys_teardown_all``
     - tenant 0 is torn down once it holds a rank slot at every rank, next to
       tenants that run on (R8), over one channel and over 24 ranks. Every
       rank gets abort tenant and no later instruction, every fetched
       descriptor completes (unfinished bags with cause 9) and no other does,
       and every slot and credit comes back
   * - ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``
     - host ``rst_n`` for 3 to 30 cycles, rank 0's ``rst_n``, or both, under
       traffic of three tenants (R10, S3), then the registers written again.
       Bags that touch a reset rank may abort with cause 12 (or 2 once its
       tables are cleared), every other vector is exact, the port monitor's
       link start and credit checks hold, and no rank counts a protocol error
   * - ``sys_window_mid_row``
     - windows of 40 to 440 cycles with gaps of 40 under 1 KiB FP32 rows in
       both modes, with at least 10 closes while a row has been read only in
       part (``sys_window_closes_mid_row``)
   * - ``sys_rank_quota``
     - four tenants with rank slot quotas 1, 1, 2 and 4, merge quotas 1, 2, 3
       and 16, and 80 bags each. The port monitor checks both quotas at every
       bag, and the three small quotas must be reached
   * - ``sys_reg_map``
     - every host register at reset and under random writes with strobes,
       unmapped words, write-1-to-clear bits and a second reset, and the
       register package against ``include/cnmp_regs.h`` through DPI-C
   * - ``sys_reg_rank_indirect``
     - every rank register of both ranks through ``RANK_REG_*`` while tenant
       0 runs, writes of ``RANK_REG_*`` while busy ignored, and absent
       destinations (2, 3, 24, 31) finishing with 0
   * - ``sys_reg_error_log``, ``sys_reg_counters``
     - one cause at a time in its own tenant, with every error log register,
       ``IRQ_STATUS`` and ``irq`` under every single enable bit, then the bag,
       ring, stale and rank counters of three tenants against the model and a
       full completion ring of two entries
   * - ``sys_err_isolation``
     - 16 tenants, of which tenants 3, 7 and 11 hit a bounds error, an
       uncorrectable beat and a timeout (``TIMEOUT`` 5,000). Only those bags
       abort, each of the three logs exactly one error, and the other 13 log
       none
   * - ``sys_err_ecc_single``
     - single-bit errors in each of the 16 beat positions, in data and check
       bits, on both ranks and in the parameter burst of INT8 rows.
       ``ERR_ECC_CORR`` exact per tenant and rank, ``ERR_ECC_UNCORR`` zero
   * - ``sys_err_axi_read``, ``sys_err_axi_write``
     - SLVERR or DECERR on a descriptor, index, offset or weight line, one in
       the middle of a 3,000-index bag (R8), and write errors on an output
       line and a completion entry, each in its own tenant under random
       backpressure. Only that descriptor or bag is affected, and every slot
       and credit comes back
   * - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``
     - a bag is aborted (timeout or bounds) while its rank 1 part waits behind
       a closed window (R9), and bags run until its merge slot has gone to
       another tenant and back, or back with the old generation. After rank 1
       opens no chunk of the old part may come back. The test fails if the
       reuse is not seen
   * - ``sys_err_r2``
     - ``col_bits`` 1 and a table at an odd burst address, so both bursts of
       every 128-byte row sit on different subchannels, in 96 one-row bags
       while another tenant keeps one subchannel busy with misses (R2)
   * - ``sys_err_protocol``
     - the host's rank quota of tenant 0 is 4 while the ranks' own is 1, so
       the ranks drop the bags past the quota, which time out. Tenant 0's
       ``ERR_PROTOCOL`` counts the drops, its log holds the timeout and never
       cause 11, and tenant 1 sees no error

Every ``sys_err_`` test also checks ``STATUS`` idle and every tenant's
``TSTATUS`` idle at the end, and reports ``STALE_DROPS``, the abort slot
packets sent and the merge slot reuse it saw.

Merge unit testbench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/host_merge/tb_host_merge.sv`` runs ``cnmp_host_merge`` alone with
the common checkers and ``cnmp_host_merge_chk``, ``cnmp_host_mg_det_chk`` and
``cnmp_host_mg_cpl_chk`` bound in. It was written from the interface
specification, the host unit interfaces and the merge note, without the
merge's RTL bodies. Task-driven models stand in for the splitter (slots, bag
starts and ends, order trace, descriptor records, quotas, ``mg_sp_stop``),
the 12 ports (chunks in ascending order per source, terms on
``cp_mg_terms``, timeout reports, abort acknowledgments after a random
delay), an AXI write slave with random backpressure and SLVERR, and software
consuming completion entries.

Each default-mode source returns ``fold_terms`` of its terms. A vector is
held to the bound over all the bag's terms, and compared bit for bit where
every element has one or two partials. A deterministic vector is compared bit
for bit with ``chain_terms``. Every abort, error record, stop, grant,
release, counter, stale drop and AW burst is checked as it happens, and at
the end every bag must be written or aborted exactly once and every slot
returned.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``host_merge_basic``, ``host_merge_sources``
     - both modes, every op, dims 16 to 256, empty bags and special values,
       and bags of up to 24 sources arriving in any order
   * - ``host_merge_stale``
     - one slot reused for 42 bags so that its generation wraps twice, with
       chunks of another generation, tenant or source, stale timeout reports
       and timeouts. Each stale chunk is dropped and counted
   * - ``host_merge_repeat``
     - first and last chunks and whole partials sent again, and first chunks
       of deterministic terms sent twice. Every repeat is dropped and counted
   * - ``host_merge_flagged``, ``host_merge_stop``
     - flagged chunks (causes 1, 2, 3 and 13), timeout and link reports,
       flagged terms, and abort-marked bag ends from the splitter. The abort
       names every unread source, the error is logged only after every
       acknowledgment, and a flagged term of an open bag brings exactly one
       ``mg_sp_stop``, whose bag end carries cause 13 while the record gives
       the term's cause
   * - ``host_merge_axi_err``
     - SLVERR on single-burst and 4 KiB-crossing vectors, a deterministic
       vector and a completion entry
   * - ``host_merge_teardown``, ``host_merge_cq``
     - teardown with collecting bags, an open deterministic bag and a full
       ring, and rings of 1, 2 and 16 entries with slow consumers
   * - ``host_merge_random_a``, ``_b``, ``_c``
     - six tenants at random quotas and ring sizes, every fault above at a few
       percent, on seeds 21, 22 and 23
   * - ``host_merge_rate``, ``host_merge_det_rate``
     - 16 tenants of default bags over 24 sources with every port offering
       each cycle (chunks per cycle over 22,000 cycles, and the port cycles
       lost behind a chunk of the same address), and one tenant's
       deterministic call of 300 bags at dim 128 (cycles per term)
   * - ``host_merge_det_window``
     - one tenant's 500 deterministic bags of zero to three terms at dim 16,
       with terms made ready up to 40 cycles late, so that the eight bag
       windows fill, bags finish out of start order and later bags enter the
       ring in the cycle of their own end (design review M5)
   * - ``host_merge_det_park``
     - one tenant's 24 deterministic bags at dim 128. Seven of the first
       eight read from a destination that makes no term for 3,000 cycles and
       the eighth reads 40 terms from another. Each later term of the eighth
       must be granted within 4 cycles of being ready, which is once it is
       made at the rank and the term before it has had its last chunk taken
       (design review M7)

Where the specification leaves the outcome open, the testbench does not
check it: the order of default-mode partials, the source named in an abort
for a flagged last chunk, and the acceptance of a repeated last chunk of a
deterministic term (acceptance uses tags, source and chunk index, not
``term_seq``, so only earlier chunks are repeated). After a generation wrap,
a chunk matching a live bag is kept out by the port's fence, so none is sent.

Corner cases and design review rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - Window closing in the middle of a 1 KiB row
     - ``rank_window_mid_row``, ``rank_window``, ``sys_window_mid_row``
   * - Empty bags, bags that repeat an index
     - golden cases, ``rank_empty_bags``, ``rank_repeat_index``,
       ``sys_empty_repeat``, ``sys_det_repeat_empty``
   * - Uncorrectable error in a bag's last burst in deterministic mode
     - golden case ``ecc_last_burst_det``, ``rank_ecc_double``,
       ``sys_det_ecc_last``
   * - Partial of a timed-out generation arriving after its slot is reused
     - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``, ``host_merge_stale``
   * - Tenant torn down with bags in flight on every channel
     - ``sys_teardown`` (both ranks of one channel), ``sys_teardown_all``
   * - R1
     - golden R1 cases, ``rank_det_random_5``, ``sys_det_r1``,
       ``sys_all_channels``
   * - R2
     - ``rank_one_row_bags``, ``rank_one_row_full_queue``, ``sys_err_r2``
   * - R3, R6
     - ``rank_full_rate``, ``rank_bus_busy``
   * - R4
     - ``rank_first_burst``
   * - R5
     - ``sys_all_channels``
   * - R7
     - ``sys_mid_bag_switch``
   * - R8
     - ``sys_err_axi_read``, ``sys_teardown``
   * - R9
     - ``sys_err_gen_wrap``, ``sys_err_stale_reuse``, protocol model
   * - R10
     - ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``, ``rank_reset``,
       ``rank_invalid_table``, protocol model

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured by
   * - Each subchannel's data bus busy at least 70% of 200,000 cycles on
       random indices over 16 tables of 256-byte BF16 rows with a window open
     - ``rank_bus_busy``, and ``rank_dram_sched_perf`` at unit level
   * - Burst share within 3 points of weight share in every 65,536-cycle
       window, four backlogged tenants at 1:2:4:8
     - ``rank_fairness`` (two back-to-back windows), ``rank_fairness_sliding``
       (every window on a 1,024-cycle step over four windows' length), and
       ``rank_sched_fair`` at unit level
   * - First burst of a new tenant within 1,500 cycles with 15 others
       backlogged, for BF16, INT4, the new tenant's rows on one bank, every
       tenant's rows on one bank, and 1 KiB rows for the others with the new
       tenant's rows past its quantum
     - ``rank_first_burst``, ``rank_first_burst_int4``,
       ``rank_first_burst_one_bank``, ``rank_first_burst_all_one_bank``,
       ``rank_first_burst_large_rows``, and ``rank_sched_first_pick``,
       ``rank_sched_first_pick_int4``, ``rank_sched_first_pick_slow`` and
       ``rank_sched_first_pick_refill`` at unit level
   * - Last command within 48 cycles of a close request with the default
       timing set, every bank closed
     - ``rank_window_close``, ``rank_window``, and ``rank_dram_sched_window``
       at unit level
   * - Deterministic results bit-exact against index-order FP32, default
       results within ``(n+1)*2^-24*sum(|w*x|)`` of the float64 sum
     - ``model_golden`` for the model, and ``rank_formats``,
       ``rank_det_random_5``, ``sys_det_r1`` and ``sys_accuracy`` for the
       design

Cover points
------------

The cover points are cover properties and covergroups in two bound modules,
``cnmp_rank_cover`` (bound into ``cnmp_rank_top``) and ``cnmp_host_cover``
(bound into ``cnmp_host_top``), listed in the checker file lists. A
covergroup bin is named by its group, coverpoint and bin, and a cover
property by its label. ``make coverage`` takes the list of points from these
two sources, so a point is added or renamed there and in the table below
together. Verilator merges the points of generate copies into one, so a point
that the plan asks for per tenant or per beat is written out once for each.
A point that no passed test hits fails its check, unless it stands in
``dv/coverage/cover_known.tsv`` with its reason.

.. list-table::
   :header-rows: 1

   * - Plan entry
     - Cover points
   * - Every format with every op, in both modes
     - ``cg_host_op_format.op_fmt_mode`` (30 bins, descriptors taken by the
       splitter), ``cg_rank_format.fmt_weighted_mode`` (20 bins, bursts
       entering the reduction, where SUM and MEAN are both unweighted)
   * - Dim 16 and 256, rows of 64 B and 1 KiB, INT parameters in a later
       burst
     - ``cg_rank_format.dim``, ``cg_rank_format.row``,
       ``cg_host_op_format.dim``, ``cp_int_param_later_burst``
   * - Bag length 0, 1, 4, 5 and over 64 (one to four copies and a copy
       wrap), empty bags, repeated index
     - ``cg_host_bag_length.length`` (bag starts at the merge, so lengths are
       per bag and not per rank), ``cp_empty_bag``, ``cp_repeat_index`` (an
       index equal to an earlier one of the same bag in the same item or the
       item before)
   * - Bags spread over 1, 2 and 24 ranks
     - ``cp_bag_ranks_1``, ``_2``, ``_24`` (written bags by the sources of
       their bag end)
   * - The same row in two tenants' bags
     - ``cp_same_row_two_tenants``
   * - Deterministic term FIFO full at every dim from 16 to 256
     - ``cp_term_fifo_full_dim16`` to ``_dim256``, one per multiple of 16
   * - Every cause code from 1 to 13 in a completion entry or error log,
       except cause 11, which a rank counts only in its own ``ERR_PROTOCOL``
     - ``cp_cause_<name>_logged`` for each cause written to the error log by
       the descriptor fetch or the merge (``bounds``, ``owner``, ``ecc``,
       ``timeout``, ``axi_rd``, ``axi_wr``, ``offsets``, ``bag_len``,
       ``teardown``, ``desc``, ``link``, ``abort``, for example
       ``cp_cause_link_logged``), ``cp_cause_protocol_counted`` for a
       packet that a rank drops and counts in ``ERR_PROTOCOL``, and
       ``cg_rank_cause`` for the causes of the rank's error responses
   * - Window close in the middle of a row, with open banks and with none,
       close sampled in the cycle an ACT is selected
     - ``cp_window_close_mid_row``, ``cp_window_close_banks_open``,
       ``cp_window_close_banks_closed``, ``cp_window_close_act_select``
   * - Corrected error in each of the 16 beat positions, uncorrectable error
       in a deterministic bag's last burst and in a row's only burst
     - ``cp_ecc_corrected_beat_0`` to ``_15``,
       ``cp_ecc_uncorr_det_last_burst``, ``cp_ecc_uncorr_only_burst``
   * - Wrap of the credit counter (256), the generation (16), the epoch
       (skipping 0), the submission ring and the completion ring with its
       phase flip
     - ``cp_credit_wrap``, ``cp_generation_wrap``, ``cp_epoch_wrap``,
       ``cp_submission_ring_wrap``, ``cp_completion_ring_phase_flip``
   * - Slot quota reached, every mailbox FIFO at its reserved depth, tenant
       with depth 0, chunk read of a slot that is not complete
     - ``cp_slot_quota_reached``, ``cp_mailbox_at_depth_t0`` to ``_t15``,
       ``cp_mailbox_depth_zero``, ``cp_chunk_read_not_complete``
   * - Both read queues full, the return buffer full, the row-hit cap reached
     - ``cp_read_queues_both_full``, ``cp_read_queue_full_sc0`` and ``_sc1``,
       ``cp_return_buffer_full``, ``cp_row_hit_cap_sc0`` and ``_sc1``
   * - Each timing parameter the binding constraint of some command
     - ``cp_binding_t_rcd``, ``_t_rp``, ``_t_ras``, ``_t_rc``, ``_t_ccd_s``,
       ``_t_ccd_l``, ``_t_rrd_s``, ``_t_rrd_l``, ``_t_faw``
   * - Stale generation arriving after its slot is reused, two chunks for one
       merge chunk in one cycle, abort slot against an issued chunk read
     - ``cp_stale_gen_after_reuse``, ``cp_two_chunks_one_merge_chunk``,
       ``cp_abort_slot_chunk_read_issued``
   * - A term count of zero with its slot open, an abort against a bag's
       last chunk
     - ``cp_term_count_zero_open``, ``cp_abort_last_chunk``
   * - Teardown with bags in flight on every channel
     - ``cp_teardown_every_channel``
   * - AXI backpressure seen by the host (stalls on AR, AW and W, gaps between
       the R beats of a burst, B responses that the memory delays, and B held
       while the host is not ready), ``rresp`` and ``bresp`` errors, a full
       completion ring holding back only its own tenant
     - ``cp_axi_ar_backpressure``, ``cp_axi_aw_backpressure``,
       ``cp_axi_w_backpressure``, ``cp_axi_r_valid_gap``,
       ``cp_axi_b_delayed``, ``cp_axi_b_backpressure``,
       ``cp_axi_rresp_error``, ``cp_axi_bresp_error``,
       ``cp_completion_ring_full_other_posts``
   * - Zero of both signs, subnormal, infinite and NaN inputs (signaling and
       quiet) in every format, and a result that overflows to infinity
     - ``cp_fp_<kind>_<format>`` for the kinds ``pos_zero``, ``neg_zero``,
       ``subnormal``, ``inf``, ``nan`` and ``overflow`` and the formats
       ``fp32``, ``fp16``, ``bf16``, ``int8`` and ``int4`` (30 points)

One plan entry has no cover point: an uncorrectable error in a parameter
burst.

Some points need a rule to be observable in one cycle:

* A timing parameter binds a command when the command issues exactly that
  many cycles after the command that starts it, for example an RD ``tRCD``
  cycles after the ACT of its bank. ``tCCD_S`` and ``tRRD_S`` count only when
  the command before was in another bank group, and ``tFAW`` is measured from
  the fourth ACT back.
* A close is in the middle of a 1 KiB row when the last RD of a subchannel
  was neither among the first two nor the last two bursts of such a row.
* A stale chunk is one that the merge drops for its generation, which the
  design only sees once the slot has been given again.
* A ring wraps when its head or tail index returns to entry 0, and the
  completion ring's phase flips there.
* A deterministic slot's term FIFO is full when ``term_avail`` times the
  slot's dim is at most 1,024 and one more term would not fit.
* The same row is read for two tenants when a read queue request goes to a
  DRAM location (subchannel, bank group, bank, row and column) whose last
  request was for another tenant.
* Abort slot meets an issued chunk read when the packet arrives in the cycle
  of a chunk read of that slot, or while such a read has no response yet.
* A term count of zero with its slot open counts the first term of a
  deterministic slot whose term count fell to zero while the slot stayed
  open and was not aborted.
* An abort meets a bag's last chunk when a timeout report, another source's
  flagged chunk or a teardown start reaches the merge within two cycles of
  the chunk that completes a default-mode bag. ``sys_abort_last_chunk``
  steps ``TIMEOUT`` across the round trip of one-chunk bags to reach it.
* An input kind is taken as a burst enters the reduction: the elements below
  ``dim`` for FP32, FP16 and BF16 rows, and the scale and bias for INT8 and
  INT4 rows (an FP16 subnormal parameter arrives as an FP32 below 2^-14). A
  result overflows when a chunk without ``error`` holds an infinity while no
  element, parameter or weight of its slot was infinite or NaN since the slot
  became active.
* The host keeps ``rready`` high, so R backpressure is taken as a cycle
  without ``rvalid`` after a beat that was not its burst's last.
* Two chunks for one merge chunk count when both are offered in one cycle,
  whether or not the merge takes them in that cycle.
* The teardown point takes every channel of the build. In the one-channel
  build of CI it means both ranks of channel 0 (``sys_teardown``). All 12
  channels are reached only by ``sys_teardown_all``, and ``make coverage``
  merges its data when that test has passed in the same build folder.

The merge unit testbench binds ``cnmp_host_cover`` into the merge too, with
the ports of the other units held idle, and is built with coverage like the
top-level testbenches. Its hits do not count for the host top, because the
idle ports could make a point count a tie-off. ``make coverage`` counts a
point of a top only from runs whose cover module sits inside that top and
prints the merge testbench's hits beside it as not counted. The points of
two channel ports in one cycle and of 24 ranks need more than the one
channel of the CI system build, so they stand in ``cover_known.tsv``.

Formal proofs
-------------

``make formal`` runs SymbiYosys on one harness per unit in ``dv/formal/``. A
harness constrains the unit's inputs with assumptions, keeps the ghost state
its properties need and asserts them as immediate assertions, which is all
Yosys reads. Each property stands again as concurrent SVA in a bound checker
that every Verilator test building the unit runs (the ``_formal_chk``
checkers hold those that no other checker had).

The merge slot, release order, DRAM scheduler and credit harnesses read a
copy of ``cnmp_pkg`` with smaller sizes, which a ``sed`` line of the sby
script writes from the package, and each stops elaboration when the sizes it
reads are not the ones it was written for. The scheduler and mailbox
harnesses run their units at full size and narrow them through assumptions.
A small size must leave a spare value in its index field, because the RTL
compares indices against casts such as ``DEST_W'(NUM_DEST)``, so the merge
harness uses 4 destinations in a 3-bit source field rather than 8.

A ``prove`` task is complete by k-induction, a ``bmc`` task is bounded and
holds for every input sequence up to its depth from reset, and a ``cover``
task fails unless every cover statement is reached within its depth. The
check name says which, from the task's own mode and depth lines (for example
``formal-host_mg_slots_ownership-complete``,
``formal-rank_dram_sched_rules-bounded14``,
``formal-rank_dram_sched_reach-cover16``). A proof that fails, ends UNKNOWN
or ERROR, or runs past ``FORMAL_TIMEOUT`` (900 s of wall time) fails.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Configuration
     - Kind
     - SVA in the tests
   * - ``rank_sched_credits``
     - Read queue and return buffer free counts equal their size less the
       entries picked and not given back, and every pick is of a backlogged
       tenant while the mailbox has room.
     - 16 tenants, any weights, rows of 1 to 16 bursts and markers, any
       return pattern within what is held
     - complete, depth 2
     - ``a_rq_capacity``, ``a_rq_not_negative``, ``a_rb_capacity``,
       ``a_rb_not_negative``, ``a_pick_backlogged``
   * - ``rank_sched_deficit``
     - Every signed deficit stays from -32 (one early row from one row of
       debt) to 45 (a carry of 15 and a quantum of 30).
     - as above
     - complete, depth 6
     - ``a_deficit_bound``
   * - ``rank_sched_first_pick``
     - A tenant backlogged from idle gets its first row within 40 cycles,
       with at most 112 rows of others picked meanwhile (two turns of 45
       bursts and one early row of every other tenant).
     - 3 tenants at weights up to 7, mailbox room always, credits back in the
       next cycle
     - bounded, depth 45
     - ``a_first_pick_bound`` (rows of others)
   * - ``rank_mailbox_order``
     - Packets are written only inside their tenant's region and refused for
       room only when it is full, no FIFO passes its depth, no slot quota is
       exceeded, and a tracked packet reaches the head intact after exactly
       the packets ahead of it.
     - 2 tenants in disjoint regions of 1 to 3 entries, slot quota up to 2,
       rank slots 0 to 3, table 0, up to 2 entries per packet, RAM words of
       8 bits
     - bounded, depth 6
     - ``a_push_in_region``, ``a_refuse_own_full``, ``a_pop_in_order``,
       ``a_queued_count``, ``a_count_range``, ``a_quota``
   * - ``rank_mailbox_entries``
     - The order properties, and the registered head entry and entry after
       the head equal the flop entries they stand for. The deeper bound lets
       a FIFO of three entries pop its third, which first happens at step 7.
     - as above
     - bounded, depth 8
     - ``a_head_entry``, ``a_next_entry``
   * - ``rank_mailbox_flags``
     - The decoder's registered head flags (slot aborted, term fits, marker
       on offer) and ``mbx_sched_ready`` equal a lookup of the slot table and
       term rings in every cycle.
     - as above, slots freed only when closed with no packet queued, term
       places given back in any pattern
     - bounded, depth 8
     - ``a_marker_flags``, ``a_aborted_flags``, ``a_ready_flags``
   * - ``rank_rr_release_order``
     - The bursts of each deterministic slot go to the reduction in
       allocation order, each once, and a poisoned, uncorrectable or
       discarded burst leaves in its own place with the poison flag.
     - 4 return buffer entries, 4 rank slots (2 deterministic), 3-bit
       allocation numbers, no INT rows, fills and discards in any order
     - bounded, depth 10
     - ``a_release_in_order``, ``a_release_poison_in_place``
   * - ``rank_dram_sched_rules``
     - No command outside a window, no ACT after a close request, every
       timing parameter met, RD only to the open row, every bank closed while
       released, and at most four reads pass an older miss of their bank
       between two row changes.
     - one subchannel with the window controller, a read queue of 8 entries
       with at most 6 queued, 2 bank groups of 2 banks, 2 rows, 4 rank slots,
       timing values of 1 to 5 (tFAW up to 10), hit cap 4
     - bounded, depth 14
     - ``a_in_window``, ``a_act_allowed``, ``a_trcd`` to ``a_tfaw``,
       ``a_closed_outside_window``, ``a_row_hit_cap``
   * - ``host_mg_slots_ownership``
     - An offered slot is free and carries its generation, a bag goes to the
       writer or the abort unit once, and a chunk is added only to a held
       slot of its own tenant with the current generation.
     - 2 slots, 1-bit generation, 2 tenants, 4 destinations, 4 lanes, free
       chunk headers and reports, neighbours as their ports specify
     - complete, depth 4
     - ``a_offer_slot_free``, ``a_start_slot_free``, ``a_free_owned``,
       ``a_chunk_owner``
   * - ``host_cp_poll_credits``
     - The credits taken from a status never pass what the rank has counted,
       which never passes the packets sent, and every return is of at least
       one credit.
     - one rank's poll unit, a rank counter that counts at most the packets
       received, one mailbox of packets outstanding, a link start drain of 4
       cycles
     - complete, depth 3
     - ``a_credit_within_sent``, ``a_credit_positive``

The credit proof shows that the port never hands the splitter a credit that
the rank has not returned, so the splitter's count (packets sent less
credits seen) never goes negative.

The merge proof closes by k-induction at depth 4 because its harness also
asserts 14 helper invariants that tie the slot table to the ghost state
(phase, generation against use count, writer and abort ownership, tenant of
a held slot). They name harness state, so they have no SVA copy. A
generation update that no longer advances on a free makes the induction step
fail at ``a_gen_uses``, so the invariants are not vacuous.

Each harness with a small configuration has a cover task of its own, run as a
check of its own in ``make formal``.

.. list-table::
   :header-rows: 1

   * - Cover task
     - Events, with the step at which each is first reached
   * - ``host_mg_slots_reach``, depth 16
     - a chunk accepted (3), a slot taken again after its free (8), a slot
       whose generation has wrapped taken for its third use (14)
   * - ``rank_rr_release_reach``, depth 10
     - an entry allocated again (5), a poisoned data burst released (6), the
       second release of one slot (7)
   * - ``rank_dram_sched_reach``, depth 16
     - PREA (3), RD (5), a bank at its row-hit cap of four reads past an
       older miss (12), a PRE that the cap forced while hits of the open row
       still waited (13)
   * - ``host_cp_poll_reach``, depth 24
     - a credit return taken by the splitter (20), and one taken while a
       packet of the same tenant is still uncounted at the rank (20)

Every event of the release and DRAM covers falls inside the depth of its
bounded proof. Deeper steps cost minutes each, and neither abc pdr nor a
k-induction with helper invariants converged on these two harnesses, so they
stay bounded. The mailbox harness has one more cover task, ``flags_reach``,
outside ``make formal``.

The mailbox keeps the entry after each tenant's head in a register, and the
two checks of those registers have a task of their own,
``rank_mailbox_entries`` (bounded, depth 8), because with them in the flag
task the flag proof had not reached depth 8 after 18 minutes. The entry task
fails at step 7 when the refill is fetched from the entry after the head
instead of the one after that, which the order proof at depth 6 does not
see. The same fault trips ``a_next_entry`` in ``rank_random_2``.

What the small configurations leave out:

* The scheduler proofs leave the read queue holdings free, which covers more
  than the real queues do. The first-pick proof holds for three tenants at
  weights up to 7 and backlogs that start early in its depth, so the
  1,500-cycle target with 15 tenants stays with the tests. Its bound allows
  two turns of other tenants, because a tenant chosen as next in the cycle
  before the newcomer was marked new takes its turn first.
* The mailbox proofs cover two tenants and four rank slots, with RAM words
  free above the low 8 bits. The rows that markers and term places give are
  left to the tests.
* The release proof has no INT rows and no default-mode release, and its
  depth reaches an entry reuse but not a wrap of the 3-bit allocation
  numbers.
* The DRAM proof has the other subchannel answering PREA at once and no
  discards, and its depth holds one row-hit cap of a bank, not two.
* The merge proof is of the slot table alone. The full 256 slots and 4-bit
  generation are checked by the same properties as SVA in the tests, and the
  add pipeline, writer, abort unit and order unit are modeled by their port
  contracts.
* The credit proof is of one rank's poll unit. The splitter's counters are
  checked by ``a_credit_no_underflow`` and ``a_credit_bound`` in the tests
  only.

The scheduler harness found two faults, both fixed in the RTL: a newly
backlogged tenant given an ordinary turn before its new flag was seen, which
then waited eight rounds for its first row, and an early credit kept after
the turn holder's head left, which took a deficit below -32.

Coverage
--------

``make coverage`` runs no simulation. It reads the data files that ``make
test`` wrote from builds made with ``--coverage-line --coverage-user``, in
which ``dv/coverage/coverage.vlt`` turns line points off in the checkers,
cover modules and testbenches, so only the design carries them. Every run of
a test binary writes its own file under ``BUILD_DIR/coverage/data`` and
removes those of its earlier run. ``make coverage`` merges the files of every
test whose last run passed (known issues that passed included), writes
``coverage.info`` and annotated sources, and prints the figures of both tops,
the missed lines and branches (``BUILD_DIR/coverage/<top>.missed``) and every
cover point with ``dv/coverage/coverage_report.py``. It counts one check per
figure (floor 90%) and per cover point. A build with ``COVERAGE=0``, such as
a mutant's copy, has no coverage.

Counting
~~~~~~~~

A coverage point is a source position: file, line, column, kind and arm. Its
hits are summed over every instance in every testbench, unit testbenches
included. A top owns the points that appear inside one of its instances (the
rank engine in the rank, channel port and system testbenches, the host in the
system testbench), in files under ``rtl/`` outside ``rtl/*/chk/``. A module of
the common library therefore counts in both tops.

* A line is a source line that a line or branch point spans, as in the ``DA``
  records of ``coverage.info``. It is hit when any of its points is.
* A branch is one arm of a decision. Verilator 5.052 has no option named
  branch coverage, but ``--coverage-line`` gives every arm a point of its
  own, and we count exactly these arms. Depending on the form of the
  statement, an arm of an ``if``, ``else if`` or ``else`` and every ``case``
  item (``default`` included) is either a line point named ``if``,
  ``elsif``, ``else`` or ``case``, or a branch point named ``if`` or
  ``else``. An ``if`` without ``else`` always gets a pair of branch points,
  the second for its implicit ``else``. A conditional operator that forms a
  whole right-hand side or one arm of another gets a pair too
  (``cond_then``, ``cond_else``). A chain of ``if``, ``else if`` and
  ``else`` is three arms, and a ``case`` without ``default`` counts its items
  only. A conditional operator inside a larger expression gets no point and
  is not counted.
* The ``BRDA`` records of ``coverage.info`` group the points of one line, not
  the arms of one decision, so the branch figure is not taken from them.

Expression and toggle coverage are off. Every exclusion is a row of
``dv/coverage/exclusions.tsv`` with its reason, a whole file or one line, and
the report prints how many lines and branches each top loses to them. An
exclusion that matches no point fails both figures of both tops. The only
rows are the two behavioral RAM models of ``rtl/common/ram_model/``. They
stand in for the ASAP7 macros and are not in the netlist. The modules of the
same names under ``syn/asap7/ram/`` tile the macros and are checked against
the models by ``lib_ram``, outside these figures. No line of the design is
excluded.

Covergroup bins are read from the data file, because ``get_coverage()``
returns 0 in Verilator 5.052, and a cross is reported bin by bin.

Planted bugs
------------

Deliberate one-line bugs show that the bound checkers, model checks and
target monitors fire. ``dv/planted/planted_bugs.tsv`` holds one row per bug
(file, old and new text, the check that must fire, test, commit of the last
run, result and message). ``make planted`` runs ``dv/planted/run_planted.sh``,
which extracts the committed tree with ``git archive`` into
``build/planted/<id>/``, applies the row to that copy only and runs its test.
The old text of every row must occur exactly once in its file, and the design
carries no switch for any bug. A bug is caught only when its test fails on a
checker assertion, a model check, a monitor figure or the cycle watchdog,
never on a build error or the wall-clock limit. The run is outside CI,
because every row builds its own testbench.

Notes on rows whose result needs a reason:

* ``ds_window`` is not caught. By reasoning the edit changes no command,
  because an ACT also needs ``win_ds_act_allow``, an RD or PRE needs an open
  bank, and every bank is closed outside a window. No equivalence check has
  been run on it. ``ds_act_close`` is planted on the window rule in its
  place.
* ``sched_new_first`` is not caught by ``rank_first_burst``, because plain
  deficit round robin over 15 tenants at weight 15 reaches the new tenant
  within two rounds (first bursts after 538 to 980 cycles, against 80 with
  the early turn). Its test ``rank_first_burst_large_rows`` gives the other
  tenants 1 KiB rows and the new tenant eight-burst rows at weight 1, which
  need four quanta, and the bug then takes the first burst past 1,500 cycles.
* ``regs_tras_reset`` is caught only by the figure of ``rank_window_close``.
  ``a_last_command_bound`` of the window checker applies only while the
  registers hold the default timing set, which this bug changes.
* No bug is planted for ``a_chunk_once`` of the merge checker. No source
  repeats a chunk in the system tests, and the merge's own chunk order check
  drops a repeat before the checker would count it, so by reasoning a
  one-line fault in the merge alone does not reach it.

Mutants
-------

``make mutants`` checks that the tests catch faults that nobody chose. A
mutant is a one-line RTL change drawn at random, applied to its own copy of
the design and run against one test. ``dv/mutants/mutants.tsv`` has one row
per mutant (unit, class, file and line, old and new text, test, waiver reason
and last result). ``dv/mutants/run_mutant.sh`` extracts the committed tree
into ``BUILD_DIR/mutants/copies/<id>/``, replaces the old text once on the
line holding it nearest the recorded line, and runs ``make test-<test>`` in
the copy at ``-O0`` (``MUTANT_CXX_FLAGS``). CI runs every row. An edit that
moves a mutated line updates the row's line (and file, if the statement
moved), so that its old text is still found there.

A mutant passes when it is killed (its test fails on a checker assertion, a
model or testbench check or the cycle watchdog), proved equivalent (its row
names ``eqy`` as the test and ``dv/mutants/<id>.eqy`` proves it), or waived
with the reason in its row. At most two rows may be waived, and more waivers
fail every waived row. A passing test, a build failure and the wall-clock
limit are never a kill. A row fails when its old text is not found, when its
new text leaves the file as it was, or when its test is a known issue. The
design carries no switch for any mutant.

Drawing the lines
~~~~~~~~~~~~~~~~~

The candidate lines of a unit are printed by ``dv/mutants/candidates.sh``. A
candidate is a statement: an ``assign``, a blocking or nonblocking assignment
(a field of an assignment pattern included), an ``if``, ``else if`` or
``case`` condition, a case item or a ``return``. Declarations, parameters,
enumeration items, comments, ``begin`` and ``end``, ``for`` headers, port
lists and connections are left out, and so is the reset branch of every flop,
because a reset value sets state rather than computing it.

The 30 mutants are shared among the units in proportion to their candidate
lines, rounding by largest remainder. The tops are left out, because they hold
connections only, and so is the reciprocal table of the MEAN divider, which
is a generated constant table.

========================== =========== ======= ============================
Unit                       Candidates  Mutants Testbench of the tests
========================== =========== ======= ============================
Host descriptor fetch      549         4       ``tb_host_desc_fetch``
Host splitter              567         4       ``tb_host_splitter``
Host channel port          548         4       ``tb_host_chan_port``
Host merge                 620         4       ``tb_host_merge``
Host registers             310         2       ``tb_host_regs``
Rank mailbox and decoder   238         1       rank testbench
Rank scheduler             134         1       ``tb_rank_sched``
Rank address generator     134         1       rank testbench
Rank DRAM scheduler        217         1       ``cnmp_rank_dram_sched_tb``
Rank read return           144         1       ``tb_rank_read_return``
Rank reduction             217         1       ``tb_rank_reduce``
Rank result and registers  244         2       rank testbench
Common library             107         1       ``tb_fifo``
FP units                   397         3       ``tb_fp_dequant``, ``tb_fp_mul``
========================== =========== ======= ============================

A unit's files are those of its prefix in ``rtl/host/`` (``cnmp_host_df_*``
with ``cnmp_host_desc_fetch``, ``cnmp_host_sp_*`` with
``cnmp_host_splitter``, ``cnmp_host_cp_*`` with ``cnmp_host_chan_port``,
``cnmp_host_mg_*`` with ``cnmp_host_merge``, ``cnmp_host_regs*``). In
``rtl/rank/`` the mailbox unit is ``cnmp_rank_mailbox``, ``cnmp_rank_decoder``
and ``cnmp_rank_mbx_pkg``, the scheduler ``cnmp_rank_sched`` and
``cnmp_rank_slots``, the DRAM scheduler ``cnmp_rank_dram_sched``,
``cnmp_rank_ds_*`` and ``cnmp_rank_window``, the read return
``cnmp_rank_read_return`` and ``cnmp_rank_rr_*``, the reduction
``cnmp_rank_rd_*``, ``cnmp_rank_unpack``, ``cnmp_rank_acc`` and
``cnmp_rank_reduce``, and the result unit ``cnmp_rank_res_fold``,
``cnmp_rank_result`` and ``cnmp_rank_regs``. The library is ``cnmp_pkg``,
the arbiters, FIFOs, priority encoder, reset synchronizer and RAM models, and
the FP units are the converters, adder, multiplier, divider, dequantizer,
``cnmp_fp_lzc`` and the Hsiao modules.

The lines were drawn once, at commit e4a2f24, with one shuffle per unit::

    dv/mutants/candidates.sh <files of the unit> | shuf

``shuf`` ran without ``--random-source``, so there is no seed file and the
draw cannot be repeated. Each shuffled list was walked from the top. A line
went into the unit's control share when it drives or tests a valid, ready,
enable, state, flag, count or pointer, or is a condition or case item, and
into its datapath share when it computes data, an address, an index or a
header or register field. Every even share is half control. The single
mutants of the mailbox and decoder, the scheduler, the DRAM scheduler, the
read return and the library are control, and those of the reduction and the
address generator and the three of the FP units are datapath, so 15 of the
30 are control. A line was passed over when its share was full or when it
holds nothing to change (the opening line of an assignment pattern). No line
has been drawn again.

The fault on each line is one of: an inverted condition, an off-by-one, a
wrong operand or bit, a stuck value or enable, or a dropped term.

Every row runs against one test of its unit's own testbench where the unit
has one. The rows of the rank mailbox, address generator and result and
registers name rank tests, because no smaller testbench holds those units,
and each names the shortest rank test that kills it.

Rows that needed more than their first test:

* ``cp_last_chunk`` frees a slot on an empty response, which a rank gives for
  a slot shown complete only after a rank reset that the port has not yet
  seen. ``host_chan_rank_reset_read`` resets rank 1 once a status shows a
  dim-16 slot complete, so that its one chunk read is answered empty, and
  ``a_free_not_held`` fires. The statement drawn in ``cnmp_host_cp_slots``
  has since moved into the assignment of ``last_back``, and the row follows
  it with the same fault.
* ``df_beat_error`` passes the beats after a failed one to the prefetch, so
  a good beat moves the offsets frontier and the index stream reads past the
  offsets that arrived in order. ``host_desc_fetch_offsets_error`` fails the
  second of three offset lines of each descriptor and checks every index read
  against the indices the first line covers. It keeps the offsets in one read
  on purpose, because a later read of the stream moves the frontier past a
  failed line in the clean design too (a listed known issue). If the prefetch
  gated the frontier on the stream error, this mutant would become equivalent
  and would need another test or a proof.
* ``mb_pick_row`` counts the pick of an abort marker as a row pick. On the
  decoder before the registered pick this only added an unused packet RAM
  read and moved the copy counter of a closed slot, so the row was waived.
  It is drawn again on the present decoder, where the same fault also moves
  the row index and can pop the tenant's FIFO. ``rank_abort`` kills it,
  because ``a_pick_outcome`` of the mailbox checker sees two outcomes for the
  first marker pick.

Unit synthesis
--------------

``make synth`` runs a module alone when it is named in ``SYNTH_RANK_UNITS`` or
``SYNTH_HOST_UNITS``, from the configuration and constraints of its top
(1,876 ps at the slow corner, input and output delays of 20% of the period on
every port). The port delays stand in for the neighbouring units, so a path
that crosses units is timed exactly only in a whole-top run. The rows below
are single runs on a loaded machine, on the tree named. Of the 667e08c rows,
the channel port, the accumulators, the unpack, the slot table and the step
unit have changed since, and the host registers and the FP units have not.
Rows marked earlier come from an older tree and have not been rerun since
the scheduler and slot changes.

=========================================== ======= ======= ========== ====================== ==========
Unit, synthesized alone                     Tree    Cells   Area (µm²) Macros                 Setup slack
=========================================== ======= ======= ========== ====================== ==========
``cnmp_host_chan_port`` (12 in the host)    667e08c 90,572  11,901     9 fakeregfile_64x64    +482 ps
``cnmp_host_regs``                          667e08c 110,303 14,517     none                   +133 ps
``cnmp_rank_acc``                           667e08c 172,344 22,187     16 fakeram7_256x256    +787 ps
``cnmp_rank_unpack``                        667e08c 6,880   678        none                   +546 ps
``cnmp_rank_rd_slots``                      667e08c 22,941  3,220      none                   +456 ps
``cnmp_rank_rd_step``                       667e08c 8,981   1,028      none                   +356 ps
``cnmp_fp_dequant`` (per lane)              667e08c 5,104   606        none                   +379 ps
``cnmp_fp32_mul`` (per lane)                667e08c 5,607   672        none                   +367 ps
``cnmp_fp32_add`` (lane, fold and merge)    667e08c 2,596   309        none                   +598 ps
``cnmp_rank_read_return``                   earlier 136,653 20,232     8                      +281 ps
``cnmp_rank_mailbox``                       7b748d9 92,160  10,790     10                     +109.2 ps
``cnmp_rank_decoder`` (in the mailbox)      7b748d9 48,739  5,071      none                   +244.6 ps
``cnmp_host_mg_in``                         74a2fa3 81,871  12,517     none                   +6.9 ps
``cnmp_rank_dram_sched`` (2 in the rank)    earlier 63,029  8,436      none                   +508 ps
``cnmp_rank_regs``                          earlier 50,361  6,522      none                   +798 ps
``cnmp_rank_addr_gen``                      earlier 15,714  1,547      none                   +757 ps
``cnmp_rank_sched``                         e1a66ec 12,618  1,612      none                   +176.8 ps
``cnmp_rank_slots``                         earlier 4,083   563        none                   +875 ps
``cnmp_rank_window``                        earlier 113     19         none                   +1,082 ps
=========================================== ======= ======= ========== ====================== ==========

The mailbox, decoder and scheduler rows are the trees with the registered
pick. The mailbox on the tree before it, with the entry after each head in a
register, met the clock by 26.3 ps (73,665 cells). The worst paths of the
mailbox and the scheduler start at the other unit's outputs, and those of the
decoder at the reduction's term frees, all after the 20% input delay. In the
whole top the pick comes from a flop, and the scheduler's flags come a few
gates after flops. The merge input row is the tree with its two-chunk port
buffers (before the buffers the unit took 13,687 cells and missed by
254 ps). The worst paths of the host registers (28 to 31 levels) run from the merge's
unsent-bag inputs into the error log. Of the other host parts,
``cnmp_host_mg_abort`` (401 cells) and ``cnmp_host_sp_queue`` (8,386) have
been synthesized alone at the settings of ``make pnr``. The descriptor
fetch, the splitter and the merge have not been synthesized whole as units.
The whole-top runs are in the README.

Layout
------

``make pnr`` lays out units of both tops with the stock OpenROAD flow, one
unit at a time and smallest first, because neither top fits the flow's run
time and memory whole. Each unit is taken from the configuration of its top
(``syn/rank/config.mk`` or ``syn/host/config.mk`` with ``SYNTH_UNIT`` naming
the module) and its constraint file, so it is timed at 1,876 ps with input
and output delays of 20% of the period on every port. The unit lists are
``PNR_RANK_UNITS`` and ``PNR_HOST_UNITS`` in ``syn/pnr.mk``.

* A unit is synthesized flat for layout (``SYNTH_HIERARCHICAL=0``), because
  every unit on the list maps in one ABC call within minutes and a flat
  netlist lets the resizer work across the unit's own submodules.
* The floorplan is sized from the cells at 40% core utilization with a
  placement density of 0.60. Macros are placed with a halo of 2 µm.
* Hold is repaired with a margin of 20 ps, because the flow repairs it on
  estimated parasitics and the sign-off timing uses extracted ones.
* After detailed route, ``syn/pnr_check.tcl`` loads the routed database,
  extracts parasitics with OpenRCX and reports the worst setup and hold slack
  at the WC and BC corners. It also counts the signal nets without a routed
  wire and the violations in the detailed router's DRC report, and repeats
  the constraint check of synthesis (every port with a delay, no unclocked
  endpoint, no combinational loop).

A unit passes with every net routed, no router DRC violation, a clean
constraint check and no negative slack at either corner. A missing summary,
a missing line or a line of an unknown form fails the unit.

Units laid out
~~~~~~~~~~~~~~

Each row is one run of ``make pnr-<unit>`` on the shared machine. Cells are
standard cells after route without fillers, taps and decaps. Slack is the
worst path at each corner on extracted parasitics, and DRC is the count of
violations left by the detailed router. None of these units holds a RAM
wrapper, so none places a macro.

========================== ======= ===== ========= ========= =========== ========= === ======
Target                     Commit  Cells Setup WC  Hold WC   Setup BC    Hold BC   DRC Result
========================== ======= ===== ========= ========= =========== ========= === ======
``pnr-cnmp_rank_window``   6df46a7 159   +1,036 ps +86 ps    +1,081 ps   +41 ps    0   PASS
``pnr-cnmp_fp32_add``      6df46a7 2,542 +621 ps   +88 ps    +1,085 ps   +41 ps    0   PASS
``pnr-cnmp_rank_slots``    6df46a7 5,537 +820 ps   +81 ps    +984 ps     +38 ps    0   PASS
``pnr-cnmp_fp32_mul``      71d1cf0 5,485 +377.6 ps +92.8 ps  +968.2 ps   +43.1 ps  0   PASS
``pnr-cnmp_fp_dequant``    e1eb0ff 4,926 +361.7 ps +88.3 ps  +997.3 ps   +40.9 ps  0   PASS
``pnr-cnmp_rank_unpack``   1c58013 268   +716.8 ps +815.7 ps +931.7 ps   +783.6 ps 0   PASS
``pnr-cnmp_host_mg_abort`` 1c58013 561   +932.1 ps +96.1 ps  +1,032.4 ps +44.8 ps  0   PASS
========================== ======= ===== ========= ========= =========== ========= === ======

A unit of a few thousand cells took between half an hour and two hours on
two or three cores, most of it in detailed route, so the rest of both lists
has not been laid out.

Units not laid out
~~~~~~~~~~~~~~~~~~

The units below are larger than the flow can route in a session on this
machine, and none of them takes its sizes as parameters, so none can be laid
out at a reduced size. Only ``make synth`` times them. The reduction
datapath, the result unit and the whole splitter, descriptor fetch and merge
contain them and are also left to ``make synth``.

=============================================== ============= ==================================================
Unit                                            Cells         Reason
=============================================== ============= ==================================================
``cnmp_rank_acc``                               172,344       16 fakeram7_256x256 macros and their ports
``cnmp_rank_read_return``                       136,653       return buffer and 16 Hsiao decoders
``cnmp_host_regs``                              110,303       register file of 16 tenants, 64 tables, interleave
``cnmp_host_chan_port``                         90,572        one port, its channel number an input
``cnmp_host_df_rings``                          79,804        state of the 16 rings
``cnmp_rank_res_fold``                          about 122,000 48 FP32 adders, counted as 48 laid-out adders
``cnmp_host_mg_add``                            not counted   64 FP32 adders and the 256 KiB slot memory
``cnmp_host_mg_slots``, ``cnmp_host_mg_writer`` not counted   slot table, write FIFO and 16 reciprocal tables
=============================================== ============= ==================================================

The adder lane of ``cnmp_host_mg_add`` is laid out as ``cnmp_fp32_add``. A
unit run of the merge writer passed the flow's memory check, and no cell
count of it was kept.

``cnmp_host_mg_det`` was synthesized alone at the settings of ``make synth``
(``make synth-host_mg_det SYNTH_HOST_UNITS=cnmp_host_mg_det``). Before its
picks were registered it took 157,766 cells (19,333 µm²) with a worst setup
slack of +82.0 ps at the WC corner, on the path from a context's trace
position through the 128-way read pick to ``det_trace_rd_pos`` (26 levels).
With the picks registered and contexts parked it takes 161,268 cells
(19,677 µm²) and the worst slack is +445.6 ps, from ``slots_det_cancel``
through the grant pick to a context's ``out_dest`` (24 levels). Neither run
had a violating endpoint. At this size the unit is far beyond what the flow
routes in a session, so its place in ``PNR_HOST_UNITS`` will not finish.

Gate-level checks
-----------------

``make gate`` runs four checks on the synthesized netlists, which are never
committed. ``GATE_RANK_NETLIST`` and ``GATE_HOST_NETLIST`` name them, and by
default they are the netlists that ``make synth`` writes under
``BUILD_DIR/synth``. The RAM macros use the models in
``syn/asap7/ram/models/``. Each check is also a test run by name (``make
test-gate_rank_reset``), outside CI, with a limit of ``GATE_TIMEOUT``
(7,200 s).

* ``gate_rank_reset`` and ``gate_host_reset`` run the netlist in Icarus
  Verilog from X, with no initial value anywhere. Flops, latches and clock
  gates use the platform's models, and every combinational cell is read as
  assignments that ``dv/gate/cnmp_gate_inline.py`` builds from the
  platform's own model of that cell, because the models as they are need
  about 14 GB for the rank. The 169 combinational cells were compared once
  against their inlined form over every 0, 1, X and Z input, with no
  mismatch. ``gate_rank_reset`` passed on the rank netlist of the present
  tree (3.8 minutes, 7.9 GB peak) and on that of the second whole run. The testbench holds ``rst_n`` low for 16 cycles with
  the clock running and every input idle (valids low, readies high, data
  zero), releases it and runs 200 cycles. Every cycle after the release,
  each control output must be 0 or 1. The testbench gives the packed port
  types by width, because Icarus cannot read the package, and a port width
  that differs from the netlist fails the build.
* ``gate_rank_smoke`` runs ``rank_smoke`` in Verilator with the rank netlist
  in place of ``cnmp_rank_top``. Only the testbench's checkers on the top's
  ports are bound, because the signals of the RTL checkers do not exist in
  the netlist.
* ``gate_sys_smoke`` runs ``sys_smoke`` with the host netlist and the two
  rank engines of channel 0 at RTL with their checkers. The host netlist has
  every channel port, so ``dv/gate/cnmp_host_top.sv`` stands in for the top
  and holds the channels that the testbench does not build idle (never
  ready, no response).

.. list-table::
   :header-rows: 1

   * - Top
     - Control outputs checked from X
   * - ``cnmp_rank_top``
     - ``rank_ctl_pkt_rsp_valid``, ``rank_ctl_win_released``,
       ``rank_dram_cmd_valid`` and every bit of ``rank_dram_cmd``
   * - ``cnmp_host_top``
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
       ``m_axi_arvalid``, ``m_axi_rready``, ``s_axi_db_awready``,
       ``s_axi_db_wready``, ``s_axi_db_bvalid``, ``s_axi_db_arready``,
       ``s_axi_db_rvalid``, ``s_apb_pready``, ``host_ctl_req_valid`` and
       ``irq``

The RAM macro models read X from a word that was never written and after a
cycle without a read, and the RAM wrappers do not reset their read-hold
register. The checks from X show that no control output depends on RAM
contents before they are written. In Verilator X becomes a random value, so
only the Icarus runs test X itself.

A whole netlist does not fit in one Verilator model on this machine (about
17 kB a cell, some 20 GB for the rank), so the Verilator builds differ from
the Icarus ones in two ways that keep the netlist's logic:

* Flops and latches come from ``dv/gate/cnmp_gate_seq_cells.v``, which gives
  each SEQ cell the function of its UDP for 0 and 1, checked against the
  UDPs in Icarus over 20,000 random steps. The one case that
  differs, SETN released while RESETN is low, cannot arise, because
  synthesis ties one of the two pins high.
* ``dv/gate/cnmp_gate_share.py`` writes a copy of the netlist in which
  repeated modules are one module, and every module of 2,000 or more cells
  is a hierarchical block, built ``GATE_BLOCK_JOBS`` (2) at a time.
