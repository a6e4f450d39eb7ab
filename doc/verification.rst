Centaury-NMP verification
=========================

We verify the block from the interface specification and the top-level ports
only. One transaction-level reference model predicts every result, and every
test compares the design against it or against an independent
implementation, never against the design itself. The rank engine gets its
own top-level testbench, because its DRAM scheduler, fairness and numerics
are the hardest part of the block. The system testbench joins the host merge
reducer to real rank engines. Unit testbenches exist only for the units whose
corner cases the top level reaches too rarely. Every test is self-checking,
runs on fixed seeds with assertions on, and prints ``TEST PASSED`` only after
every check has run.

Testbenches
-----------

The rank testbench instantiates ``cnmp_rank_top`` with these task-driven
models:

* a host DDR5 controller model that writes packets, issues status and chunk
  reads, grants and closes windows and injects ECC errors on read data;
* two DRAM device models, one per subchannel, that check every timing rule
  and the window rule and return Hsiao-coded data from a ``cnmp_dram_image``.

The system testbench instantiates ``cnmp_host_top`` with an AXI4 memory with
random backpressure and error injection, APB and doorbell models, and
controller models joined to real rank engines on a programmable subset of
channels.

Both testbenches feed every packet and register access to the reference
model as it is issued and check every response, output vector and completion
entry with the model's check functions. Bound checker modules assert the
invariants of the requirements (each index read once and added once, no
command outside a window or against a timing parameter, no read outside the
tenant's table, no quota exceeded).

Reference model
---------------

The reference model is one SystemVerilog package, ``cnmp_model_pkg``
(``dv/model/cnmp_model_pkg.sv``), written from the interface specification.
It works at transaction level: it applies every packet, register write and
descriptor in arrival order and predicts what the ports must show once that
work has been handled. FP32 arithmetic goes through DPI-C to C ``float``
(``dv/model/cnmp_model_dpi.c``), because Verilator promotes ``shortreal`` to
``double``. The C file is compiled with ``-O2 -ffp-contract=off`` so that no
multiply and add are fused behind our back, and never with ``-ffast-math``
or ``-march=native``.

A testbench builds with ``rtl/common/cnmp_pkg.sv``,
``dv/model/cnmp_model_pkg.sv`` and ``dv/model/cnmp_model_dpi.c`` and imports
both packages. Every check function returns an empty string on a match and
otherwise a message naming the stimulus, the expected value and the value
seen.

FP32 helpers
~~~~~~~~~~~~

Values are FP32 bit patterns (``fp32_t``, 32 bits). Every result that is a
NaN is 0x7FC00000.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``fp32_t fp32_add(fp32_t a, fp32_t b)``
     - ``a + b``, one rounding
   * - ``fp32_t fp32_mul(fp32_t a, fp32_t b)``
     - ``a * b``, one rounding
   * - ``fp32_t fp32_dequant(fp32_t scale, int unsigned q, fp32_t bias)``
     - ``scale*q + bias`` with one rounding (``fmaf``)
   * - ``fp32_t fp16_to_fp32(logic [15:0] h)``, ``fp32_t bf16_to_fp32(logic [15:0] b)``
     - exact conversion
   * - ``fp32_t fp32_div_len(fp32_t sum, int unsigned len)``
     - ``sum / len`` correctly rounded, +0.0 for ``len`` 0
   * - ``real fp32_to_real(fp32_t a)``
     - the value as a double
   * - ``fp32_t fp32_canon(fp32_t a)``, ``bit fp32_is_nan(fp32_t a)``, ``bit fp32_is_inf(fp32_t a)``
     - NaN handling
   * - ``fp32_vec_t row_decode(fmt_e fmt, int unsigned dim, int unsigned row_bytes, byte_vec_t row)``
     - elements ``x`` of one row
   * - ``real_vec_t row_decode_real(...)``, same arguments
     - elements before the dequantization rounding, for the float64 reference
   * - ``fp32_vec_t chain_terms(cnmp_term_q terms, int unsigned dim)``
     - index-order FP32 chain
   * - ``fp32_vec_t fold_terms(cnmp_term_q terms, int unsigned dim)``
     - four copies fed in index order and folded as ``(c0 + c1) + (c2 + c3)``

``fp32_vec_t`` and ``real_vec_t`` are dynamic arrays, ``byte_vec_t`` is a
dynamic array of bytes with row byte 0 first, and ``line_t`` is 512 bits with
byte ``k`` at bits ``[8k+7:8k]``.

Memory images
~~~~~~~~~~~~~

``cnmp_dram_image`` holds one rank's DRAM, sparse, keyed by burst address
(27 bits, 64 bytes per burst). Unwritten bursts read as zero.

* ``void write_burst(int unsigned addr, line_t data)``, ``line_t read_burst(int unsigned addr)``
* ``void write_bytes(int unsigned burst_addr, byte_vec_t data)``,
  ``byte_vec_t read_bytes(int unsigned burst_addr, int unsigned count)``

``cnmp_axi_image`` holds host memory as sparse bytes keyed by a 64-bit
address. Unwritten bytes read as zero.

* ``write8``, ``read8``, ``write32``, ``read32``, ``write64``, ``read64``,
  ``write_line``, ``read_line`` (64 bytes at any address), ``written``

Rank model
~~~~~~~~~~

``cnmp_rank_model`` models one ``cnmp_rank_top``. Its constructor takes the
DRAM image (a new one is made when none is given).

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``void reset()``
     - ``rst_n`` of the rank, every register to its reset value
   * - ``void write_packet(pkt_hdr_t hdr, line_t payload, bit no_room = 0)``
     - applies one packet in arrival order; ``no_room`` states that the
       testbench forced the tenant's FIFO full for this packet
   * - ``void set_burst_ecc(int unsigned burst_addr, int unsigned corrected_beats, bit uncorrectable)``, ``void clear_burst_ecc(int unsigned burst_addr)``
     - ECC errors injected on every read of a burst from now on
   * - ``void reg_write(logic [15:0] addr, logic [31:0] data)``, ``logic [31:0] reg_read(logic [15:0] addr)``
     - register access without a packet, for set-up and prediction
   * - ``logic [31:0] reg_read_min(logic [15:0] addr)``
     - lowest value an error counter can read after aborted rows
   * - ``int unsigned burst_address(int unsigned table_id, logic [31:0] local_row, int unsigned burst)``
     - burst address of a row's burst
   * - ``void burst_location(int unsigned addr, output bit subch, output logic [2:0] bg, output logic [1:0] bank, output logic [15:0] row, output logic [4:0] col)``
     - the address map under the current ``col_bits``
   * - ``byte_vec_t read_row(int unsigned table_id, logic [31:0] local_row)``, ``void write_row(...)``
     - row bytes through the table descriptor
   * - ``cnmp_term make_term(tenant, table_id, local_row, bit weighted, fp32_t weight, int unsigned dim, ...)``
     - the term of one row with its poison and cause
   * - ``status_t status()``
     - status once every packet has been handled and every FIFO has drained
   * - ``string check_status(status_t seen)``
     - compares a status payload with ``status()``
   * - ``bit chunk_expect(int unsigned rank_slot, int unsigned chunk, output rsp_hdr_t hdr, output line_t payload)``
     - one legal response (the fold of index-order copies, or the head term);
       returns 0 for an empty response
   * - ``string check_response(pkt_rd_req_t req, rsp_hdr_t hdr, line_t payload, bit settled = 1)``
     - checks one response and applies the read (a last chunk frees a
       default slot or pops a term); with ``settled`` clear an empty
       response to a slot that may still be filling is accepted
   * - ``int unsigned terms_left(int unsigned rank_slot)``, ``int unsigned open_slots(logic [3:0] tenant)``
     - slot queries
   * - ``slots[32]``, ``tables[64]``, ``tenant_cfg[16]``, ``credits[16]``, ``epoch``, ``notes``
     - model state; ``notes`` lists stimulus that the specification leaves
       undefined, and dropped packets

Each slot (``cnmp_rank_slot``) holds the tags of its first packet and the
list of its terms in index order. A term (``cnmp_term``) holds its position,
destination, local row, weight, poison flag and cause, the elements ``x``, the
FP32 term ``p`` and the float64 product ``exact``. Row ``j`` of the slot goes
to copy ``j mod 4``.

A default-mode chunk is checked element by element against the float64 sum
of the slot's terms, with the bound ``(n+1)*2^-24*sum(|w*x|) + (n+1)*2^-150``
where ``n`` is the slot's row count. A value equal bit for bit to
``fold_terms`` is also accepted, which covers the cases where the bound alone
is too tight (overflow of a partial sum). Infinities and NaN are order
independent and are checked exactly. A deterministic term is compared bit
for bit. Tags, ``term``, ``term_seq`` (deterministic only), ``error`` and
``cause`` are compared exactly, with the freedoms listed under model
readings.

System model
~~~~~~~~~~~~

``cnmp_system_model`` models ``cnmp_host_top`` together with the rank
engines behind it. It holds the AXI image ``mem`` and one
``cnmp_rank_model`` per destination in ``ranks[2*channel + rank]``, whose
tables and DRAM images give the rows.

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``void reset()``
     - host ``rst_n``; the rank models keep their state
   * - ``void apb_write(logic [15:0] addr, logic [31:0] data)``, ``logic [31:0] apb_read(logic [15:0] addr)``
     - host registers, with indirect rank register access through
       ``RANK_REG_CTRL``
   * - ``void doorbell(int unsigned tenant, logic [31:0] tail)``
     - a doorbell write
   * - ``int unsigned fetch(int unsigned tenant)``
     - predicts every descriptor from ``SQ_HEAD`` to ``SQ_TAIL`` and appends
       it to ``expected[tenant]``; returns the count
   * - ``cnmp_desc_expect predict_descriptor(int unsigned tenant, desc_t desc, int unsigned desc_index)``
     - prediction for one descriptor
   * - ``bit map_index(int unsigned table_id, logic [31:0] index, output int unsigned dest, output logic [31:0] local_row)``
     - the interleave; returns the pattern entry's valid bit
   * - ``cnmp_packet_q bag_packets(cnmp_desc_expect e, int unsigned bag, int unsigned rank_slot, int unsigned merge_slot, int unsigned gen)``
     - instruction packets of one bag in a fixed packing, for driving rank models
   * - ``void note_bag_abort(cnmp_desc_expect e, int unsigned bag, cause_e cause)``, ``void note_axi_read_error(cnmp_desc_expect e)``
     - aborts that the testbench causes (timeout, teardown, AXI errors, link start)
   * - ``string check_output(cnmp_desc_expect e, int unsigned bag, fp32_vec_t seen)``
     - one output vector
   * - ``string check_outputs(cnmp_desc_expect e, cnmp_axi_image image, fp32_t fill)``
     - every vector of a descriptor in an image prefilled with ``fill``;
       aborted bags must still hold ``fill``
   * - ``string check_completion(cnmp_desc_expect e, cpl_t seen)``
     - one completion entry

``cnmp_desc_expect`` holds the descriptor, ``desc_index``, the completion
address ``cpl_addr`` and ``phase``, the refusal and AXI error flags and one
``cnmp_bag_expect`` per bag. Its ``completion()`` gives the expected
``cpl_t``. A ``cnmp_bag_expect`` holds the bag's first index position,
length, abort flag, first cause and cause mask, the terms in index order, the
deterministic value ``det_value`` (index-order chain, through the MEAN
division) and ``sum_ref``, the float64 reference with its bound and one value
reachable in default mode (per-rank folds merged in order of first index).
In default mode the bound uses the bag length as ``n``, and MEAN divides the
sum and the bound by the bag length.

Model readings
~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the reading below
and accepts nothing wider. Each one must be confirmed or corrected in the
interface specification.

* A NaN element of an FP32, FP16 or BF16 row is returned as 0x7FC00000, even
  in a term that passes through no arithmetic.
* Every burst of a row is read, so an uncorrectable beat in a burst that holds
  neither elements nor parameters still poisons the row.
* ECC injection is tied to a burst address and applies to every read of it.
* The first cause of a bag is the cause of its first poisoned row in index
  order, then the abort mark. Because bounds and ECC errors are found at
  different pipeline points, the check accepts any cause that occurred in
  the bag. A deterministic term must be flagged if it or an earlier term is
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
  range, and a result of infinity or NaN is accepted when
  ``sum(|w*x|)`` reaches the FP32 maximum. For MEAN the sum and the bound are
  divided by the bag length.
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
needs Python 3.11 with NumPy, softfloatpy and ml-dtypes. It decodes FP16 and
BF16 through NumPy and ml-dtypes, does every FP32 operation in softfloatpy
(round to nearest even, NaN results made canonical), and sums the float64
reference with NumPy in index order. It also checks that every index-order
chain lies inside the default-mode bound. Rerun it with no arguments from
the repository root after any change. The test ``model_golden_fresh`` runs
the script into ``build/`` and fails unless its output equals the committed
files, so it also needs those Python packages.

Each case is one descriptor. Its file holds the host table descriptor and
pattern entries, the rank table descriptors, the DRAM bursts of every
destination, injected ECC errors, the descriptor and its index, offset and
weight arrays, the decoded elements of every row, and per bag the abort flag
and cause, the index-order FP32 chain, the float64 sum and bound, the fold of
index-order copies per destination, and the completion fields. Vectors are
written one 16-element chunk per line, element ``16c+k`` at bits
``[32k+31:32k]`` of the hex value.

.. list-table::
   :header-rows: 1

   * - Cases
     - Content
   * - ``r1_one_rank_det``, ``r1_two_ranks_det``, ``r1_one_rank_default``, ``r1_two_ranks_default``
     - design review R1: element 0 of five rows is 1.0 and four times
       2^-24. The chain gives 0x3F800000 and the fold on one rank
       0x3F800001.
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
     - NaN (signaling and quiet), infinities, subnormals, -0.0, overflow
       and NaN scale or bias
   * - ``aborts_sum``
     - decreasing offsets, a bag over 65,535 indices, an invalid pattern
       entry, a local row past the rank's bound, a table of another tenant
   * - ``ecc_last_burst_det``
     - an uncorrectable error in the last burst of a deterministic bag, and
       corrected beats

``model_golden`` (``dv/model/tb_model_golden.sv``) loads every case into a
``cnmp_system_model`` and checks the row decode, the predicted bags,
vectors, float64 sums, bounds and completion against the golden values. It
then sends each bag's packets to the rank models, reads every partial and
term back, chains the terms in index order as the merge does, and checks the
result and the slot status. Every check function is also fed a wrong value
(one ulp off in deterministic mode, just outside the bound in default mode,
a wrong tag, flag, credit or completion field) and must reject it.
``model_rank`` (``dv/model/tb_model_rank.sv``) checks the rank model's
protocol rules against values typed from the specification: reset values,
register packets, the address map, drops, end-only bags, abort slot, abort
tenant, reset rank and deterministic term order.

Test plan
---------

The status column says what exists now. The rank tests exist under the
names in ``dv/rank/tests.mk``, where a planned row was split or renamed the
status names the test that covers it, and the README lists the tests that
fail as known issues. The system tests are listed below with their state. Unit tests
under ``dv/unit/`` exist for the FP library, the common library, the tenant
scheduler, the DRAM scheduler and the reduction datapath, and are listed
where they measure a target.

Rank level
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
     - Status
   * - ``rank_smoke``
     - one tenant, one FP32 table, bags of 1 to 8 rows, window always open,
       every chunk checked by the model
     - passes
   * - ``rank_formats``
     - every format, dim 16 to 256, rows of 64 B to 1 KiB, SUM and WSUM,
       default and deterministic, random windows
     - ``rank_formats`` and ``rank_row_sizes`` exist, known issue
   * - ``rank_det_order``
     - deterministic bags whose rows return out of order across subchannels,
       terms bit-exact and in index order, term FIFO filled to capacity
     - not written, deterministic bags run in ``rank_random_2``
   * - ``rank_det_random_5`` to ``_7``, ``rank_mixed_8`` to ``_10``
     - ``rank_random`` with every bag deterministic, or half of them, on
       fixed seeds (random timing set on seeds 5 and 8, special values on 6
       and 9); terms bit-exact, default bags inside the bound
     - the mixed seeds pass, the deterministic seeds are a known issue
   * - ``rank_one_row_bags``
     - one-row bags split across subchannels with the other subchannel's
       read queue full (R2); assertion that no burst is added to a slot that
       is not active
     - ``rank_one_row_bags`` passes without the full queue.
       ``rank_one_row_full_queue`` keeps the slow queue backlogged by another
       tenant's single-bank misses, and checks that a slot shows complete only
       after every burst of its row was read, and that a one-row chunk equals
       its term exactly; passes
   * - ``rank_full_rate``
     - both subchannels at full bus rate with one- and two-row bags and
       concurrent chunk reads (R3, R6); no beat dropped, 70% target held
     - known issue. Each data bus is busy 37.4% and 37.2% of 200,000 cycles
       (seed 58) with 13,968 bags done and 112,350 chunk reads, so the host
       reads 0.56 chunks per cycle. The partial of a dim-128 bag is eight
       chunks, twice the size of its 1.5 BF16 rows, and eight reads in
       flight per rank at a read latency of up to 13 cycles carry no more.
       Bank use of the accumulator has not been measured on its own
   * - ``rank_window``
     - random grant and close, close in the middle of a 1 KiB row, close
       with banks open and with none; last command within 48 cycles, every
       bank closed, bursts of one row across two windows
     - exists, known issue. ``rank_window_close`` (three tenants streaming
       1 KiB rows, 60 random closes, device bank state at every release) and
       ``rank_window_mid_row`` (every close after an RD of a middle burst of a
       1 KiB row) pass
   * - ``rank_window_handover``
     - the controller activates and precharges banks of its own between
       windows and grants only once its tRP, tRC, tRRD and tFAW have run out;
       the device models check both owners' commands together
     - passes
   * - ``rank_ecc``
     - single-bit errors in every beat position, double-bit errors in a
       parameter burst and in a bag's last burst in deterministic mode;
       counters and flags
     - ``rank_ecc_single`` and ``rank_ecc_double`` pass
   * - ``rank_errors``
     - bounds and owner failures, packets without room, quota overrun,
       unknown slot, depth 0; drops and counters, other tenants unaffected
     - ``rank_errors`` and ``rank_bounds`` pass
   * - ``rank_abort``
     - abort slot before, during and after the last packet and against an
       issued chunk read; abort tenant with rows in flight; slots free only
       after reads drain
     - exists, known issue
   * - ``rank_invalid_table``
     - bags on a table never written and on one written with its valid bit
       clear, in both modes, and a bag of one end-only packet. Every chunk
       read, past any chunk count and repeated, must be flagged with cause 2
       and match the model, and the slot must stay in use and complete with
       its terms until abort slot frees it. The collector then gives such
       bags up with abort slot next to exact bags, and the table's bags are
       exact once it is written
     - passes (2,784 cycles, seed 48). Each slot is free 58 cycles after its
       abort slot. It has not been run against the earlier rule, under which
       any read of such a slot freed it. By reasoning it fails there at the
       first status check after the reads
   * - ``rank_reset``
     - reset rank and ``rst_n`` under traffic, epoch, credit counters that
       keep counting, clean status before new work, random initial state
     - exists, known issue
   * - ``rank_link_tag``
     - instruction, abort slot and abort tenant packets before the first
       reset rank; no slot opens and no burst is read, each instruction is
       credited and counted in ``ERR_PROTOCOL``, and the same traffic runs
       after link start
     - passes
   * - ``rank_registers``
     - every register at its reset value, every writable one written twice
       with random data (reserved bits included) and read back, writes to
       read-only and unmapped addresses change nothing, unmapped addresses
       read 0, then traffic with out-of-range rows and every counter read
     - passes
   * - ``rank_bus_busy``, ``rank_fairness``, ``rank_fairness_sliding``, ``rank_first_burst``
     - the targets below
     - pass, and so do ``rank_first_burst_one_bank``,
       ``rank_first_burst_all_one_bank`` and ``rank_first_burst_large_rows``
   * - ``rank_large_row_share``
     - a tenant of 64-byte rows and one of 1 KiB rows at equal weight, both
       backlogged; the large-row tenant's burst share within 3 points of 0.5
       over 65,536 cycles and some burst in every 8,192-cycle step
     - passes
   * - ``rank_reentry``
     - one tenant always backlogged while two others hold one packet each and
       become backlogged again during each other's turn; the backlogged
       tenant keeps at least its weight share less 3 points
     - passes (0.673 share), though the two other tenants were seldom
       backlogged at once, so the starvation pattern is only lightly
       exercised
   * - ``rank_mailbox_depths``
     - 16 tenants at depth 8 each send two 96-row bags with the window
       closed until no tenant has a credit left for 600 cycles, so every
       mailbox FIFO sits at its reserved depth; the window then opens and
       every bag is checked
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``rank_term_full``
     - one deterministic bag per dim from 16 to 256 (FP32, one tenant each),
       two rows longer than its term FIFO; no chunk is read until every
       slot's ``term_avail`` shows a full FIFO of ``1024/dim`` terms
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``rank_fp_specials``
     - in every format, rows holding both zeros, subnormals, infinities,
       quiet and signaling NaNs (as elements for FP32, FP16 and BF16, as
       scale or bias for INT8 and INT4) and finite rows that overflow to
       infinity when added, weighted by 2^127 or dequantized; default and
       deterministic bags, every chunk against the model
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``rank_epoch_wrap``
     - link starts with the tags 254, 255 and 1, traffic after each; the
       status epoch must show each tag
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``rank_shared_rows``
     - tables of two tenants over the same 64 BF16 rows, both tenants' bags
       drawn from the same eight rows at once, in both modes
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it

System level
~~~~~~~~~~~~

The default system build has one channel with both ranks, which keeps the
CI build and runs short. ``sys_all_channels`` has its own build with all 12
channels of two ranks. Every system test starts from random initial state
on a fixed seed and ends on one of two cycle watchdogs, never on the
wall-clock limit:

* the test watchdog, a cycle budget set by each test;
* the stall watchdog, which fires after 20,000 cycles without progress at
  any port (an AXI or APB handshake, a doorbell, an instruction packet, a
  chunk response or a DRAM read). Status polls do not count, so a host that
  only polls still trips it.

Either one names the step of the test, the completion entries still
missing per tenant, the AXI reads and writes outstanding and the packet
reads in flight per rank. ``+watchdog=N`` lowers a test's cycle budget to
``N``. The one-channel build runs at 800 to 1,200 cycles per second on a
loaded machine, and the all-channel build at about 80. Some budgets (600,000
cycles in ``sys_example``, 800,000 in ``sys_accuracy``) were set before that
was known and exceed what the 300 s wall-clock limit allows, so a test that
runs slowly without stalling would stop on that limit first. A stall still
stops on the stall watchdog. ``sys_long_bag``, which needs 125,000 cycles,
runs with ``+watchdog=250000`` under a 540 s limit. The model bounds its own loops (one ring of
descriptors per fetch), because a loop that never lets time advance can
stop no watchdog.

Every default-mode vector is checked twice: by the model, which accepts its
reachable value or the float64 bound, and by the testbench against the
float64 bound alone, which reports the worst error as a fraction of the
bound per format (``sys_worst_error_over_bound_<format>``).

The testbench can reset the host, together with its AXI memory, and each
rank on its own. When a rank is reset, the controller model closes the
rank's banks itself, ends its window and drops the reads the rank had not
answered. The reset, teardown and quota tests also run a port monitor at the
host's channel ports. It checks link start (reset rank with a nonzero tag,
and no instruction until a status read issued after it shows that tag with
every slot free and every FIFO empty), counts each tenant's instruction
packets against the credits returned in status reads, and follows every
rank slot from its bag's first packet until the read of its last chunk or
last term or, after an abort, until a later status shows it free.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
     - Status
   * - ``sys_smoke``
     - one tenant, one rank, WSUM on BF16 dim 64, six bags; vectors,
       completion entry and ring counters
     - passes
   * - ``sys_example``
     - the call {op=WSUM, fmt=BF16, dim=128, table=7, bags=1024} over both
       ranks, bags of 1 to 16 indices; every vector and the completion
       entry
     - passes
   * - ``sys_formats``
     - every format at dims 16 to 256, every op, both modes
     - passes
   * - ``sys_empty_repeat``
     - empty bags, descriptors of only empty bags, and bags that repeat one
       or two indices, every op and mode
     - known issue: stops on the stall watchdog on a deterministic descriptor (rank slot reported free before the rank takes it)
   * - ``sys_accuracy``
     - bags of 200 to 400 indices of every format and op in default mode,
       every element within ``(n+1)*2^-24*sum(|w*x|)`` of the float64 sum
     - passes (worst element 0.006 of its bound)
   * - ``sys_tenants``
     - four tenants at weights 1:2:4:8, four descriptors each, three in
       flight before the doorbell and one rung while they run
     - known issue: stops on the stall watchdog on tenant 3's deterministic descriptor (same cause)
   * - ``sys_long_bag``
     - bags of 3,000, 1,200 and 700 indices through a prefetch region of
       256 indices, default and deterministic
     - passes
   * - ``sys_bounds_abort``
     - three tenants, an index past the table in one default and one
       deterministic bag of tenant 1; only those bags abort, the other
       tenants stay exact and log no error
     - passes
   * - ``sys_all_channels``
     - 12 channels of two ranks, 16 tenants at weights 1 to 15, every
       format and op, random AXI backpressure; reports index words read,
       instruction entries and chunks per cycle at the host ports and
       bursts per cycle per rank, over the run and in its busiest 1,024
       cycles (R5); runs by name only
     - passes (70,700 cycles, 32,400 of them after the first doorbell).
       Instruction entries 0.72 and chunks 1.42 per cycle over the run,
       1.52 and 2.44 in the busiest window, and 0.04 to 0.08 bursts per
       cycle per rank. The load is light (1,152 bags of up to 40 indices
       under AXI backpressure), so these are not figures at the design
       points
   * - ``sys_det_r1``
     - the R1 bag (element 0 is 1.0 and four times 2^-24) in deterministic
       SUM, on one rank and with its rows interleaved over both ranks, next to
       two reorderings of it; bit-exact against the model and element 0 equal
       to 0x3F800000, with the model's fold checked to differ (R1)
     - passes (214 seeds)
   * - ``sys_det_long_spread``
     - a 3,000-index deterministic WSUM bag of FP16 rows over every populated
       rank between two short bags, bit-exact; prints ``RATE
       cycles_per_index`` over the descriptor's 3,007 indices
     - passes, 25.1 cycles per index (75,400 cycles for 3,007 indices). It
       is one bag, so the bag windows do not shorten it
   * - ``sys_det_one_tenant_2000``
     - one tenant, a 2,000-index deterministic bag with its first index on
       rank 0 and every other on rank 1 (S4), bit-exact
     - passes
   * - ``sys_det_repeat_empty``
     - deterministic descriptors of every op on 64-byte rows and on 512-byte
       rows with four term places, mixing empty bags, one-row bags, bags that
       repeat one row up to 12 times or alternate two rows on the two ranks,
       and descriptors of only empty bags; bit-exact, every empty bag +0.0
     - passes
   * - ``sys_det_ecc_last``
     - two flipped bits in the last burst of the last row of one
       deterministic bag and one flipped bit in a row of another bag of the
       same descriptor, next to a default-mode descriptor and a second tenant;
       only that bag aborts (completion status 1, cause 3), exactly one error
       logged for it, rank ECC counters of both tenants exact
     - passes
   * - ``sys_det_ecc_first_split``
     - two flipped bits in the first burst of the first row of a 5,000-index
       deterministic bag, which is still being split when its term returns,
       while a second tenant with a merge quota of 1 keeps asking for merge
       slots (S1); only that bag aborts and the second tenant stays exact
     - passes (49 seeds)
   * - ``sys_det_slow_reader``
     - a deterministic tenant whose chunk reads the controller model holds
       for 48 cycles each, sharing rank 0 at equal weight with a backlogged
       default-mode tenant; the default tenant's burst share over 8,192
       cycles, counted by the device models per table, must not fall more
       than 3 points below its weight share, and both tenants finish exact
     - passes (share 0.90, 0.78 bursts per cycle)
   * - ``sys_det_random``
     - three tenants with random merge quotas (1, 2, 4 or 64) and rank slot
       quotas (2 to 8), three deterministic descriptors and one default-mode
       descriptor each of 4 to 16 bags of up to 24 indices (empty bags
       included) over tables with 64, 16 and 4 term places and one on rank 1
       alone, a random poll interval (1 to 32), channel ready rate (40% to
       100%) and chunk read hold (up to 40 cycles) from the seed; bit-exact
     - passes (seeds 69 and 501 to 510, 13,700 to 27,200 cycles)
   * - ``sys_det_out_of_order``
     - one tenant, six deterministic descriptors alternating 1 KiB FP32 rows
       on rank 1, 64-byte BF16 rows on rank 0 and FP16 rows over both, with
       rank 1's window held closed for the first 4,000 cycles and for 3,000
       cycles more after a 2,000-cycle gap, so that later bags can be ready
       long before earlier ones; bit-exact, completion entries written in
       descriptor order (seen on AW), and reports the bags whose vector was
       written before that of a bag started ahead of them and the cycles per
       index. It does not require any bag to be written early
     - passes, 41 bags written early and 40.5 cycles per index
   * - ``sys_det_rank_speed``
     - one tenant, two deterministic descriptors of 32 bags each over a
       table on both ranks of channel 0, with rank 1's DRAM timing set slow
       (tRCD and tRP 40, tRAS 80, tRC 120, tCCD 16, tRRD 12). Every eighth
       bag reads 10 to 16 rows on rank 1 only, the others read 1 to 4 rows on
       rank 0 only, so the short bags must overtake the long one. Bit-exact,
       completion entries in descriptor order, and at least one vector
       written before that of a bag started ahead of it
     - passes, 56 bags written early and 16.9 cycles per index
   * - ``sys_det_rate``
     - the example call (WSUM, BF16, dim 128, 1,024 bags of 1 to 16
       indices) in deterministic mode over both ranks of one channel;
       bit-exact, prints ``RATE cycles_per_index`` from the doorbell to the
       completion entry. A measurement with no pass figure
     - passes, 14.2 cycles per index (124,400 cycles for 8,753 indices)
   * - ``sys_det_rate_all``
     - the same call over all 24 ranks; needs the all-channel build, runs by
       name only with ``make TEST_TIMEOUT=6600 test-sys_det_rate_all``
     - not run yet on the side-by-side order unit. Both all-channel builds
       of it were stopped because the machine ran short of memory
   * - ``sys_det_formats_all``
     - every format with SUM, WSUM and MEAN in deterministic mode over all
       24 ranks, bit-exact; needs the all-channel build and runs by name only
     - known issue: the one run passed (96,100 cycles), but its INT4 table
       was numbered 64, past the 64 table descriptors, so the three INT4
       descriptors were refused and INT4 went unchecked. The table numbers
       are fixed, and the testbench now fails on a table number that does
       not fit, but the test has not been run since
   * - ``sys_mid_bag_switch``
     - the AXI memory holds every index read burst of tenant 1 past its 24th
       line, so its 900-index first bag stops in the middle of the split,
       while tenant 2 runs 72 bags on the same channel (R7). Tenant 2 must
       finish exact while the reads are held, and by then tenant 1 must have
       sent in packets exactly the entries of the indices it could read, so
       its open packets were closed. Tenant 1 then finishes exact
     - passes (tenant 1 stops after 384 of 900 indices and has sent all
       384 as entries, 6,300 cycles)
   * - ``sys_axi_read_error``
     - AXI read error in the middle of a 20,000-index bag; every slot and
       credit returned, completion status 3 (R8)
     - written as ``sys_err_axi_read`` with a 3,000-index bag
   * - ``sys_teardown``
     - tenant 0 is torn down once it holds a rank slot at every rank, next to
       two tenants that run on (R8). ``TSTATUS`` must show teardown done and
       idle, every rank must get abort tenant and no instruction of the
       tenant after it, every fetched descriptor must have its completion
       entry by then (unfinished bags aborted, cause 9), written bags exact,
       unfetched descriptors never completed, ``CQ_TAIL``, ``BAGS_DONE`` and
       ``BAGS_ABORTED`` exact, every slot free and every credit back, and the
       other tenants exact with no error logged
     - passes (2 of 4 descriptors fetched, 1 bag written and 31 aborted,
       6,100 cycles)
   * - ``sys_teardown_all``
     - ``sys_teardown`` on the all-channel build with six tenants over 24
       ranks, their tables on an interleave region of 32 entries; runs by
       name only
     - passes (29,900 cycles). Tenant 0 was torn down with 2 of its 4
       descriptors fetched and all 32 of their bags aborted, and the five
       other tenants finished exact
   * - ``sys_stale_partial``
     - merge quota 1, an out-of-range index in a bag whose other rank has its
       window held closed, then 20 more bags; a partial from a timed-out
       generation arriving after its slot is reused is dropped (R9)
     - written as ``sys_err_gen_wrap`` and ``sys_err_stale_reuse``
   * - ``sys_rst_host``
     - host ``rst_n`` alone for 3 to 30 cycles while three tenants run, the
       ranks keeping their slots, FIFOs and credit counters (R10). Software
       then writes the host registers again. Every rank must get reset rank
       with a nonzero tag and no instruction until a status read issued after
       it shows that tag, every slot free and every FIFO empty. From that
       baseline no tenant may have more instruction packets outstanding than
       its credits. New descriptors must be exact, no rank may count a
       protocol error, and at the end every credit is back and every slot
       free
     - passes (8,800 cycles)
   * - ``sys_rst_rank``
     - rank 0's ``rst_n`` alone under traffic of three tenants, tenant 1's
       table on rank 1 only (R10, S3). Bags that touch rank 0 may end aborted
       (cause 12, or 2 once the reset has cleared its table descriptors),
       every other vector must be exact, and tenant 1 logs no error. Rank 0
       alone gets reset rank, with the link start checks of
       ``sys_rst_host``. After software writes rank 0's registers again, new
       descriptors must be exact with no new protocol error
     - passes (13,800 cycles, 59 of tenant 0's bags and 68 of tenant 2's
       aborted by the reset, tenant 1 exact). With the rule for tables that
       are not valid, seed 72 first stopped at cycle 56,954 on
       ``a_granted_term_arrives``. A flagged term from rank 0 aborted a
       deterministic bag of tenant 0 while its slot at rank 1 still held 11
       terms. Abort slot freed that slot with the term count left standing,
       and a status read in the cycle tenant 2's next bag opened the slot
       showed the 11 terms as the new bag's. The merge granted one, the rank
       answered empty and the port dropped it. The reduction now clears the
       term count while a slot is inactive
   * - ``sys_rst_both``
     - host and rank 0 reset together under traffic, then the host and rank
       registers written again and new descriptors exact, with the link start
       checks of ``sys_rst_host``
     - passes (8,900 cycles)
   * - ``sys_window_mid_row``
     - the controller model opens each window for 40 to 440 cycles with
       gaps of 40 while two tenants stream 1 KiB FP32 rows in both modes;
       every vector exact, the device models' timing and window checks clean,
       and at least 10 closes must fall while a row has been read only in
       part (``sys_window_closes_mid_row``)
     - passes (33 of 59 closes inside a row, 8,600 cycles)
   * - ``sys_rank_quota``
     - four tenants with rank slot quotas 1, 1, 2, 4 and merge quotas 1, 2,
       3, 16 and 80 bags each. The port monitor checks at every bag's first
       packet that the tenant holds fewer slots at that rank than its quota
       and that no slot is given while in use, and counts a tenant's bags
       between their first packet and their vector write against its merge
       quota. Every tenant finishes exact, the three small quotas are reached,
       and no rank counts a protocol error
     - passes (at most 1, 1, 2 and 4 slots open at one rank and 1, 2, 2 and
       5 bags counted at the merge, 12,100 cycles)
   * - ``sys_ring_wrap``
     - submission rings of 4 and 2 descriptors for two tenants, 12
       descriptors each, every entry written again only once ``SQ_HEAD``
       shows it fetched; every vector and completion entry
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``sys_err_protocol``
     - the host's rank quota of tenant 0 is 4 while the ranks' own is 1, so
       the ranks drop the first packet of each bag past the quota and the
       rest of that bag, and those bags time out (``TIMEOUT`` 4,000). Bags
       not written are counted as timed out, the others must be exact. Tenant
       0's ``ERR_PROTOCOL`` must count the drops, its ``ERR_CAUSES`` must
       hold the timeout and never cause 11, ``ERR_COUNT`` must equal the
       aborted bags, and tenant 1 must see no error
     - not run yet. The code passes the Verilator and slang front ends, but no
       testbench has been built with it
   * - ``sys_errors``
     - malformed descriptors, decreasing offsets, a bag over 65,535 indices,
       invalid pattern entries, timeouts, AXI write errors, full completion
       ring; completion entries and error logs
     - not written as one test. Timeouts, AXI read and write errors are in
       the ``sys_err_`` tests below
   * - ``sys_reg_map``
     - every host register at its reset value from random initial state,
       every field written with random values (reserved bits included, which
       must read 0) and read back twice, byte strobes, writes to read-only
       registers, every unmapped word below 0x2000 and 64 above read 0 and
       ignore writes, ``pslverr`` low throughout, the write-1-to-clear bits of
       ``IRQ_STATUS`` and ``ERR_CAUSES`` after two completions and one error,
       a second reset, and the testbench register package against
       ``include/cnmp_regs.h`` through DPI-C
     - passes (26,167 cycles)
   * - ``sys_reg_rank_indirect``
     - every rank register of both ranks through ``RANK_REG_*`` while tenant 0
       runs: ``RANK_ID``, timing and address map (set slower than the
       defaults and to random column bits before traffic), ``TENANT_CFG`` of
       the idle tenants, every table descriptor but the one in use, the 64
       counters read-only, unmapped rank addresses, writes of ``RANK_REG_*``
       while busy ignored, and absent destinations (2, 3, 24, 31) finishing
       with 0
     - passes (37,485 cycles, 12 descriptors under the accesses)
   * - ``sys_reg_error_log``
     - one cause at a time in its own tenant: bounds at the rank and at the
       host, owner, uncorrectable ECC in a deterministic bag's last row,
       timeouts with both windows held closed, AXI read and write errors,
       decreasing offsets, a bag over 65,535 indices, a malformed descriptor
       and a teardown; ``ERR_COUNT``, ``ERR_CAUSES``, ``ERR_LAST``,
       ``ERR_DESC``, ``ERR_INFO``, ``IRQ_STATUS``, the bag counters of every
       tenant and ``irq`` under every single enable bit
     - passes (25,300 cycles)
   * - ``sys_reg_counters``
     - three tenants mixing formats, ops and modes with corrected and
       uncorrectable ECC rows and a bounds error, then ``BAGS_DONE``,
       ``BAGS_ABORTED``, ``STALE_DROPS`` (within the chunks of aborted bags),
       ring counters and every rank counter of every tenant against the
       model; then a completion ring of two entries holding one tenant back
       until ``CQ_HEAD`` moves while another tenant finishes
     - passes (22,438 cycles)
   * - ``sys_err_isolation``
     - 16 tenants at once over both ranks. Tenant 3 reads past its table,
       tenant 7 reads a row with an uncorrectable beat, and tenant 11 has a
       bag whose rank 1 part waits behind a window held closed past
       ``TIMEOUT`` (5,000). Only those three bags abort, with causes 1, 3 and
       4, every other vector is exact, each of the three tenants logs exactly
       one error (``ERR_LAST`` cause and bag, ``ERR_CAUSES``, ``IRQ_STATUS``),
       the other 13 log none, rank bounds, ECC and protocol counters are
       checked per tenant, and a fresh descriptor per tenant runs exact
     - passes (16,500 cycles)
   * - ``sys_err_ecc_single``
     - single-bit errors in each of the 16 beat positions, in data and check
       bits, on both ranks, and in the parameter burst of INT8 rows, read in
       default and deterministic bags of two tenants; every vector exact,
       ``ERR_ECC_CORR`` of each tenant at each rank (read through
       ``RANK_REG_*``) equal to the corrected beats the model's bags read,
       ``ERR_ECC_UNCORR`` zero
     - passes (4,000 cycles)
   * - ``sys_err_axi_read``
     - random backpressure on every AXI channel; SLVERR or DECERR on a
       descriptor line, an index line, an offset line, a weight line and an
       index line in the middle of a 3,000-index bag (R8), each of a
       different tenant, with clean descriptors before and after it and a
       sixth tenant running clean. The errored beat carries random data.
       Status 3 and cause 5 for that descriptor only, no vector written from
       the first bag that needs the errored line on, ``bags_written`` equal to
       the vectors written, cause 5 logged, every rank slot free and every
       credit returned (status read after an indirect register read), and a
       fresh descriptor per tenant exact
     - passes (5,900 cycles)
   * - ``sys_err_axi_write``
     - a write error on one output line of a dim 16 descriptor and on one
       completion entry of another tenant, under random backpressure; only
       that bag aborts (status 1, cause 6), the entry after the lost one posts
       normally, each tenant logs cause 6 and a third tenant logs nothing
     - passes (2,600 cycles)
   * - ``sys_err_stale_reuse``
     - tenants 0 and 1 at a merge quota of 1 and tenants 2 and 3 at 16;
       bag 1 of tenant 0 has one index on each rank, and its rank 1 part
       waits behind a window held closed past ``TIMEOUT`` (3,000) and is
       aborted (R9). With rank 1 still held, one-index bags of all four
       tenants on rank 0 run until the port monitor has seen the bag's merge
       slot given to another tenant and back to tenant 0. Rank 1 must have
       read no burst while held and must have got abort slot for the part's
       rank slot. Rank 1 then opens. No chunk with the old part's tag may
       come back, ``STALE_DROPS`` must not move after the abort, every
       vector is exact, tenant 0 logs one timeout, and every slot and credit
       comes back. The test fails if the slot is not reused both ways
     - passes (27,000 cycles). In four rounds the slot went once to another
       tenant and once back to tenant 0, one abort slot reached rank 1, and
       no chunk of the old part came back
   * - ``sys_err_gen_wrap``
     - the same tenants; bag 1 of tenant 0 reads past its table on rank 0
       while its rank 1 part waits behind a window held closed (R9). With
       rank 1 held, rounds of fewer than 256 one-index bags go round the
       merge slots until the bag's slot has been given out 15 more times,
       then tenant 0 runs alone until the slot comes back to it with the old
       generation, so tenant, slot and generation match the aborted part.
       Rank 1 then opens, with the checks of ``sys_err_stale_reuse`` and one
       bounds error logged. The test fails if the slot never comes back to
       tenant 0 with the old generation
     - passes (61,300 cycles). The slot was given out 16 more times in 22
       rounds, the last time to tenant 0 with the old generation, and no
       chunk of the old part came back
   * - ``sys_err_poison_splitting``
     - an uncorrectable beat in the first row of a 2,000-index deterministic
       bag, poisoned while the bag is still being split, next to three
       default-mode descriptors of a second tenant at a merge quota of 4 (S1);
       only that bag aborts with cause 3, ``ERR_ECC_UNCORR`` is 1, the later
       bags of both tenants are exact and both tenants run again
     - passes (3,900 cycles)
   * - ``sys_err_r2``
     - ``col_bits`` 1 and a table at an odd burst address, so both bursts of
       every 128-byte row of tenant 0 sit on different subchannels, in 96
       one-row bags of both modes, while tenant 1 keeps subchannel 1 of rank 0
       busy with misses on one bank (R2); every vector exact. The test does
       not see the read queue depth
     - passes (5,500 cycles)

