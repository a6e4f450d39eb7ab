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
       rank between two short bags, bit-exact
     - passes (72,600 cycles, so about 24 cycles per index)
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
     - known issue: once the reset has cleared rank 0's table descriptors,
       chunk reads of its slots return empty although status shows them
       complete, so those bags never end and the test stops on the stall
       watchdog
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
``cnmp_host_mg_cpl_chk``) bound in. It was written from the interface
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
     - flagged chunks (causes 1, 2, 3 and 13) and timeout and link reports
       on default and deterministic bags; the abort names every unread source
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
     - ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``, ``rank_reset``, protocol model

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
* Deterministic term FIFO full at every dim, and ``term_avail`` at zero with
  the slot still open.
* Every cause code from 1 to 13 in a completion entry or error log.
* A window close in the middle of a row, with open banks and with none, and
  a close sampled in the cycle an ACT is selected.
* A corrected error in each of the 16 beat positions, and an uncorrectable
  error in a parameter burst, a last burst and a poisoned row's only burst.
* Wrap of the credit counter (256), the generation (16), the epoch (skipping
  0), the submission ring and the completion ring with its phase flip.
* Slot quota reached, mailbox FIFO full, tenant with depth 0, and a chunk
  read of a slot that is not complete.
* Abort slot against an issued chunk read, the abort of a bag against its
  last chunk, and two chunks for one merge chunk in one cycle.
* AXI R and B backpressure, ``rresp`` and ``bresp`` errors, and a full
  completion ring holding back only its own tenant.
* NaN (signaling and quiet), infinities, subnormal inputs and results, -0.0
  and overflow in a partial sum.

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
5a80c88, which hold the same RTL.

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
     - ``rank_first_burst``
     - Not caught, first burst after at most 980 cycles, see below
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
     - ``sys_example``
     - Not run

Notes on the results:

* ``ds_window`` is not caught. By reasoning the edit changes no command,
  because an ACT also needs ``win_ds_act_allow``, an RD or PRE needs an open
  bank, and every bank is closed outside a window. No equivalence check has
  been run on it. ``ds_act_close`` was planted on the window rule in its
  place.
* ``sched_new_first`` is not caught. Without the early turn the new tenant's
  first bursts came after 538, 811, 906 and 980 cycles, against 80 with it.
  Plain deficit round robin over 15 tenants at weight 15 reaches the new
  tenant within two rounds, so ``rank_first_burst`` does not check the early
  turn, and no planted bug has yet made the first-burst figure fail.
* ``regs_tras_reset`` is caught only by the figure of ``rank_window_close``.
  ``a_last_command_bound`` of the window checker applies only while the
  registers hold the default timing set, which this bug changes.
* No bug was planted for ``a_chunk_once`` of the merge checker. No source
  repeats a chunk in the system tests, and the merge's own chunk order check
  drops a repeat before the checker would count it, so by reasoning a
  one-line fault in the merge alone does not reach it.
* ``mg_lost_update`` has not been run, so ``a_no_lost_update`` of the merge
  checker has no planted result yet. ``rank_bounds`` and ``rank_read_twice``
  were run at a later commit than the others, as the table records.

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
     - system testbench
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
moved by a few lines, which the nearest-line rule covers.

Tests and results
~~~~~~~~~~~~~~~~~

Every row runs against one test of its unit's own testbench where the unit
has one, and each of those tests passes on the clean tree (run at d6d34e4,
and ``host_chan_rank_reset_read`` at 0f384ea). The rows of the merge name
system tests and the rows of the rank mailbox, address generator and result
and registers name rank tests, because no smaller testbench holds those
units. The results below are from ``make mutants`` at d6d34e4, and for
``cp_last_chunk`` against its new test at be12763, with the same RTL. The
table keeps the message of each kill.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - Mutants
     - Killed
     - Waived
     - Not run
   * - Host descriptor fetch
     - ``host_desc_fetch_basic``, ``_random``, ``_errors``
     - 4
     - 3
     - 1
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
     - ``sys_example``, ``sys_tenants``, ``sys_err_axi_write``
     - 4
     - 0
     - 0
     - 4
   * - Host registers
     - ``host_regs_directed``, ``host_regs_errlog``
     - 2
     - 2
     - 0
     - 0
   * - Rank mailbox and decoder
     - ``rank_smoke``
     - 1
     - 0
     - 0
     - 1
   * - Rank scheduler
     - ``rank_sched_first_pick``
     - 1
     - 1
     - 0
     - 0
   * - Rank address generator
     - ``rank_smoke``
     - 1
     - 0
     - 0
     - 1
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
     - 0
     - 0
     - 2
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

Of the 22 mutants that CI runs, 21 are killed and one is waived. Four kills
come from checker assertions (``a_rd_open_row``, ``a_deficit_bound``,
``a_place_range`` and ``a_free_not_held``), four from the softfloatpy
vectors and the FIFO model, and 13 from testbench checks of items, fields,
rows, chunks and registers against the reference model or the scoreboard.
No mutant was proved equivalent.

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
(at be12763, 232 CPU-seconds and 4 minutes for build and test at ``-O0``).

``df_beat_error`` is waived, by reasoning and not proved. It drops
``!r_ctx.error`` from the condition that passes an AXI beat to the prefetch,
so the beats of a read after its first failed beat reach the prefetch too.
``host_desc_fetch_errors`` passes with the fault. The prefetch takes no fill
of a stream after the stream's first failed beat, so those beats can only
move the offsets frontier, which lets the index stream read further ahead
inside the descriptor's own index array, and read-ahead is allowed. No eqy or
mcy run was made on it, because the argument rests on an invariant between
the AXI stage and the prefetch state that a per-module equivalence check does
not hold. This is the only waiver.

Cost and units still to come
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured ``make -j2 mutants`` on the shared 8-core machine while other
testbench builds ran (load 8 to 15), in two parts. The 18 rows on the small
unit testbenches took 944 CPU-seconds and 9 minutes 39 seconds of wall time,
and the four channel port rows took 1,166 CPU-seconds and 11 minutes 17
seconds, so the whole target costs about 2,100 CPU-seconds, and about 21
minutes at ``-j2`` under that load. The channel port rows were measured with
``cp_last_chunk`` against ``host_chan_basic``, its test before the new one.
Build and test of one mutant cost:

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

The eight rows of four units are still to come in CI, because no testbench
cheap enough exercises them:

* the host merge (four rows), which only the system testbench holds, at more
  than 15 CPU-minutes and about 3.5 GB per build;
* the rank mailbox and decoder, the rank address generator (one row each)
  and the rank result and registers (two rows), which only the rank
  testbench and the channel port testbench with its two rank engines hold,
  at about 325 CPU-seconds per build.

``MUTANT_UNITS_LATER`` names these units, and ``make mutants`` counts their
rows as not run. ``make mutants MUTANT_UNITS_LATER=`` runs all 30, which has
not been done, so the eight rows have no result yet.