Every ``sys_err_`` test also checks ``STATUS`` idle and every tenant's
``TSTATUS`` idle at the end, and reports ``STALE_DROPS``, the abort slot
packets sent and the merge slot reuse it saw.

Merge unit testbench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/host_merge/tb_host_merge.sv`` runs ``cnmp_host_merge`` alone, with
the common checkers and the merge's own (``cnmp_host_merge_chk``,
``cnmp_host_mg_det_chk``, ``cnmp_host_mg_cpl_chk``) bound in. It was written from the interface
specification, the host unit interfaces and the merge's notes, without the
merge's RTL bodies. Task-driven models stand in for every neighbour:

* the splitter takes the offered slot, starts and ends bags, writes the
  order trace of deterministic bags (stalling on ``mg_sp_trace_full``),
  sends the descriptor records, keeps each tenant within its merge quota and
  two descriptors, and answers ``mg_sp_stop`` with an abort-marked bag end;
* the 12 ports offer chunks with valid and ready, each source's partial in
  ascending chunk order, show deterministic terms on ``cp_mg_terms``
  (reduced by every grant from the next cycle), answer a grant with the
  term's chunks, send timeout reports, and acknowledge every abort from each
  port that holds a named source after a random delay, discarding the bag's
  queued chunks at those sources;
* an AXI write slave takes AW, W and B with random backpressure and answers
  chosen bursts with SLVERR;
* software consumes completion entries after a programmed delay.

Each default-mode source returns the rank's fold of its terms
(``fold_terms`` of the reference model). A vector is checked against the
model's float64 reference and its bound ``(n+1)*2^-24*sum(|w*x|)`` over
all the bag's terms, and bit for bit where the order cannot matter (one or
two partials per element). A deterministic vector is checked bit for bit
against the index-order chain (``chain_terms``). MEAN goes through the
model's correctly rounded division. Completion entries are checked against
the model's ``cnmp_desc_expect``. Every abort, error record, stop request,
grant, release, bag counter, unsent report, stale drop and AW burst is
checked as it happens, and at the end every bag must be written or
aborted exactly once, every tenant idle and every slot returned. A run stops
on its stall watchdog when nothing moves for 20,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``host_merge_basic``
     - both modes, every op, dim 16, 48, 128, 208 and 256, one to eight
       sources, empty bags and a few special values (zeros, subnormals,
       infinities, NaN)
   * - ``host_merge_sources``
     - bags of 2, 12, 17, 23 and 24 sources whose chunks arrive in any order
       over the ports, and deterministic bags over every destination
   * - ``host_merge_stale``
     - 255 slots held by one tenant, so a tenant at a merge quota of 1 reuses
       one slot for 42 bags and its generation wraps twice; every bag gets a
       chunk of another generation, of another tenant and of a source outside
       its set, some get a stale timeout report or a chunk ahead of the bag
       end, and every fifth bag times out. Each stale chunk must be dropped
       and counted, and the generation must move on by one at every reuse
   * - ``host_merge_repeat``
     - the first and last chunk of a source sent twice (the last after the
       source is complete), the first chunk of every deterministic term sent
       twice, and whole partials sent again after their bags were written;
       every repeat is dropped and counted and every vector is exact
   * - ``host_merge_flagged``
     - flagged chunks (causes 1, 2, 3 and 13), timeout and link reports on
       default bags, and a flagged last term and a timeout report on
       deterministic bags; the abort names every unread source
       and no source read long before, the slot is not offered again and the
       error is not logged before every acknowledgment, and the record names
       the tenant, cause, bag, descriptor and destination, next to a tenant
       whose results must stay exact
   * - ``host_merge_stop``
     - abort-marked bag ends from the splitter in default mode (with and
       without a destination, and with no source) and in the middle of a
       deterministic trace on an AXI read error, a refused descriptor, and a
       flagged term of an open deterministic bag, which must bring exactly
       one ``mg_sp_stop``
   * - ``host_merge_axi_err``
     - SLVERR on a single-burst vector, on either burst of a vector that
       crosses 4 KiB, on a deterministic vector and on a completion entry
   * - ``host_merge_teardown``
     - teardown of a tenant with collecting bags, an open deterministic bag
       and a completion waiting on a full ring of one entry; the tenant must
       not report idle before its entries post, and a second tenant runs on
   * - ``host_merge_cq``
     - rings of one, two and 16 entries with slow consumers; entries in
       descriptor order at the right ring position with the right phase, and
       the tenant with room posts while the full ring waits
   * - ``host_merge_random_a``, ``_b``, ``_c``
     - six tenants at random quotas and ring sizes, both modes, every op and
       dim, up to 24 sources, every fault above at a few percent, on seeds 21,
       22 and 23
   * - ``host_merge_rate``
     - 16 tenants of default-mode bags of 8 to 64 indices over 24 sources, dim
       16 to 128, every port offering a chunk each cycle; prints chunks
       accepted per cycle over 22,000 cycles against the design point of 4,
       and the port cycles spent waiting behind a chunk of the same address
       taken in the 8 cycles before
   * - ``host_merge_det_rate``
     - one tenant's deterministic call of 300 bags of 1 to 16 terms at dim
       128 with terms ready at once; prints cycles per term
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

Every test passes on the tree that merged the write buffer and the
side-by-side order unit, in its ``.ci/run``. The rate test measured 3.929
chunks per cycle against the design point of 4 (``make
test-host_merge_rate``), with every port offering a chunk in every cycle of
the window. It was 3.401 at e1eb0ff, before the write buffer and the lane
pick that skips taken banks. Of the 177,571 port cycles spent waiting for
ready, 45,659 waited behind a chunk of the same address taken in the 8
cycles before. Counting ports ``p``, ``p+4`` and ``p+8`` as one input lane,
as in the merge's notes, 1,571 of 88,000 lane cycles took no chunk, and in
108 of them every offered chunk was behind such an address. The
deterministic call took 3.62 cycles per term (``make
test-host_merge_det_rate``), with up to eight bags of the tenant side by
side, against 11.5 with the one-bag order unit. With the order unit's picks
registered and its contexts parked it takes 3.66, and ``host_merge_det_park``
measured a longest wait of 4 cycles for a ready term, against 7 before. Each test takes under 20
CPU-seconds, the rate tests included.

A few outcomes are left open by the specification, and the testbench checks
only what is fixed:

* In default mode the order of partials for one chunk is free, so a vector
  is compared bit for bit only where every element has one or two partials
  and is otherwise held to the error bound.
* A deterministic term carries ``term_seq``, but acceptance is defined by
  tags, source and chunk index only. A repeat of a term's last chunk would
  therefore match the next term granted at the same source, so only earlier
  chunks of a term are repeated.
* After the generation wraps, a chunk of the same tenant, slot, generation
  and source as a live bag is kept out by the port's fence, not by the
  merge, so no such chunk is sent.
* A flagged last chunk completes its source or not, so that source may be
  named in the abort or left out.
* The splitter's bag end after ``mg_sp_stop`` carries cause 13, and the
  error record must give the flagged term's cause.

Corner cases and design review rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - Window closing in the middle of a 1 KiB row
     - ``rank_window_mid_row``, ``rank_window``, ``sys_window_mid_row``
   * - Empty bags, bags that repeat an index
     - golden cases (``model_golden``), ``rank_formats``, ``sys_empty_repeat``, ``sys_det_repeat_empty``
   * - Uncorrectable error in a bag's last burst in deterministic mode
     - golden case ``ecc_last_burst_det``, ``rank_ecc``, ``sys_det_ecc_last``
   * - Partial of a timed-out generation arriving after its slot is reused
     - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``
   * - Tenant torn down with bags in flight on every channel
     - ``sys_teardown`` (both ranks of one channel), ``sys_teardown_all``
   * - R1
     - golden R1 cases (``model_golden``, passing), ``rank_det_order``, ``sys_det_r1``, ``sys_all_channels``
   * - R2
     - ``rank_one_row_bags``, ``rank_one_row_full_queue``, ``sys_err_r2``
   * - R3
     - ``rank_full_rate``
   * - R4
     - ``rank_first_burst``
   * - R5
     - ``sys_all_channels``
   * - R6
     - ``rank_full_rate``, ``rank_bus_busy``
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
     - ``rank_bus_busy``; ``rank_dram_sched_perf`` at unit level
   * - Burst share within 3 points of weight share in every 65,536-cycle
       window, four backlogged tenants at 1:2:4:8
     - ``rank_fairness`` (two back-to-back windows), ``rank_fairness_sliding``
       (every window on a 1,024-cycle step over four windows' length);
       ``rank_sched_fair`` at unit level
   * - First burst of a new tenant within 1,500 cycles with 15 others
       backlogged, for BF16, INT4, the new tenant's rows on one bank, every
       tenant's rows on one bank, and 1 KiB rows for the others with the new
       tenant's rows past its quantum
     - ``rank_first_burst``, ``rank_first_burst_int4``,
       ``rank_first_burst_one_bank``, ``rank_first_burst_all_one_bank``,
       ``rank_first_burst_large_rows``; ``rank_sched_first_pick``,
       ``rank_sched_first_pick_int4``, ``rank_sched_first_pick_slow`` and
       ``rank_sched_first_pick_refill`` at unit level
   * - Last command within 48 cycles of a close request with the default
       timing set, every bank closed
     - ``rank_window_close`` (every close under full 1 KiB traffic, device
       bank state at release, release at least tRP after the later PREA),
       ``rank_window``; ``rank_dram_sched_window`` at unit level
   * - Deterministic results bit-exact against index-order FP32, default
       results within ``(n+1)*2^-24*sum(|w*x|)`` of the float64 sum
     - ``model_golden`` for the model (passing), ``rank_formats``,
       ``rank_det_order``, ``sys_det_r1`` and ``sys_accuracy`` for the design

Cover points
------------

Coverage work must reach every point below in the rank and system tests.

* Every format with every op, in both modes, at dim 16 and 256, with rows of
  64 B and 1 KiB, and INT rows whose parameters sit in a later burst.
* Bag length 0, 1, 4, 5 and over 64 at a rank, so that one to four copies
  and a copy wrap are touched, and bags spread over 1, 2 and 24 ranks.
* Repeated index in one bag, and the same row in two tenants' bags.
* Deterministic term FIFO full at every dim from 16 to 256, and
  ``term_avail`` at zero with the slot still open.
* Every mailbox FIFO at its reserved depth, both read queues full, the
  return buffer full and the row-hit cap reached.
* Each timing parameter the binding constraint of some command.
* Every cause code from 1 to 13 in a completion entry or error log, except
  cause 11, which a rank counts only in its own ``ERR_PROTOCOL``.
* A window close in the middle of a row, with open banks and with none, and
  a close sampled in the cycle an ACT is selected.
* A corrected error in each of the 16 beat positions, and an uncorrectable
  error in a parameter burst, a last burst and a poisoned row's only burst.
* Wrap of the credit counter (256), the generation (16), the epoch (skipping
  0), the submission ring and the completion ring with its phase flip.
* Slot quota reached, tenant with depth 0, and a chunk read of a slot that
  is not complete.
* Abort slot against an issued chunk read, the abort of a bag against its
  last chunk, and two chunks for one merge chunk in one cycle.
* AXI backpressure seen by the host (stalls on AR, AW and W, gaps between
  the R beats of a burst, B responses that the memory delays, and B held
  while the host is not ready), ``rresp`` and
  ``bresp`` errors, and a full completion ring holding back only its own
  tenant.
* In every format, zero of both signs, subnormal, infinite and NaN inputs
  (signaling and quiet), and a result that overflows to infinity.

Formal proofs
-------------

``make formal`` runs SymbiYosys on one harness per unit in ``dv/formal/``.
A harness instantiates the unit, constrains its inputs with assumptions,
keeps the ghost state that its properties need and asserts them. Yosys reads
only immediate assertions, so each property is written that way in the
harness and stands again as concurrent SVA in a bound checker, which every
Verilator test that builds the unit runs. The checkers named below with the
suffix ``_formal_chk`` hold the properties that no checker had before.

The units take their sizes from ``cnmp_pkg`` and have no size parameters. The
merge slot, release order, DRAM scheduler and credit harnesses read a copy of
``cnmp_pkg`` with smaller sizes, which a ``sed`` line at the top of the sby
script writes from the package before Yosys reads it. Each of these harnesses
stops elaboration with an error when the sizes it reads are not the ones it
was written for, so a renamed or moved size cannot silently bring back the
full configuration. The scheduler and mailbox harnesses run their units at
full size and narrow them through assumptions (the tenants that send, the
regions, slots and rows that requests use). A small size must leave a spare
value in its index field, because the RTL compares indices against casts such
as ``DEST_W'(NUM_DEST)``. With 8 destinations and a 3-bit source field that
cast is 0 and every chunk is refused, so the merge harness uses 4
destinations.

A task in mode ``prove`` is complete, by k-induction (smtbmc with yices) or by
abc pdr. A task in mode ``bmc`` is bounded and holds for every input sequence
up to its depth from reset. A task in mode ``cover`` runs the same harness
and shows that the event that makes the proof worth having (a slot reused, a
generation wrapped, a bank at its row-hit cap) is reached within its depth.
It fails when a cover statement is left unreached. The name of each check
says which, for example ``formal-host_mg_slots_ownership-complete``,
``formal-rank_dram_sched_rules-bounded14`` or
``formal-rank_dram_sched_reach-cover16``, taken from the task's own mode and
depth lines. A proof that fails, ends UNKNOWN or ERROR, or runs past
``FORMAL_TIMEOUT`` (900 s of wall time, for a loaded machine) fails the
target. The target prints one PASS or FAIL line per proof and closes with
``N passed, N failed`` in ``build/formal/summary``. CI runs it in the same
make as lint, test, elab and mutants.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Configuration
     - Kind
     - SVA in the tests
   * - ``rank_sched_credits``
     - The read queue and return buffer free counts equal their size less
       the entries taken by picks and not given back, and every pick is of a
       backlogged tenant while the mailbox has room.
     - 16 tenants, any weights, rows of 1 to 16 bursts and markers, returns
       in any pattern that never exceeds what is held
     - complete, k-induction depth 2
     - ``a_rq_capacity``, ``a_rq_not_negative``, ``a_rb_capacity``,
       ``a_rb_not_negative``, ``a_pick_backlogged``
   * - ``rank_sched_deficit``
     - Every signed deficit stays from -32 (one row taken early from one
       row of debt) to 45 (a carry of 15 and a quantum of 30).
     - as above
     - complete, k-induction depth 6
     - ``a_deficit_bound``
   * - ``rank_sched_first_pick``
     - A tenant's first row after it becomes backlogged from idle is picked
       within 40 cycles, and at most 112 rows of other tenants are picked
       meanwhile (two turns of 45 bursts and one early row of every other
       tenant, markers not counted).
     - 3 tenants with work at weights up to 7, mailbox room always, every
       taken credit back in the next cycle
     - bounded, depth 45
     - ``a_first_pick_bound`` (rows of others)
   * - ``rank_mailbox_order``
     - A packet is written only inside its tenant's region, a packet is
       refused for room only when its own region is full, a FIFO never holds
       more than its depth, the slot quota is never exceeded, and a tracked
       packet stays queued, is never written over and reaches the head after
       exactly the packets ahead of it.
     - 2 tenants sending into disjoint regions of 1 to 3 entries, slot quota
       up to 2, rank slots 0 to 3, table 0, up to 2 entries per packet, a
       RAM model that keeps 8 bits of each word
     - bounded, depth 6
     - ``a_push_in_region``, ``a_refuse_own_full``, ``a_pop_in_order``,
       ``a_queued_count``, ``a_count_range``, ``a_quota``
   * - ``rank_mailbox_flags``
     - The registered head flags of the decoder (head slot aborted, head
       term fits, abort marker on offer) and ``mbx_sched_ready`` equal a
       lookup of the slot table and the term rings in every cycle.
     - as above, with a slot freed only once its bag is closed and none of
       its packets is queued, and term places given back in any pattern
     - bounded, depth 8
     - pass
     - ``a_marker_flags``, ``a_aborted_flags``, ``a_ready_flags``
   * - ``rank_rr_release_order``
     - The bursts of each deterministic slot are handed to the reduction in
       allocation order, each once, and a burst allocated poisoned, filled
       with an uncorrectable error or discarded leaves in its own place with
       the poison flag.
     - 4 return buffer entries, 4 rank slots of which 2 deterministic ones
       take bursts, allocation numbers of 3 bits, no INT rows, fills and
       discards in any order
     - bounded, depth 10
     - ``a_release_in_order``, ``a_release_poison_in_place``
   * - ``rank_dram_sched_rules``
     - No command outside a granted window, no ACT after a close request,
       every timing parameter met, RD only to the open row, every bank closed
       while the window is released, and at most four reads pass an older
       miss of their bank between two row changes.
     - one subchannel scheduler with the window controller, the other
       subchannel idle, a read queue of 8 entries with at most 6 queued, 2
       bank groups of 2 banks, 2 rows, 4 rank slots, 4-bit timing values of
       1 to 5 (tFAW up to 10), the RTL's own hit cap of 4
     - bounded, depth 14
     - ``a_in_window``, ``a_act_allowed``, ``a_trcd`` to ``a_tfaw``,
       ``a_closed_outside_window``, ``a_row_hit_cap``
   * - ``host_mg_slots_ownership``
     - An offered slot is free and carries its generation, a bag goes to the
       writer or the abort unit once, and a chunk is added only to a held
       slot of its own tenant with the current generation.
     - 2 slots, a 1-bit generation, 2 tenants, 2 channels (4 destinations in
       a 3-bit source field), 4 lanes, every chunk header and timeout report
       free, the splitter, writer and abort unit as their ports specify
     - complete, k-induction depth 4
     - ``a_offer_slot_free``, ``a_start_slot_free``, ``a_free_owned``,
       ``a_chunk_owner``
   * - ``host_cp_poll_credits``
     - Counted from what the port has passed on, the credits taken from a
       status never pass what the rank has counted, which never passes the
       packets sent, and every return is of at least one credit.
     - one rank's poll unit against a rank counter that counts at most the
       packets it received, with one mailbox of packets outstanding, a
       link start drain of 4 cycles
     - complete, k-induction depth 3
     - ``a_credit_within_sent``, ``a_credit_positive``

The credit proof is the channel port's credit check. It shows that the port
never hands the splitter a credit that the rank has not returned, and that
the splitter's count (packets sent less credits seen) never goes negative.

The merge proof closes by k-induction at depth 4 because its harness also
asserts 14 helper invariants, which tie the slot table to the ghost state. A
slot is held exactly while its phase is not idle and open until its bag end,
its generation equals its use count, it is with the writer from its pick to
its free and with the abort unit likewise, a free slot is idle and not
offered, and a held slot's tenant is the one its bag started with. They name
harness state, so they have no SVA copy. Changing the generation update so
that a free no longer advances it makes the induction step fail at
``a_gen_uses``, which we ran once to see that the invariants are not
vacuous.

Each harness with a small configuration has a cover task of its own, listed
as a check of its own in ``make formal``.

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
bounded proof, so the release proof covers a second release and an entry
reuse and the DRAM proof covers a bank at its cap and the row change that
follows.

The results are from one run of ``make formal BUILD_DIR=build/formal -j2``
at the commit that brought in the small configurations, on a machine shared
with a synthesis and a layout run at a load average of about 19. All 12
checks passed in 6 minutes 9 seconds of wall time.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - CPU seconds
   * - ``formal-host_mg_slots_ownership-complete``
     - pass
     - 3
   * - ``formal-host_mg_slots_reach-cover16``
     - pass, every cover reached
     - 6
   * - ``formal-rank_rr_release_order-bounded10``
     - pass
     - 94
   * - ``formal-rank_rr_release_reach-cover10``
     - pass, every cover reached
     - 7
   * - ``formal-rank_dram_sched_rules-bounded14``
     - pass
     - 138
   * - ``formal-rank_dram_sched_reach-cover16``
     - pass, every cover reached
     - 25
   * - ``formal-host_cp_poll_credits-complete``
     - pass
     - 71
   * - ``formal-host_cp_poll_reach-cover24``
     - pass, every cover reached
     - 7
   * - ``formal-rank_mailbox_order-bounded6``
     - pass
     - 42
   * - ``formal-rank_sched_credits-complete``
     - pass
     - 6
   * - ``formal-rank_sched_deficit-complete``
     - pass
     - 8
   * - ``formal-rank_sched_first_pick-bounded45``
     - pass
     - 24

The merge slot and release proofs are off the known-issues list. At full
size the merge model took 6 minutes of CPU time in Yosys without reaching
the solver, and the release proof at depth 9 did not finish within 900 s.
We also tried abc pdr on the small release and DRAM models. It had not
converged after 510 CPU seconds on the release proof and about 9 minutes of
wall time on the DRAM proof, and both runs were stopped, so those two stay
bounded. Each step past the chosen depths costs minutes with smtbmc and yices
(the release proof's step 10 ran for more than 4 minutes alone), and abc
bmc3 reached about the same depths in the same time. A k-induction of the release
proof with helper invariants over the output FIFO, the handover stage and
the per-slot lists, in the manner of the merge proof, ran for 20 minutes at
depth 1 with boolector (657 CPU seconds) and for 10 minutes with yices
without a result, and abc pdr on the same harness had not converged after 22
minutes, so those invariants were not kept.

The head flag proof ``rank_mailbox_flags`` came in after that run. Run
alone with sby, it passed at depth 8 in 131 s of CPU time, and the mailbox
order proof passed on the same RTL in 38 s.

What the small configurations leave out:

* The scheduler proofs leave the read queue holdings free (any allocation
  and read pattern), which covers more than the real read queues do. The
  first-pick proof holds only for backlogs that start within the first few
  cycles of its depth, with three tenants and weights up to 7, so the
  1,500-cycle target with 15 backlogged tenants stays with
  ``rank_first_burst`` and the unit tests. Its checker counts rows of other
  tenants and runs in every test that builds the scheduler with the rank
  checkers. The checker allows two turns, not the one turn of the
  architecture's budget, because a tenant that the round search chose as next
  in the cycle before the newcomer was marked new takes its turn first. This
  was found by reading the RTL and has not been seen in a trace.
* The mailbox proof covers two tenants and four rank slots, and the RAM model
  returns free values above the low 8 bits, so the decoder's row expansion is
  checked for any packet contents. The head flag proof reaches abort markers,
  discards and full rings (task ``flags_reach``, outside ``make formal``, finds
  a marker pick, a discard and a refused term by step 6), but the rows that
  markers and term places give are left to the tests.
* The release proof has no INT rows, so the parameter handover is left to
  the tests, and it does not check default-mode release, which may take any
  order. Its depth of 10 reaches the reuse of an entry but not a wrap of the
  3-bit allocation numbers.
* The DRAM proof runs one scheduler with the other subchannel answering PREA
  at once and never aborts a slot (no discards). Its depth of 14 holds one
  row-hit cap and the row change after it, but not a second cap of the same
  bank.
* The merge proof is complete at 2 slots and a 1-bit generation. The full
  256 slots and 4-bit generation are checked by the same properties as SVA
  in the tests. The proof is of the slot table alone. The add pipeline, the
  writer, the abort unit and the order unit are modeled by their port
  contracts.
* The credit proof is of the poll unit of one rank. The splitter's counters
  (``cnmp_host_sp_slots``) are checked by ``a_credit_no_underflow`` and
  ``a_credit_bound`` in the tests only.

The scheduler harness found two faults, each fixed in the RTL and each kept
as a property that now passes.

* First row in an ordinary turn. With tenant weights 15, 0 (taken as 1), 0
  and 12 and tenant 1's head a 16-burst row, tenants 1, 2 and 3 became
  backlogged in cycle 1. In cycle 2 the round search, which still saw tenant
  1 as not new, gave it an ordinary turn with a quantum of 2, so its row did
  not fit, and the turn change cleared its new flag. Its first row then
  waited for the deficit to reach 16, eight rounds, and the trace reached 41
  cycles of wait with credits always back. The round search now takes a
  tenant only from the cycle after its backlog starts, when it is already
  new.
* Early credit kept after its head left. With 16 tenants, tenant 0 took an
  early row of 13 bursts in cycle 4 (deficit -13), then its head became an
  end-only marker and it was marked new again. It took an early turn in cycle
  7 whose marker did not fit, the marker was withdrawn in cycle 8, and in
  cycle 9 a 7-burst row took the waiting credit (-20). In cycle 9 it was
  also marked new again, and in cycle 11 a 14-burst row went early, leaving
  -34, below the range. Repeated, the 7-bit deficit would wrap to a large
  saving. The early credit is now dropped when the turn holder's head
  leaves unpicked.

Coverage
--------

``make coverage`` reports line and branch coverage of the RTL and the hit
count of every cover point from the data files that ``make test`` wrote. It
runs no simulation of its own, so CI runs it after the other targets.

Every testbench is built once, with ``--coverage-line --coverage-user``, and
``make test`` and ``make coverage`` share that build. The Verilator
configuration ``dv/coverage/coverage.vlt`` turns line points off in the bound
checkers, the cover modules and the testbenches, so only the design carries
them, while the cover properties and covergroups keep their counters. Every
run of a test binary writes its own data file under
``BUILD_DIR/coverage/data`` (``+verilator+coverage+file+``), and a test
removes the files of its earlier run before it starts. ``make coverage``
then:

* merges the files of every test whose last run passed, known issues that
  passed included, with ``verilator_coverage --write``, and leaves out the
  files of failed tests;
* writes ``coverage.info`` (``--write-info``) and annotated sources
  (``--annotate``) under ``BUILD_DIR/coverage``;
* prints the figures of both tops and every cover point with
  ``dv/coverage/coverage_report.py``, which also lists the missed lines and
  branches of each top in ``BUILD_DIR/coverage/<top>.missed``;
* counts one check per figure and per cover point into
  ``BUILD_DIR/coverage/summary``.

A build made with ``COVERAGE=0`` has no coverage, and a mutant's copy is
built that way, because it only needs the verdict of its test.

Counting
~~~~~~~~

A coverage point is a source position: file, line, column, kind and arm. Its
hits are summed over every instance in every testbench, unit testbenches
included. A top owns the points that appear inside one of its instances (the
rank engine in the rank, channel port and system testbenches, the host in the
system testbench), in files under ``rtl/`` outside the checker folders
``rtl/*/chk/``. A module of the common library therefore counts in both tops.

* A line is a source line that a line or branch point spans, as in the
  ``DA`` records of ``coverage.info``. It is hit when any of its points is.
* A branch is one arm of a decision. Verilator 5.052 has no option named
  branch coverage, but ``--coverage-line`` gives every arm a point of its
  own, and we count exactly these arms. Depending on the form of the
  statement, an arm of an ``if``, ``else if`` or ``else`` and every
  ``case`` item (``default`` included) is either a line point named
  ``if``, ``elsif``, ``else`` or ``case``, or a branch point named ``if``
  or ``else``. An ``if`` without ``else`` always gets a pair of branch
  points, the second for its implicit ``else``. A conditional operator that
  forms a whole right-hand side or one arm of another gets a pair too
  (``cond_then``, ``cond_else``).
  A chain of ``if``, ``else if`` and ``else`` is three arms, and a ``case``
  without ``default`` counts its items only. A conditional operator inside a
  larger expression gets no point and is not counted.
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

Cover modules
~~~~~~~~~~~~~

The cover points of the plan are cover properties and covergroups in two
bound modules, ``cnmp_rank_cover`` (bound into ``cnmp_rank_top``) and
``cnmp_host_cover`` (bound into ``cnmp_host_top``), listed in the checker
file lists. Each is named after its plan entry. Covergroup bins are read
from the data file, because ``get_coverage()`` returns 0 in Verilator 5.052,
and a cross is reported bin by bin. The points of generate copies are merged
into one by Verilator, so a point that the plan asks for per tenant or per
beat is written out once for each. A point that no passed test hits fails its
check, unless it stands in ``dv/coverage/cover_known.tsv`` with its reason.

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
   * - Bag length 0, 1, 4, 5 and over 64, empty bags, repeated index
     - ``cg_host_bag_length.length`` (bag starts at the merge, so lengths are
       per bag and not per rank), ``cp_empty_bag``, ``cp_repeat_index`` (an
       index equal to an earlier one of the same bag in the same item or the
       item before)
   * - Bags spread over 1, 2 and 24 ranks
     - ``cp_bag_ranks_1``, ``_2``, ``_24`` (written bags by the sources of
       their bag end)
   * - The same row in two tenants' bags
     - ``cp_same_row_two_tenants``
   * - Deterministic term FIFO full at every dim
     - ``cp_term_fifo_full_dim16`` to ``_dim256``, one per multiple of 16
   * - Every cause code from 1 to 13 logged
     - ``cp_cause_<name>_logged`` for each cause written to the error log by
       the descriptor fetch or the merge, ``cp_cause_protocol_counted`` for
       a packet that a rank drops and counts in ``ERR_PROTOCOL`` (cause 11
       never reaches the host log), and ``cg_rank_cause`` for the causes of
       the rank's error responses
   * - Window close in the middle of a row, with open banks and with none,
       close sampled in the cycle an ACT is selected
     - ``cp_window_close_mid_row``, ``cp_window_close_banks_open``,
       ``cp_window_close_banks_closed``, ``cp_window_close_act_select``
   * - Corrected error in each of the 16 beat positions, uncorrectable error
       in a deterministic bag's last burst and in a row's only burst
     - ``cp_ecc_corrected_beat_0`` to ``_15``,
       ``cp_ecc_uncorr_det_last_burst``, ``cp_ecc_uncorr_only_burst``
   * - Wrap of the credit counter, the generation, the epoch, the submission
       ring and the completion ring
     - ``cp_credit_wrap``, ``cp_generation_wrap``, ``cp_epoch_wrap``,
       ``cp_submission_ring_wrap``, ``cp_completion_ring_phase_flip``
   * - Slot quota reached, every mailbox FIFO at its reserved depth, tenant
       with depth 0, chunk read of a slot that is not complete
     - ``cp_slot_quota_reached``, ``cp_mailbox_at_depth_t0`` to ``_t15``,
       ``cp_mailbox_depth_zero``, ``cp_chunk_read_not_complete``
   * - Both read queues full, the return buffer full, the row-hit cap reached
     - ``cp_read_queues_both_full``, ``cp_read_queue_full_sc0`` and
       ``_sc1``, ``cp_return_buffer_full``, ``cp_row_hit_cap_sc0`` and
       ``_sc1``
   * - Each timing parameter the binding constraint of some command
     - ``cp_binding_t_rcd``, ``_t_rp``, ``_t_ras``, ``_t_rc``, ``_t_ccd_s``,
       ``_t_ccd_l``, ``_t_rrd_s``, ``_t_rrd_l``, ``_t_faw``
   * - Stale generation arriving after its slot is reused, two chunks for one
       merge chunk in one cycle, abort slot against an issued chunk read
     - ``cp_stale_gen_after_reuse``, ``cp_two_chunks_one_merge_chunk``,
       ``cp_abort_slot_chunk_read_issued``
   * - Teardown with bags in flight on every channel
     - ``cp_teardown_every_channel``
   * - AXI backpressure seen by the host, ``rresp`` and ``bresp`` errors, a
       full completion ring holding back only its own tenant
     - ``cp_axi_ar_backpressure``, ``cp_axi_aw_backpressure``,
       ``cp_axi_w_backpressure``, ``cp_axi_r_valid_gap``,
       ``cp_axi_b_backpressure``, ``cp_axi_rresp_error``,
       ``cp_axi_bresp_error``, ``cp_completion_ring_full_other_posts``
   * - Special FP values in every format
     - ``cp_fp_<kind>_<format>`` for the kinds ``pos_zero``, ``neg_zero``,
       ``subnormal``, ``inf``, ``nan`` and ``overflow`` and the formats
       ``fp32``, ``fp16``, ``bf16``, ``int8`` and ``int4`` (30 points)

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
  request was for another tenant. Tables of two tenants must share rows for
  this, as one model's table shared by tenants does.
* Abort slot meets an issued chunk read when the packet arrives while a
  chunk read of that slot has no response yet.
* An input kind is taken as a burst enters the reduction: the elements
  below ``dim`` for FP32, FP16 and BF16 rows, and the scale and bias for
  INT8 and INT4 rows (an FP16 subnormal parameter arrives as an FP32 below
  2^-14). A result overflows when a chunk without ``error`` holds an
  infinity while no element, parameter or weight of its slot was infinite
  or NaN since the slot became active.
* The host keeps ``rready`` high, so R backpressure is taken as a cycle
  without ``rvalid`` after a beat that was not its burst's last.
* Two chunks for one merge chunk count when both are offered in one cycle,
  whether or not the merge takes them in that cycle.
* The teardown point takes every channel of the build. In the one-channel
  build of CI it means both ranks of channel 0 (``sys_teardown``). All 12
  channels are reached only by ``sys_teardown_all`` on the all-channel build,
  which runs by name outside CI. ``make coverage`` merges its data when that
  test has passed in the same build folder, and the CI figure covers the
  one-channel case only.

The merge unit testbench binds ``cnmp_host_cover`` into the merge too, with
the ports of the other units held idle, and is built with coverage like the
top-level testbenches. It is the only testbench with more than one channel
port in CI, so the points of two channels or 24 ranks come from it.

Two plan entries have no cover point yet: ``term_avail`` at zero with the
slot still open, and the abort of a bag against its last chunk.

The merge unit tests (``make COVERAGE=1 test TESTS_FILTER=host_merge_%``,
all 14 passing) reach the points below with the merge's own ports. These
are the hit counts summed over their coverage data files:

.. list-table::
   :header-rows: 1

   * - Point
     - Hits
     - Tests that reach it
   * - ``cp_two_chunks_one_merge_chunk``
     - 9,601
     - every merge test but ``host_merge_det_rate``
   * - ``cp_bag_ranks_1``, ``_2``, ``_24``
     - 443, 261, 45
     - ``_24`` in ``host_merge_rate``, ``_sources`` and ``_random_b``
   * - ``cp_cause_abort_logged``
     - 1
     - ``host_merge_flagged``
   * - ``cp_axi_aw_backpressure``, ``cp_axi_w_backpressure``,
       ``cp_axi_b_delayed``
     - 1,046, 7,701, 8,710
     -
   * - ``cp_axi_b_backpressure``
     - 0
     - none (see ``cover_known.tsv``)

In the same runs the merge took two chunks of one merge chunk in one cycle
never, though it took two chunks of different merge chunks in one cycle
40,374 times, so the point counts chunks offered together.
``m_axi_bready`` was low in 43,974 sampled cycles, every one of them with no
write waiting for its response, so B is never held off by the host. These
two figures come from temporary cover properties in a copy of the cover
module and are not in the committed code.

``cp_cause_link_logged`` is reached by ``sys_rst_rank`` (4 hits in the data
of a full ``make test`` at the commit before these points were added). No
test of the rank or system testbench has run on a build with the new rank
points or the reworded host points yet.

Results
~~~~~~~

The only data so far comes from a partial run. The system testbench was not
built with coverage, so the host has no figure and none of the host cover
points has a result, and both of its checks fail. Of the rank engine's
testbenches, 24 of the 44 rank testbench tests ran and passed, on a rank
testbench built from the same design RTL with the first version of the rank
cover module, in which the mailbox and beat points were generate copies.
Those 32 points are therefore absent from its data. The other 20 rank
testbench tests, the channel port testbench and the unit testbenches did not
run. ``make coverage`` on these 24 data files gives:

.. list-table::
   :header-rows: 1

   * - Top
     - Lines
     - Branches
     - Excluded (lines, branches)
   * - ``cnmp_rank_top``
     - 99.6% (2,063 of 2,071)
     - 99.3% (812 of 818)
     - 10, 8 (RAM models), none by line
   * - ``cnmp_host_top``
     - not measured
     - not measured
     - not measured

The eight missed lines and six missed branches of the rank engine are two
arms of ``cnmp_fp_dequant.sv`` (lines 130 and 235), two case items of
``cnmp_rank_regs.sv`` (lines 135 and 181), one arm of ``cnmp_rank_sched.sv``
(line 66) and one arm of the close sequence of ``cnmp_rank_window.sv`` (line
87). None has been examined for reachability yet, and the tests that did not
run may reach them.

Rank cover points in the same run, by hit count:

* hit: every bin of ``cg_rank_format`` (fewest 575, INT4 weighted in default
  mode), every bin of ``cg_rank_cause`` (bounds 234, owner 6, ECC 17, abort
  343), ``cp_int_param_later_burst`` (2,771), ``cp_window_close_mid_row``
  (7), ``cp_window_close_banks_open`` (38), ``cp_window_close_act_select``
  (8), every ``cp_binding_`` point (fewest 254, ``tFAW``), both
  ``cp_read_queue_full`` points (204 and 1,879), both ``cp_row_hit_cap``
  points (699 and 719), ``cp_mailbox_depth_zero`` (1),
  ``cp_slot_quota_reached``, ``cp_credit_wrap`` (15) and
  ``cp_chunk_read_not_complete``;
* not hit: ``cp_window_close_banks_closed``, ``cp_read_queues_both_full``,
  ``cp_return_buffer_full``, ``cp_epoch_wrap``,
  ``cp_ecc_uncorr_det_last_burst`` and ``cp_ecc_uncorr_only_burst``;
* absent from the data: ``cp_mailbox_at_depth_t0`` to ``_t15`` and
  ``cp_ecc_corrected_beat_0`` to ``_15``. The generate version of these
  points was hit (1,934 and 26 times summed over the copies) in an earlier
  run of six rank tests.

The unhit points were not examined. ``rank_ecc_double`` and the system test
``sys_det_ecc_last`` aim at an uncorrectable error in a deterministic bag's
last burst, and the second did not run, so the ECC points may also need a
check of their own definition. No test was added for any of them.

Cost
~~~~

Only the cost of a coverage build was measured, and under a machine load of
20 to 60. The rank testbench built with coverage took 814 CPU-seconds and
15.5 minutes, against about 325 CPU-seconds per build given
for the rank engine under Mutants, which was measured at a lighter load and
is not a like-for-like figure. The 24 rank tests took 245 CPU-seconds with
coverage on. No build or run without coverage was completed for comparison,
and the system testbench build with coverage was not made, so the cost of
coverage in CI is not known yet. Expression coverage, toggle coverage and
``--coverage-max-width`` were not tried.

Planted bugs
------------

We test whether the bound checkers, model checks and target monitors fire
by planting deliberate one-line bugs, one at a time, in copies of the
design. ``make planted`` runs ``dv/planted/run_planted.sh``, which reads
``dv/planted/planted_bugs.tsv``. For each row it extracts the committed tree
with ``git archive`` into ``build/planted/<id>/``, replaces the old text with
the new text by ``sed`` in that copy only, and runs the row's test there. The
design carries no switch for any of these bugs. A bug counts as caught only
when its test fails on a checker assertion, a model check, a monitor figure
or the cycle watchdog, never on a build error or the wall-clock limit. The
run is not part of CI, because every row builds its own testbench (about 5 to
10 minutes for the rank testbench and 15 for the system testbench).

The table below gives the result of one run of each row, or says that the
row has not been run. The copies were taken at commits f361f3c, ac07994 and
5a80c88, which hold the same RTL. The copy of ``sched_new_first`` was taken
at a6d65b8, that of ``mg_lost_update`` at 7f4af11, and those of
``mg_wb_forward``, ``mg_wb_hold`` and ``mg_wb_drain`` at 337a453, and
those of ``mg_det_skip_entry`` and ``mg_det_free_early`` at 87c686f.

.. list-table::
   :header-rows: 1

   * - Bug
     - Planted fault
     - Test
     - Result
   * - ``df_axi_cap``
     - Descriptor fetch issues one AXI read past the tenant's cap
     - ``host_desc_fetch_random``
     - Caught by ``a_tenant_cap`` of the descriptor fetch checker
   * - ``sp_rank_quota``
     - Splitter lets a tenant hold one rank slot past its quota
     - ``host_splitter_random``
     - Caught by ``a_rank_quota`` of the splitter checker
   * - ``sp_merge_quota``
     - Splitter lets a tenant hold one merge slot past its quota
     - ``host_splitter_random``
     - Caught by ``a_merge_quota`` of the splitter checker
   * - ``ds_window``
     - DRAM scheduler issue gate without ``win_ds_open``
     - ``rank_dram_sched_window``
     - Not caught, see below
   * - ``ds_act_close``
     - ACT allowed in the cycle in which close is first sampled
     - ``rank_dram_sched_window``
     - Caught by ``a_no_act_after_close`` of the window checker
   * - ``ds_trcd``
     - tRCD counter loaded one short
     - ``rank_dram_sched_hot``
     - Caught by ``a_trcd`` of the DRAM scheduler checker
   * - ``ecc_uncorr``
     - Uncorrectable flag of a burst's second half dropped
     - ``rank_read_return``
     - Caught by the testbench check of the poison flag
   * - ``rank_added_twice``
     - Read return leaves a released entry eligible, so a burst can be released twice
     - ``rank_read_return``
     - Caught by the testbench check of released bursts (released twice)
   * - ``sched_new_first``
     - No early turn for a newly backlogged tenant
     - ``rank_first_burst_large_rows``
     - Caught by the first-burst figure, 3,022 cycles against 1,500
   * - ``regs_tras_reset``
     - tRAS reset value 82 instead of 18
     - ``rank_window_close``
     - Caught by the window-close figure, 81 cycles against 48
   * - ``sched_weight``
     - Scheduler quantum ignores the tenant weight
     - ``rank_fairness``
     - Caught by the burst share figure, 28.3 points against 3
   * - ``ds_ccd_bus``
     - tCCD_L spacing applied to every RD
     - ``rank_bus_busy``
     - Caught by the bus-busy figure, 64.1% against 70%
   * - ``rank_slot_quota``
     - Rank opens a slot when the tenant is at its quota
     - ``rank_errors``
     - Caught by ``a_open_under_quota`` of the slot table checker
   * - ``rank_mbx_depth``
     - Mailbox accepts a packet into a full tenant FIFO
     - ``rank_errors``
     - Caught by ``a_no_overflow`` of the mailbox checker
   * - ``det_chain``
     - Every deterministic entry is made the head of its slot's order
     - ``rank_det_random_5``
     - Caught by the model check of a deterministic chunk (bit-exact compare)
   * - ``regs_trcd``
     - tRCD register keeps one less than was written
     - ``rank_random_2``
     - Caught by the tRCD check of the DRAM device model
   * - ``rank_bounds``
     - A row equal to the table's row count passes the bounds check
     - ``rank_bounds``
     - Caught by the read check of the rank testbench (an RD outside every
       table)
   * - ``rank_read_twice``
     - Burst address does not advance inside a row
     - ``rank_row_sizes``
     - Caught by the read check of the rank testbench (a burst read twice)
   * - ``mg_lost_update``
     - Merge address hazard check always reports free
     - ``host_merge_rate``
     - Caught by ``a_no_lost_update`` of the merge checker
   * - ``mg_wb_forward``
     - Merge bank read never takes the write buffer entry
     - ``host_merge_rate``
     - Caught by ``a_wb_read_newest`` of the merge add checker
   * - ``mg_wb_hold``
     - Merge selection never holds back a read for the write buffer
     - ``host_merge_rate``
     - Caught by ``a_wb_no_overflow`` of the merge add checker
   * - ``mg_wb_drain``
     - Merge write buffer entry is written only when a new sum arrives
     - ``host_merge_rate``
     - Caught by ``a_wb_write_owed`` of the merge add checker
   * - ``mg_det_skip_entry``
     - Order unit skips one trace entry in every 16
     - ``host_merge_det_rate``
     - Caught by ``a_grant_trace_order`` of the merge order checker, and by
       the testbench's grant check
   * - ``mg_det_free_early``
     - Trace space of the oldest bag given back two entries early while it
       holds an entry
     - ``host_merge_det_rate``
     - Caught by ``a_trace_free_kept`` of the merge order checker

Notes on the results:

* ``ds_window`` is not caught. By reasoning the edit changes no command,
  because an ACT also needs ``win_ds_act_allow``, an RD or PRE needs an open
  bank, and every bank is closed outside a window. No equivalence check has
  been run on it. ``ds_act_close`` was planted on the window rule in its
  place.
* ``sched_new_first`` was first run against ``rank_first_burst`` and was not
  caught there. Without the early turn the new tenant's first bursts came
  after 538, 811, 906 and 980 cycles, against 80 with it, because plain
  deficit round robin over 15 tenants at weight 15 reaches the new tenant
  within two rounds. ``rank_first_burst_large_rows`` gives the other tenants
  1 KiB rows and the new tenant eight-burst rows at weight 1, which need four
  quanta. Against it the bug is caught, with first bursts after 3,022, 2,665,
  2,997 and 2,785 cycles against the 1,500-cycle target. The copy was built
  at ``-O0``, which changes no cycle count.
* ``regs_tras_reset`` is caught only by the figure of ``rank_window_close``.
  ``a_last_command_bound`` of the window checker applies only while the
  registers hold the default timing set, which this bug changes.
* No bug was planted for ``a_chunk_once`` of the merge checker. No source
  repeats a chunk in the system tests, and the merge's own chunk order check
  drops a repeat before the checker would count it, so by reasoning a
  one-line fault in the merge alone does not reach it.
* ``mg_lost_update`` was run against ``host_merge_rate`` of the merge unit
  testbench, which on the clean tree at 7f4af11 holds ports for 44,742
  cycles behind a chunk of the same address. With the bug,
  ``a_no_lost_update`` fires early in the run (at 7f4af11, built at
  ``-O0``).
* ``rank_bounds`` and ``rank_read_twice`` were run at a later commit than
  the others, as the table records.

Mutants
-------

``make mutants`` checks that the tests catch faults that nobody chose. A
mutant is a one-line change to the RTL, drawn at random, applied to its own
copy of the design and run against one test. The table
``dv/mutants/mutants.tsv`` has one row per mutant with its unit, its class
(control or datapath), the file and line, the old and new text, the test, a
waiver reason where there is one, and the result of the last run.
``dv/mutants/run_mutant.sh`` extracts the committed tree with ``git archive``
into ``BUILD_DIR/mutants/copies/<id>/``, replaces the old text once on the
line holding it that is nearest the recorded line, and runs
``make test-<test>`` in that copy, which builds the testbench of that one
test and nothing else. Each copy builds alone in one job of the make pool at
``-O0`` (``MUTANT_CXX_FLAGS``), because one short test runs on it.

A mutant passes when one of these holds:

* it is killed, because its test fails on a checker assertion, a model or
  testbench check or the cycle watchdog;
* it is proved equivalent, because its row names ``eqy`` as the test and eqy
  proves the mutated RTL equal to the original with ``dv/mutants/<id>.eqy``;
* it is waived, with the reason in its row. At most two rows may be waived,
  and a table with more waivers fails every waived row.

A test that passes, a build failure and the wall-clock limit are never a
kill. A row fails when its old text is not found, when its new text leaves
the file as it was, or when its test is on the known-issues list. The design
carries no switch for any mutant.

The target prints a PASS or FAIL line per mutant it runs, then the counts of
killed, equivalent, waived, survived and not run mutants with the units still
to come, and closes with ``N passed, N failed`` as the other targets do. CI
runs it in the same make as lint, test and elab.

Drawing the lines
~~~~~~~~~~~~~~~~~

The candidate lines of a unit are printed by ``dv/mutants/candidates.sh``. A
candidate is a statement: an ``assign``, a blocking or nonblocking
assignment (a field of an assignment pattern included), an ``if``,
``else if`` or ``case`` condition, a case item or a ``return``. Declarations,
parameters, enumeration items, comments, ``begin`` and ``end``, ``for``
headers, port lists and connections are left out, and so is the reset branch
of every flop, because a reset value sets state rather than computing it.

We shared the 30 mutants among the units in proportion to their candidate
lines, rounding by largest remainder. The tops are left out, because they
hold connections only, and so is the reciprocal table of the MEAN divider,
which is a generated constant table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files (``rtl/``)
     - Candidates
     - Mutants
     - Testbench of the tests
   * - Host descriptor fetch
     - ``host/cnmp_host_df_*``, ``host/cnmp_host_desc_fetch``
     - 549
     - 4
     - ``tb_host_desc_fetch``
   * - Host splitter
     - ``host/cnmp_host_sp_*``, ``host/cnmp_host_splitter``
     - 567
     - 4
     - ``tb_host_splitter``
   * - Host channel port
     - ``host/cnmp_host_cp_*``, ``host/cnmp_host_chan_port``
     - 548
     - 4
     - ``tb_host_chan_port``
   * - Host merge
     - ``host/cnmp_host_mg_*``, ``host/cnmp_host_merge``
     - 620
     - 4
     - ``tb_host_merge``
   * - Host registers
     - ``host/cnmp_host_regs*``
     - 310
     - 2
     - ``tb_host_regs``
   * - Rank mailbox and decoder
     - ``rank/cnmp_rank_mailbox``, ``rank/cnmp_rank_decoder``,
       ``rank/cnmp_rank_mbx_pkg``
     - 238
     - 1
     - rank testbench
   * - Rank scheduler
     - ``rank/cnmp_rank_sched``, ``rank/cnmp_rank_slots``
     - 134
     - 1
     - ``tb_rank_sched``
   * - Rank address generator
     - ``rank/cnmp_rank_addr_gen``
     - 134
     - 1
     - rank testbench
   * - Rank DRAM scheduler
     - ``rank/cnmp_rank_dram_sched``, ``rank/cnmp_rank_ds_*``,
       ``rank/cnmp_rank_window``
     - 217
     - 1
     - ``cnmp_rank_dram_sched_tb``
   * - Rank read return
     - ``rank/cnmp_rank_read_return``, ``rank/cnmp_rank_rr_*``
     - 144
     - 1
     - ``tb_rank_read_return``
   * - Rank reduction
     - ``rank/cnmp_rank_rd_*``, ``rank/cnmp_rank_unpack``,
       ``rank/cnmp_rank_acc``, ``rank/cnmp_rank_reduce``
     - 217
     - 1
     - ``tb_rank_reduce``
   * - Rank result and registers
     - ``rank/cnmp_rank_res_fold``, ``rank/cnmp_rank_result``,
       ``rank/cnmp_rank_regs``
     - 244
     - 2
     - rank testbench
   * - Common library
     - ``common/cnmp_pkg``, ``common/cnmp_arb_*``, ``common/cnmp_fifo_*``,
       ``common/cnmp_prio_enc``, ``common/cnmp_rst_sync``,
       ``common/ram_model/*``
     - 107
     - 1
     - ``tb_fifo``
   * - FP units
     - ``common/cnmp_fp16_to_fp32``, ``common/cnmp_bf16_to_fp32``,
       ``common/cnmp_fp32_add``, ``common/cnmp_fp32_mul``,
       ``common/cnmp_fp32_div_len``, ``common/cnmp_fp_dequant``,
       ``common/cnmp_fp_lzc``, ``common/cnmp_hsiao_*``
     - 397
     - 3
     - ``tb_fp_dequant``, ``tb_fp_mul``

The lines were drawn once, at commit e4a2f24, with one shuffle per unit::

    dv/mutants/candidates.sh <files of the unit> | shuf

``shuf`` ran without ``--random-source``, so there is no seed file and the
draw cannot be repeated. We walked each shuffled list from the top. A line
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

The statement drawn for ``cp_last_chunk`` was the last-chunk condition of the
slot state in ``cnmp_host_cp_slots`` (line 410 at e4a2f24). The rework of the
slot timers at 823b3b8 moved it into the assignment of ``last_back`` (line
221), so the row follows the statement there and keeps its fault, the
dropped ``!rsp_empty`` term. No line was drawn again for it. Other rows have
moved by a few lines, which the nearest-line rule covers. When the splitter's
commit stage was split into modules, the statement of ``sp_desc_error`` moved
to ``cnmp_host_sp_desc``, and the rows of the moved statements were given
their new file and line.

Tests and results
~~~~~~~~~~~~~~~~~

Every row runs against one test of its unit's own testbench where the unit
has one, and each of those tests passes on the clean tree (run at d6d34e4,
``host_chan_rank_reset_read`` at 0f384ea and
``host_desc_fetch_offsets_error`` at d557d89). The rows of the merge name
tests of the merge unit testbench, chosen by the fault: ``host_merge_basic``
for the two datapath rows, ``host_merge_axi_err`` for the destination flag
of a bag lost to an AXI write error, and ``host_merge_cq`` for the
descriptor tracker. The three pass on the clean tree at 7f4af11. The rows of
the rank mailbox, address generator and result and registers name rank
tests, because no smaller testbench holds those units, and each names the
shortest rank test that kills it or, for the waived row, that reaches its
line. ``rank_smoke``, ``rank_ecc_single``, ``rank_registers`` and
``rank_abort`` pass on the clean tree at a6d65b8. The results below are from
``make mutants`` at d6d34e4, for ``cp_last_chunk`` against its new test at
be12763, with the same RTL, and for the four rank rows from
``dv/mutants/run_mutant.sh`` at a6d65b8, for the four merge rows at
7f4af11 and for ``df_beat_error`` against its new test at d557d89. The table
keeps the message of each kill.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - Mutants
     - Killed
     - Waived
     - Not run
   * - Host descriptor fetch
     - ``host_desc_fetch_basic``, ``_random``, ``_offsets_error``
     - 4
     - 4
     - 0
     - 0
   * - Host splitter
     - ``host_splitter_basic``, ``_random``, ``_errors``
     - 4
     - 4
     - 0
     - 0
   * - Host channel port
     - ``host_chan_basic``, ``host_chan_timeout``,
       ``host_chan_rank_reset_read``
     - 4
     - 4
     - 0
     - 0
   * - Host merge
     - ``host_merge_basic``, ``host_merge_axi_err``, ``host_merge_cq``
     - 4
     - 4
     - 0
     - 0
   * - Host registers
     - ``host_regs_directed``, ``host_regs_errlog``
     - 2
     - 2
     - 0
     - 0
   * - Rank mailbox and decoder
     - ``rank_abort``
     - 1
     - 0
     - 1
     - 0
   * - Rank scheduler
     - ``rank_sched_first_pick``
     - 1
     - 1
     - 0
     - 0
   * - Rank address generator
     - ``rank_smoke``
     - 1
     - 1
     - 0
     - 0
   * - Rank DRAM scheduler
     - ``rank_dram_sched_hot``
     - 1
     - 1
     - 0
     - 0
   * - Rank read return
     - ``rank_read_return``
     - 1
     - 1
     - 0
     - 0
   * - Rank reduction
     - ``rank_reduce_det``
     - 1
     - 1
     - 0
     - 0
   * - Rank result and registers
     - ``rank_ecc_single``, ``rank_registers``
     - 2
     - 2
     - 0
     - 0
   * - Common library
     - ``lib_fifo``
     - 1
     - 1
     - 0
     - 0
   * - FP units
     - ``fp_dequant``, ``fp_mul``
     - 3
     - 3
     - 0
     - 0

CI runs all 30 mutants. 29 are killed and one is waived. Seven kills come
from checker assertions (``a_rd_open_row``, ``a_deficit_bound``,
``a_place_range``, ``a_free_not_held``, ``a_slot_with_alloc`` of the address
generator checker, ``a_ecc_corr_adds_count`` of the register checker and
``a_record_slot_free`` of the completion tracker checker), four from the
softfloatpy vectors and the FIFO model, and 18 from testbench checks of
items, fields, rows, chunks, vectors, error records and registers against
the reference model or the scoreboard, one of them the index read check of
``host_desc_fetch_offsets_error``. No mutant was proved equivalent.

The three rank kills come early in their tests. ``ag_alloc_slot`` counts
each burst into the next rank slot, and ``a_slot_with_alloc`` fires at cycle
126 of ``rank_smoke``. ``rr_err_event`` writes the corrected-error event
into the bounds entry, so corrected errors are never counted, and
``a_ecc_corr_adds_count`` fires at cycle 286 of ``rank_ecc_single``.
``rr_table_bursts`` moves the row burst field of the table register one bit
down in a register read, and ``rank_registers`` reads 0x0B869A00 from
register 0x1000 where the testbench expects 0x17069A00, at cycle 7,467. Each of
the three tests took under 7 CPU-seconds on its mutant.

``cp_last_chunk`` survived ``host_chan_basic``, so it got a new test. It
drops ``!rsp_empty`` from the last-chunk condition, so an empty response
frees a slot whose last chunk is chunk 0, because an empty response carries
no chunk number. By reasoning, a rank answers the read of a slot that a
status showed complete with an empty response only after a rank reset and
before the port sees the reset in a status, which none of the older channel
port tests reaches. ``host_chan_rank_reset_read``
resets rank 1 once a status shows a default-mode dim-16 slot complete there,
holds requests through the reset and polls every 100 cycles, so that the
slot's one chunk read is answered empty. The bag must then end with a link
report, as for every bag that a link start loses. With the fault the port
hands the slot back first, and ``a_free_not_held`` of the port checker fires
(at be12763, 232 CPU-seconds and 4 minutes for build and test at ``-O0``). Its line has since moved,
because the port now gives the slot back through abort slot after a flagged
last chunk. The mutant has not been run again on that tree. By reasoning it
is still killed the same way, because an empty response is never flagged.

``df_beat_error`` drops ``!r_ctx.error`` from the condition that passes an AXI
beat to the prefetch, so the beats of a read after its first failed beat reach
the prefetch too. It survived ``host_desc_fetch_errors`` and was waived as
equivalent by reasoning, because the prefetch takes no fill of a stream after
its first failed beat. The reasoning missed the offsets frontier. A good beat
after the failed one still moves the frontier, so the index stream reads past
the offsets that arrived in order, against the rule in *Host descriptor fetch
and registers*, section Prefetch buffer. ``host_desc_fetch_offsets_error``
runs six descriptors of 40 bags one at a time, each with the second of the
three lines of its offsets read failing, and checks every index read against
the end of the indices that the first line covers. With the fault the first
index read of 30 lines passes that end at cycle 69 and the test fails
(``run_mutant.sh`` at d557d89). The test passes on the clean tree at d557d89.

The test keeps the offsets in one read on purpose. By reading the RTL, a
later read of the offsets stream moves the frontier past a failed line in
the clean design as well, through the retire of the failed read and the
beats of the next one, which the prefetch does not gate on the stream's
error. That read-ahead stays inside the descriptor's index array and is
dropped with the descriptor, so no item changes, but it does not follow that
rule either. It has not been run, and the RTL was left as it is. If the
prefetch gated the frontier on the stream error, this mutant would become
equivalent, and its row would need another test or a proof.

We set up eqy for the row at the descriptor fetch top, with the prefetch RAMs
as blackboxes, before the test existed. Matched by name, the design split
into about 50,000 partitions, and the run was stopped in the partition step,
so eqy gave no verdict. The kill shows that the mutant is not equivalent.

``mb_pick_row`` is waived too, by reasoning and not proved. It drops
``!picked.marker`` from the decoder's row pick, so the pick of an abort
marker also counts as a row pick. It survived ``rank_smoke``, its
first test, and on the same build ``rank_abort``, ``rank_reset``,
``rank_link_tag``, ``rank_errors``, ``rank_end_packets``,
``rank_random_2`` to ``_4``, ``rank_det_random_5`` and ``_6`` and
``rank_mixed_8`` and ``_9`` all pass. A second copy with the fault and a
``$display`` on every marker pick showed that the fault acts on six markers
in ``rank_abort`` and on seven in ``rank_reset``, one of them of a
deterministic slot, so the row now names ``rank_abort`` (1,913 cycles).
These runs were made before the decoder's head flags were registered, when
the fault also moved the marker slot's term ring count and term size. A
term place is now taken only by a candidate row that is not a marker, so on
a marker pick the fault adds a read of the packet RAM and moves the marker
slot's copy counter only:

* the word read is not used, because every row pick reads the RAM again;
* a marker is picked only once its bag is closed with none of its packets
  queued, and a closed slot takes no packet until a first packet opens it
  again, which clears the copy counter.

We ran eqy at the mailbox top, which holds the decoder and the packet RAM,
with the RAM as a blackbox. Matched by name the design split into about
21,000 partitions, and the run was stopped after 4 minutes with 121 of them
proved, so eqy gave no verdict. A complete eqy run would fail in any case,
because the mutant is not equivalent at the mailbox ports. There the term
frees are free inputs, and a free of the marker's slot after the slot has
reopened subtracts the term size that the fault wrote, which then shows in
the scheduler ready flags. The reduction frees only terms that were taken,
so at the rank engine ports the argument above holds, and no rank test can
see the fault. The row keeps its waiver, the only one in the table.

The four merge kills:

* ``mg_desc_valid`` keeps a descriptor tracker entry valid after its
  completion is written, and ``a_record_slot_free`` of the completion
  tracker checker fires when ``host_merge_cq`` sends the next record for
  that entry;
* ``mg_dest_valid`` marks the destination of every written bag record
  valid, so a bag lost to an AXI write error is logged with a destination,
  which ``host_merge_axi_err`` reports at cycle 153;
* ``mg_sum_operand`` adds the slot's operand to itself in place of the
  chunk's payload, and ``mg_read_slot`` reads the next slot for the writer, and
  ``host_merge_basic`` sees a wrong element in the first vector of each
  (-0 and -5.98e34 where 221.476 is expected exactly, at cycle 46).

Cost
~~~~

Build and test of one mutant cost, at ``-O0``:

.. list-table::
   :header-rows: 1

   * - Testbench
     - CPU-seconds per mutant
   * - ``tb_fp_dequant``, ``tb_fp_mul``, ``tb_fifo``
     - 15 to 18
   * - ``tb_rank_sched``, ``tb_host_regs``
     - 37 to 43
   * - ``cnmp_rank_dram_sched_tb``, ``tb_host_desc_fetch``
     - 55 to 62
   * - ``tb_rank_reduce``, ``tb_rank_read_return``, ``tb_host_splitter``
     - 71 to 84
   * - ``tb_host_chan_port``
     - 216 to 357
   * - ``cnmp_tb_rank``
     - 272 to 295
   * - ``tb_host_merge``
     - 201 to 220

The figures up to ``tb_host_splitter`` and for ``tb_host_chan_port`` come
from ``make -j2 mutants`` at d6d34e4 (load 8 to 15), where the 18 rows on
the small testbenches took 944 CPU-seconds and the four channel port rows
1,166. The rank figures come from the four rank rows at a6d65b8 (load 20
to 30), 1,152 CPU-seconds in all. The merge figures come from the four
merge rows run by ``make -j3 mutants`` at fa07ce2 with every other unit in
``MUTANT_UNITS_LATER`` (load about 12), 837 CPU-seconds and 7 minutes 16
seconds of wall time, with the same four kills as their first runs at
7f4af11. Every test named
in a row takes a few seconds of this (under 7 CPU-seconds for the rank rows,
and 2 to 10 for the three merge tests on the clean build), so the build is
the cost and a cheaper test would save little. From these parts the 30 rows
cost about 4,100 CPU-seconds, which is at least 9 minutes on 8 idle cores
and 35 on two.

``make mutants`` has not been run with all 30 rows in one go. A run of the
26 rows outside the merge was started at 81b4ea0 and stopped after 64
minutes, with the machine out of memory and at a load of 50 to 64, when only
the four channel port rows had finished (all killed). ``MUTANT_UNITS_LATER``
is now empty, so ``make mutants`` runs every row.

Layout
------

``make pnr`` lays out the units of both tops with the stock OpenROAD flow,
one unit at a time and smallest first, because neither top fits the flow's
run time and memory whole. Each unit is taken from the configuration of its
top (``syn/rank/config.mk`` or ``syn/host/config.mk`` with ``SYNTH_UNIT``
naming the module) and its constraint file, so it is timed at 1,876 ps with
input and output delays of 20% of the period on every port. The unit lists
are ``PNR_RANK_UNITS`` and ``PNR_HOST_UNITS`` in ``syn/pnr.mk``.

* A unit is synthesized flat for layout (``SYNTH_HIERARCHICAL=0``). Every
  unit on the list maps in one ABC call within minutes, and a flat netlist
  lets the resizer work across the unit's own submodules.
* The floorplan is sized from the cells at 40% core utilization with a
  placement density of 0.60. Macros are placed with a halo of 2 µm.
* Hold is repaired with a margin of 20 ps, because the flow repairs it on
  estimated parasitics and the sign-off timing uses extracted ones.
* The flow runs through detailed route. ``syn/pnr_check.tcl`` then loads the
  routed database, extracts parasitics with OpenRCX and reports the worst
  setup and hold slack at the WC and BC corners. It also counts the signal
  nets without a routed wire and the violations in the detailed router's DRC
  report, and repeats the constraint check of synthesis (every port with a
  delay, no unclocked endpoint, no combinational loop).

A unit passes with every net routed, no router DRC violation, a clean
constraint check and no negative slack at either corner. A missing summary,
a missing line or a line of an unknown form fails the unit. The target
prints PASS or FAIL for every unit with its figures and closes with
``N passed, N failed``.

Units laid out
~~~~~~~~~~~~~~

Every row below is one run of ``make pnr`` for one unit, named by the target
that runs it alone (``make pnr-<unit>``), on the shared 8-core machine with
other builds and a whole-top synthesis running at the same time. Cells are
standard cells after route without fillers, taps and decaps. Slack is the
worst path at each corner on extracted parasitics, and DRC is the count of
violations left by the detailed router. A unit passes with every net routed,
no DRC violation, a clean constraint check and no negative slack.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Result
   * - ``pnr-cnmp_rank_window``
     - 6df46a7
     - 159
     - 0
     - +1,036 ps
     - +86 ps
     - +1,081 ps
     - +41 ps
     - 0
     - PASS
   * - ``pnr-cnmp_fp32_add``
     - 6df46a7
     - 2,542
     - 0
     - +621 ps
     - +88 ps
     - +1,085 ps
     - +41 ps
     - 0
     - PASS
   * - ``pnr-cnmp_rank_slots``
     - 6df46a7
     - 5,537
     - 0
     - +820 ps
     - +81 ps
     - +984 ps
     - +38 ps
     - 0
     - PASS
   * - ``pnr-cnmp_fp32_mul``
     - 71d1cf0
     - 5,485
     - 0
     - +377.6 ps
     - +92.8 ps
     - +968.2 ps
     - +43.1 ps
     - 0
     - PASS
   * - ``pnr-cnmp_fp_dequant``
     - e1eb0ff
     - 4,926
     - 0
     - +361.7 ps
     - +88.3 ps
     - +997.3 ps
     - +40.9 ps
     - 0
     - PASS

None of these units holds a RAM wrapper, so none places a macro. The first
three ran with ``PNR_CORES=2`` and took 6, 33 and 104 minutes from synthesis
to the end of the check, most of it in detailed route. The window
controller's time is from its first run of the same flow steps, before the
target existed, and the target then rechecked its routed database. The
reports of the multiplier's run were not kept. The dequantizer ran with
``PNR_CORES=3`` in 64 minutes.

Units not laid out
~~~~~~~~~~~~~~~~~~

The units below are larger than the flow can route in a session on this
machine, and none of them takes its sizes as parameters, so none can be laid
out at a reduced size. Only ``make synth`` times them. The cell counts are
from flat unit synthesis (see the README's synthesis table, and for the ring
state of the descriptor fetch the synthesis step of ``make pnr``), except for
the fold.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Reason
   * - ``cnmp_rank_acc``
     - 172,344
     - 16 fakeram7_256x256 macros and their ports, sizes fixed by the package
   * - ``cnmp_rank_read_return``
     - 136,653
     - return buffer and 16 Hsiao decoders, sizes fixed by the package
   * - ``cnmp_host_regs``
     - 110,303
     - register file of 16 tenants, 64 tables and the interleave table
   * - ``cnmp_host_chan_port``
     - 90,572
     - takes only its channel number as a parameter
   * - ``cnmp_host_df_rings``
     - 79,804
     - state of the 16 rings, sizes fixed by the package
   * - ``cnmp_rank_res_fold``
     - about 122,000
     - 48 FP32 adders (16 lanes, three per lane), counted as 48 times the
       2,542 cells of ``cnmp_fp32_add`` after route, not synthesized alone
   * - ``cnmp_host_mg_add``
     - not synthesized
     - 64 FP32 adders and the 256 KiB slot memory; its adder lane is laid out
       as ``cnmp_fp32_add``
   * - ``cnmp_host_mg_slots``, ``cnmp_host_mg_writer``
     - not synthesized
     - each holds an array above the flow's 4,096-bit memory limit that is
       not behind a RAM wrapper (see below)

The reduction datapath, the result unit and the whole splitter, descriptor
fetch and merge contain the units above and are left to ``make synth``.

Runs not made
~~~~~~~~~~~~~

Under this load a unit of a few thousand cells took between half an hour and
two hours, most of it in detailed route, so only the five units in the table
have been laid out. The rest of the rank list and every unit of the host list
have not. Of the host parts, only ``cnmp_host_mg_abort`` (401 cells),
``cnmp_host_sp_queue`` (8,386) and ``cnmp_host_mg_in`` (24,760) had been
synthesized alone, with the flow's synthesis step at the settings of
``make pnr``. The cell counts of the others are not known, and their order in
the list follows source size.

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
default they are the hierarchical netlists that ``make synth`` writes under
``BUILD_DIR/synth``. The RAM macros use the models in
``syn/asap7/ram/models/``. Each check is also a test run by name (``make
test-gate_rank_reset``), outside CI, with a limit of ``GATE_TIMEOUT``
(7,200 s) in place of the test limit.

* ``gate_rank_reset`` and ``gate_host_reset`` run the netlist in Icarus
  Verilog from X, with no initial value anywhere and the platform's cell
  models as they are. The testbench holds ``rst_n`` low for 16 cycles with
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

The RAM macro models read X from a word that was never written, and their
output is X after a cycle without a read. The RAM wrappers do not reset
their read-hold register either. That is correct as long as no control
output depends on RAM contents before they are written, which is what the
checks from X look for. In Verilator X becomes a random value, so only the
Icarus runs test X itself.

Verilator builds
~~~~~~~~~~~~~~~~

A whole netlist does not fit in one Verilator model on this machine. We
measured the cost of verilating (C++ generation only, ``--cc``) one module
of the rank netlist alone, the read release (``cnmp_rank_rr_release``,
109,810 cells, 23,644 of them flops) and the tenant scheduler:

.. list-table::
   :header-rows: 1

   * - Cell models
     - Module
     - Wall time
     - Peak memory
   * - Platform models, UDP flops
     - ``cnmp_rank_rr_release``
     - stopped by hand after 10 min, not finished
     - over 6 GB
   * - Platform combinational cells, flops of ``cnmp_gate_seq_cells.v``
     - ``cnmp_rank_rr_release``
     - 7 min 51 s
     - 2.1 GB
   * - Combinational cells as one ``assign`` each, same flops
     - ``cnmp_rank_rr_release``
     - 4 min
     - 1.9 GB
   * - Platform models, UDP flops
     - ``cnmp_rank_sched`` (11,536 cells)
     - 21 s
     - 0.34 GB
   * - Platform combinational cells, flops of ``cnmp_gate_seq_cells.v``
     - ``cnmp_rank_sched``
     - 15 s
     - 0.27 GB

At about 17 kB a cell, the 1.2 million cells of the rank would need some
20 GB in one model. The Verilator builds therefore differ from the Icarus
ones in two ways, and the netlist's logic is the same in both:

* The flops and latches come from ``dv/gate/cnmp_gate_seq_cells.v``, which
  gives each cell of the SEQ library the function of its UDP for 0 and 1.
  The combinational cells are the platform's. We compared every model of the
  file with its UDP in Icarus over 20,000 random steps of clock, data, set
  and reset and found no difference. The one case that differs, SETN
  released while RESETN is low, cannot arise, because synthesis ties one of
  the two pins high on every ``DFFASRHQNx1`` (22,731 in the rank netlist:
  22,446 with RESETN tied, 285 with SETN tied).
* ``dv/gate/cnmp_gate_share.py`` writes a copy of the netlist in which
  modules that the netlist repeats under other names are one module,
  compared child first, so that lanes whose only difference is the names of
  identical children are shared too. The rank netlist's 248 modules become
  34, and 681,412 of its cells are written. The copy has one file per
  module for ``-y``, and every module with 2,000 or more cells of its own
  is a Verilator hierarchical block (26 in the rank), verilated once and in
  a process of its own with ``GATE_BLOCK_JOBS`` (2) at a time.

Results
~~~~~~~

The rank netlist is the hierarchical synthesis of ``cnmp_rank_top`` at
a6d65b8 (1,238,293 cells, 34 RAM macros). Its ports match the present
testbench, so the rank checks run from the present tree. Times are wall
clock on the shared machine, and peak memory is the largest resident set of
one process.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlist
     - Step
     - Result
     - Wall time
     - Peak memory
   * - ``gate_rank_reset``
     - rank, a6d65b8
     - Icarus build (``iverilog``, the target's command by hand)
     - killed by the kernel when the machine ran out of memory
     - 5 min 22 s
     - 6.9 GB when killed
   * - ``gate_rank_smoke``
     - rank, a6d65b8
     - copy by ``cnmp_gate_share.py``
     - done
     - 17 s
     - 0.8 GB
   * - ``gate_rank_smoke``
     - rank, a6d65b8
     - Verilator build
     - killed by the kernel when the machine ran out of memory, after two
       hours' wait for a heavy-build slot
     - 57 s
     - not measured
   * - ``gate_host_reset``, ``gate_sys_smoke``
     - host, e1eb0ff
     - all
     - not run, no netlist yet
     -
     -

The flow of the rank build was tried on one block of the copy,
``cnmp_rank_rr_ecc`` (7,321 cells), as a hierarchical block under a small
testbench with the same Verilator options. It verilated in 10 s at 0.17 GB,
compiled in 38 s at 0.31 GB with two jobs, and ran. At that rate the whole
copy needs roughly an hour to verilate and compile on two or three cores.

The Icarus compiler takes about 11.6 kB a cell on this netlist (1.28 GB on
``cnmp_rank_rr_release`` alone, with the platform's models and also without
their specify blocks), so the whole rank needs some 14 GB in ``ivl`` and
about 5 GB in ``vvp``. The run above was started while other builds and a
host synthesis held most of the machine's 24 GB, and it was killed before
it finished. Writing each combinational cell in place as one ``assign`` cut
this to 0.88 GB on the same module, which is not enough to change the
picture, so the check keeps the platform's models.
