# Centaury-NMP

Centaury-NMP is a near-memory embedding gather-and-reduce subsystem in
SystemVerilog. It has two variants on one 533 MHz clock for ASAP7: a rank
engine (`cnmp_rank_top`) in a DDR5 RDIMM buffer chip, which gathers embedding
rows over two 32-bit subchannels and reduces up to 32 bags in flight on 32
FP32 lanes, and a host merge reducer (`cnmp_host_top`), which splits each
tenant's embedding-bag call over 12 channels of two ranks and merges the
partial sums for 16 isolated tenants.

```
 tenant rings   +----------------------- cnmp_host_top -----------------------+
 doorbell AXI ->| regs  desc_fetch -> splitter -> chan_port x12 <-> DDR5 ctrl |<-> ranks
 APB ---------->|        ^  AXI4 512b master  <-  merge <- chunks             |   (2 per channel)
                +---------------------------------------------------------------+
                +------------------------ cnmp_rank_top ---------------------------+
 packet port -->| mailbox -> sched -> addr_gen -> dram_sched x2 -> DRAM cmd x2     |
 window ------->| regs      result <- reduce <- read_return (ECC, buffer) <- data  |
                +-------------------------------------------------------------------+
```

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL and file lists (`common.f`, `ram_model.f`, `rank.f`, `host.f`, checkers in `chk.f`, `rank_chk.f`, `host_chk.f`) |
| `rtl/common/` | package, FP32 units, Hsiao SEC-DED, RAM wrappers, FIFOs, arbiters |
| `syn/` | ASAP7 RAM tiling onto fakeram7 and fakeregfile macros, Yosys elaboration script |
| `dv/` | reference model, unit and top-level testbenches, protocol models, test inputs in `dv/tests/cases/` |
| `dv/planted/` | deliberate test bugs for the checkers and monitors, applied to copies of the design by `make planted` |
| `doc/` | interface specification, architecture, unit notes, design review, verification plan |
| `include/` | register header for software |

## Features

This list names only what runs in the tests listed under Testing.

- FP32 add, multiply, one-rounding dequantization, FP16 and BF16 unpack and
  the correctly rounded MEAN division, bit-exact against softfloatpy vectors
  (`make test TESTS_FILTER=fp_`).
- Hsiao (39,32) encoder and decoder, every single and double error position
  checked (`fp_hsiao`).
- RAM wrappers with behavioral models and an ASAP7 tiling checked against
  them, FIFOs and arbiters (`lib_` tests).
- Rank engine (`cnmp_rank_top`) with every unit on the main path: mailbox
  and decoder, deficit round robin scheduler with term places and a signed
  deficit, address generator, two FR-FCFS DRAM schedulers with full timing
  tracking, discard of aborted bursts and the window controller, read return
  with Hsiao correction and the per-bag sequence reorder, the 32-lane
  reduction datapath and the result unit. Every rank top-level test but
  `rank_full_rate` passes (`make test TESTS_FILTER=rank_%`): every format with SUM, WSUM and MEAN,
  32 bags in flight, rows
  of 64 B to 1 KiB, page crossing, one-row bags, repeated indices, empty bags,
  16 tenants, ECC single and double errors, out-of-range rows, aborts, reset
  rank and reset under traffic, window close in the middle of a 1 KiB row,
  window handover with the controller's own DRAM commands, random
  default, deterministic and mixed traffic on fixed seeds, packets dropped
  before link start (`rank_link_tag`), and every rank register written, read
  back and read against the model (`rank_registers`).
- Host (`cnmp_host_top`) with descriptor fetch and completion feedback,
  registers, bag splitter with the deterministic order trace, 12 channel
  ports with link start on a host-chosen link tag, timeouts, abort fences and
  teardown, and the merge with the deterministic index-order chain. The
  descriptor fetch, splitter and channel port unit tests pass
  (`host_desc_fetch_`, `host_splitter_`, `host_chan_` tests).
- Host registers with a per-tenant error log (cause, merge slot, bag,
  descriptor ring position and rank), interrupts, counters and indirect rank
  register access, and `include/cnmp_regs.h` compiled through DPI-C and
  checked against the register package the RTL decodes with (`host_regs_`
  tests).
- End to end from doorbell to completion entry, with two real rank engines on
  one channel, checked against the reference model: the example call of the
  requirements (WSUM, BF16, dim 128, table 7, 1,024 bags, `sys_example`),
  every op and format in both modes with deterministic results bit-exact
  (`sys_formats`), long bags past the prefetch region in both modes
  (`sys_long_bag`), an out-of-range index aborting only its own bags
  (`sys_bounds_abort`), empty bags and bags that repeat an index
  (`sys_empty_repeat`), several tenants at mixed weights (`sys_tenants`), and
  the default-mode error bound on long bags of every format (`sys_accuracy`).
- Deterministic mode end to end, bit-exact against the model's index-order
  FP32 chain: a 3,000-index bag over every rank (`sys_det_long_spread`), one tenant's 2,000-index bag with its first index
  alone on one rank (`sys_det_one_tenant_2000`), repeated indices and empty
  bags (`sys_det_repeat_empty`), an uncorrectable error in a
  bag's last burst aborting only that bag (`sys_det_ecc_last`), and a
  deterministic tenant whose terms are read slowly next to a default-mode
  tenant that keeps its burst share (`sys_det_slow_reader`). The first case
  of the design review gives 0x3F800000 on one rank and over two ranks
  (`sys_det_r1`), and an uncorrectable error in the first burst of a
  5,000-index bag that is still being split aborts only that bag while a
  tenant at a merge quota of 1 runs on (`sys_det_ecc_first_split`). On earlier
  builds these two stopped on the stall watchdog because a rank showed the
  slot of a one-packet deterministic bag free to a status read in the cycle
  after the packet, and the port dropped the slot with its terms unread.
  That rank fault has since been fixed. With the fix taken out of the
  present tree, `sys_det_r1` stops in the same way on 2 of 10 seeds and
  `sys_det_ecc_first_split` on 4 of 4. Both tests pass with `+seed`
  and `+verilator+seed` equal on seeds 61, 101 to 107, 161 and 1000 to 1204
  (`sys_det_r1`) and on 66, 201 to 203, 266 and 300 to 343
  (`sys_det_ecc_first_split`), and with seeds 61 and 66 under
  `+verilator+seed` 1 to 7 and 1 to 3. `sys_det_random` runs three tenants
  of short deterministic bags with random merge and rank slot quotas, poll
  interval, channel ready rate and chunk read hold, and passes on seeds 69
  and 501 to 510.
- Registers at system level (`sys_reg_` tests): every host register's reset
  value from random initial state, every field written and read back with
  byte strobes, read-only and unmapped addresses, write-1-to-clear bits and a
  second reset (`sys_reg_map`); every rank register of both ranks through the
  host's indirect access while traffic runs (`sys_reg_rank_indirect`); host
  and rank counters after a mixed run, and a completion ring of two entries
  holding only its own tenant back (`sys_reg_counters`); and the error log,
  `BAGS_ABORTED` and the interrupt for every cause, with every bag that was
  not written counted once, dispatched or not (`sys_reg_error_log`). The
  testbench takes register names from `dv/system/cnmp_tb_regs_pkg.sv`, which
  is checked against `include/cnmp_regs.h` through DPI-C.
- Error isolation end to end (`sys_err_` tests): 16 tenants at once where a
  bounds error, an uncorrectable ECC error and a timeout each abort only
  their own bag and log one error (`sys_err_isolation`), corrected single-bit
  errors counted per tenant at each rank (`sys_err_ecc_single`), AXI write
  errors on an output line and a completion entry (`sys_err_axi_write`), AXI
  read errors on a descriptor line and on offset, index and weight lines,
  one of them inside a 3,000-index bag split over both ranks, each stopping
  only its own descriptor (`sys_err_axi_read`), a
  term poisoned while its 2,000-index deterministic bag is split
  (`sys_err_poison_splitting`), one-row bags split across subchannels
  (`sys_err_r2`), and the part of an aborted bag held at a closed rank while
  its merge slot goes to other bags, to another tenant and, at a merge quota
  of 1, back to its own tenant with its old generation, with nothing of the
  old part coming back (`sys_err_stale_reuse`, `sys_err_gen_wrap`).
- Resets and packet boundaries end to end: a host reset under traffic with
  the ranks keeping their state, link start checked at the ports (nonzero
  link tag, no instruction before a clean status, credits from that
  baseline) and new descriptors exact (`sys_rst_host`), a host reset and a
  rank reset together (`sys_rst_both`), windows closing inside 1 KiB rows
  with results exact (`sys_window_mid_row`), a
  mid-bag tenant switch closing the open packet while a second tenant runs
  on the same channel (`sys_mid_bag_switch`), a teardown of a tenant holding
  slots at both ranks, with every fetched descriptor completed and every
  unwritten bag counted as aborted while two other tenants finish exact
  (`sys_teardown`), and merge and rank slot quotas
  held at both ends with small quotas (`sys_rank_quota`).
- All 12 channels of two ranks on their own build, run by name: 16 tenants
  at mixed weights with every format and op under AXI backpressure, every
  vector checked against the model (`sys_all_channels`), and a tenant torn
  down with bags in flight at all 24 ranks while five others finish exact
  (`sys_teardown_all`).
- Reference model with golden vectors from NumPy, softfloatpy and ml-dtypes
  (`model_` tests), used as the only source of expected values.
- Planted bugs (`make planted`, `dv/planted/planted_bugs.tsv`): 18 of 19
  deliberate one-line bugs were run, each on its own copy of the design. 16
  were caught, by the quota, window and tRCD checkers, the DRAM device
  model's tRCD check, the testbench's read check (a read outside every table,
  a burst read twice), testbench model checks (ECC poison flag, a burst
  released twice, a deterministic result) and the bus-busy, burst share and
  window-close figures. Two were not caught (see Known issues).
- Mutants (`make mutants`, `dv/mutants/mutants.tsv`): 22 of 30 one-line
  faults drawn at random are run in CI, each on its own copy of the design
  against a test of its unit's own testbench. 21 are killed, by checker
  assertions, the softfloatpy vectors and testbench checks against the
  reference model, and one (`df_beat_error`) is waived as equivalent by
  reasoning. `host_chan_rank_reset_read` was added for the one survivor.
  The eight mutants of the merge, the rank mailbox, address generator and
  result registers are still to come (see Known issues).
- Murphi models of the host-to-rank protocol and of the merge slot pipeline,
  which pass at the sizes in `doc/protocol_model.rst` (`make model`).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Data bus busy, random BF16 256-byte rows over 16 tables, 200,000 cycles | 70% per subchannel | 80.7% and 81.7% | `make test-rank_bus_busy` |
| Burst share error at weights 1:2:4:8, two back-to-back 65,536-cycle windows | 3 points | 0.01 points | `make test-rank_fairness` |
| Burst share error at weights 1:2:4:8, 193 windows of 65,536 cycles sliding in steps of 1,024 | 3 points | 0.02 points | `make test-rank_fairness_sliding` |
| First burst of a newly active tenant, 15 backlogged, BF16 | 1,500 cycles | 41 cycles | `make test-rank_first_burst` |
| First burst of a newly active tenant, 15 backlogged, INT4 | 1,500 cycles | 47 cycles | `make test-rank_first_burst_int4` |
| First burst, the new tenant's rows on one bank | 1,500 cycles | 39 cycles | `make test-rank_first_burst_one_bank` |
| First burst, every tenant's rows on one bank | 1,500 cycles | 152 cycles | `make test-rank_first_burst_all_one_bank` |
| First burst, others on 1 KiB rows, new tenant at weight 1 on 8-burst rows | 1,500 cycles | 45 cycles | `make test-rank_first_burst_large_rows` |
| Close request to last command at the rank top, 1 KiB rows, 60 closes | 48 cycles | 17 cycles, no bank open at release | `make test-rank_window_close` |
| Default-mode error over the bound (n+1)·2^-24·Σ\|w·x\|, worst element | at most 1 | 0.006 | `make test-sys_accuracy` |
| Splitter indices per cycle, long bags over 24 ranks | 4 (design point) | 3.56 | `make test-host_splitter_rate` |
| Example call, one channel of two ranks: index words and chunks per cycle | none | 0.31 and 0.55 | `make test-sys_example` |
| All 12 channels of two ranks, 16 tenants, every format and op, AXI backpressure: instruction entries (indices) and chunks per cycle over 32,400 cycles of traffic | 4 and 4 (design points) | 0.72 and 1.42, and 1.52 and 2.44 in the busiest 1,024 cycles, at a load that does not reach the design points | `make TEST_TIMEOUT=3600 test-sys_all_channels` |
| The same run, bursts per cycle per rank | none | 0.077 to 0.083 on the 8 ranks that own two of the 32 interleave entries, 0.037 to 0.042 on the other 16 | `make TEST_TIMEOUT=3600 test-sys_all_channels` |
| Burst share of a default-mode tenant next to a deterministic tenant held on its term places, equal weights, 8,192 cycles | at least 0.5 less 3 points | 0.90 (0.78 bursts per cycle) | `make test-sys_det_slow_reader` |

The figures were read from single runs of these targets on fixed seeds.
Coverage and formal runs and layout (`make pnr`) have not been done. Synthesis has been run unit by unit on part of the design (see below).

## Synthesis

`make synth` synthesizes each top with the OpenROAD flow's Yosys script for
ASAP7 (slang front end, RAMs on the fakeram7 and fakeregfile macros) and times
it with OpenSTA at 1,876 ps at the slow corner, with input and output delays
of 20% of the period on every port. `SYNTH_RANK_UNITS` and `SYNTH_HOST_UNITS`
run named modules alone from the configuration of their top, for example
`make synth-rank_acc SYNTH_RANK_UNITS=cnmp_rank_acc`. Each run writes
`synth_summary.txt` with the cell count, area, worst setup slack and the ten
worst paths under `build/synth/reports/asap7/<design>/base/`.

Neither whole top has been synthesized. Yosys maps each design flat in one
ABC call, and that call alone ran past 40 minutes on the reduction datapath
(`cnmp_rank_reduce`, 3.3 GB peak) and on the descriptor fetch
(`cnmp_host_desc_fetch`, 2.7 GB peak), so both runs were stopped. A whole-top
run of either top, which contains one of these, was therefore not started.
The reduction datapath was run as its parts instead: the burst step, the
slot table, the unpack, the accumulators, and one lane's dequantizer,
multiplier and adder, of which the datapath holds 32 each. The forwarding
multiplexer in front of each lane's adder is timed in none of these runs.

We ran the units below one at a time with two cores on a loaded machine.
Rows marked with a commit were run on that tree. The other rows are from an
earlier tree and have not been rerun since the scheduler and slot changes.
Every unit run meets the clock.

| Unit, synthesized alone | Tree | Cells | Cell area (µm²) | Macros | Worst setup slack |
| --- | --- | --- | --- | --- | --- |
| `cnmp_host_chan_port` (12 in the host) | 667e08c | 90,572 | 11,901 | 9 fakeregfile_64x64 | +482 ps |
| `cnmp_host_regs` | 667e08c | 110,303 | 14,517 | none | +133 ps |
| `cnmp_rank_acc` | 667e08c | 172,344 | 22,187 | 16 fakeram7_256x256 | +787 ps |
| `cnmp_rank_unpack` | 667e08c | 6,880 | 678 | none | +546 ps |
| `cnmp_rank_rd_slots` | 667e08c | 22,941 | 3,220 | none | +456 ps |
| `cnmp_rank_rd_step` | 667e08c | 8,981 | 1,028 | none | +356 ps |
| `cnmp_fp_dequant` (per lane) | 667e08c | 5,104 | 606 | none | +379 ps |
| `cnmp_fp32_mul` (per lane) | 667e08c | 5,607 | 672 | none | +367 ps |
| `cnmp_fp32_add` (per lane, the fold and the merge) | 667e08c | 2,596 | 309 | none | +598 ps |
| `cnmp_rank_read_return` | earlier | 136,653 | 20,232 | 8 | +281 ps |
| `cnmp_rank_mailbox` | earlier | 64,901 | 7,688 | 9 | +101 ps |
| `cnmp_rank_dram_sched` (2 in the rank) | earlier | 63,029 | 8,436 | none | +508 ps |
| `cnmp_rank_regs` | earlier | 50,361 | 6,522 | none | +798 ps |
| `cnmp_rank_addr_gen` | earlier | 15,714 | 1,547 | none | +757 ps |
| `cnmp_rank_sched` | earlier | 9,317 | 1,173 | none | +417 ps |
| `cnmp_rank_slots` | earlier | 4,083 | 563 | none | +875 ps |
| `cnmp_rank_window` | earlier | 113 | 19 | none | +1,082 ps |

The result unit of the rank (`cnmp_rank_result` with its fold) was stopped
in ABC mapping after 8 minutes at the end of the session. It, the host
splitter and the merge reducer have not been synthesized, and neither has
the descriptor fetch in parts. The accumulator's stall output (+787 ps
alone) drives the enable of every pipeline flop of the 32 lanes in the
reduction datapath, and that net has been timed only in the unit run, before
any buffering.

The worst paths of the host registers (+133 ps, 28 to 31 levels) run from
the merge reducer's unsent-bag inputs into the error log. The 20% port delays
stand in for the neighbouring units, so a path that crosses units is timed
exactly only in a whole-top run.

## Testing

The checks run from the repository root with Verilator 5.052, slang 11 and
Yosys 0.69 (with `read_slang`) on PATH:

    make -k lint test elab

- `make lint` runs Verilator `-Wall` (waivers with their reasons in
  `rtl/lint/verilator.vlt`) and slang on each top in `TOPS` (default
  `cnmp_rank_top cnmp_host_top`), and lints the ASAP7 RAM tiling at every RAM
  size of the design.
- `make test` builds the test binaries and starts each test as soon as its
  binary exists, with builds and tests sharing one pool of `JOBS` jobs
  (default `nproc`, or the `-j` given to make). A test passes when its
  command exits 0 within `TEST_TIMEOUT` (600 s) and its log
  `build/results/<test>.log` has a line starting `TEST PASSED` and no error.
  A test that stalls stops on its stall watchdog well before that limit,
  but some system test budgets in cycles exceed it at the simulator's speed
  (listed in the verification plan).
  `make test-<name>` runs one test, and `make test TESTS_FILTER=lib_` runs the
  tests whose name contains `lib_` (a word with `%` is a make pattern, as in
  `rank_%`). `sys_all_channels`, `sys_det_formats_all` and `sys_teardown_all`
  need their own build with every channel populated and run only by name,
  outside `make test`. That build runs at about 80 cycles per second, so
  these tests get a limit of 3,000 s of their own and are run with a larger
  `TEST_TIMEOUT` (`make TEST_TIMEOUT=3600 test-sys_all_channels`).
- `make elab` reads each top into Yosys with the behavioral RAMs and fails on
  any latch, combinational loop, multiply driven net or undriven bit. The
  check runs on the flattened top, because a loop can pass through several
  modules. Bitwise cells and flops of 128 bits or more are split into
  single-bit cells before it, as the loop search of Yosys `check` takes time
  quadratic in a cell's width.
- Each target prints one PASS or FAIL line per check and closes with
  `N passed, N failed`. Tests on the known-issues list print KNOWN-FAIL or
  KNOWN-PASS and never fail the target.
- `make mutants` applies each mutant of `dv/mutants/mutants.tsv` to a copy
  of the committed tree under `build/mutants/copies/`, builds that copy's one
  testbench at `-O0` and runs the row's test. A mutant passes when the test
  fails on a check, when eqy proves it equivalent or when its row waives it
  (at most two). The target prints the counts of killed, equivalent, waived,
  survived and not run mutants above its closing line. It leaves out the
  units named in `MUTANT_UNITS_LATER`, and `make mutants MUTANT_UNITS_LATER=`
  runs all 30. At `-j2` it takes about 2,100 CPU-seconds.
- `bash .ci/run` installs the Python packages it needs (numpy, softfloatpy,
  ml-dtypes), runs `make -k -j$(nproc) lint test elab mutants`, prints the ten
  longest checks, the wall time of its make and the summed count as its last
  line.
- `make model` runs the Murphi protocol models (Debian package `rumur`). It
  is not part of CI.

We timed `make -k -j8 lint test elab` on a clean build tree on this
machine's 8 cores while other jobs on the machine ran their own builds, tests
and synthesis (load average 13 at the start, between 7 and 22 during the
run, this run included). Every check passed except
`lint-verilator-cnmp_host_top`, which failed on an unused signal of the
channel port that has been fixed since, and `sys_rst_rank`, which is on the
known-issues list.

| Step | CPU s | Wall s | Make target |
| --- | --- | --- | --- |
| Whole run | 6,024 | 2,171 | `make -k -j8 lint test elab` |
| Every check (builds excluded) | 1,740 | | `make -k -j8 lint test elab` |
| Host elaboration, one thread (peak 6.4 GB) | 365 | 975 | `make elab` |
| System testbench, Verilator on one thread | 310 | 915 | `make test-sys_smoke` |
| System testbench ready | | 2,000 | `make test-sys_smoke` |
| System tests | 672 | | `make test TESTS_FILTER=sys_` |
| Rank tests | 382 | | `make test TESTS_FILTER=rank_` |

The last `.ci/run`, on a clean clone of this tree with an empty HOME, ran
`make -k -j8 lint test elab mutants` in 1,249 s (174 checks passed, none
failed) on the same 8 cores, with other builds and synthesis running for
its first 15 minutes (load average 10 at the start, 4 at the end). Its
longest checks were the host elaboration (366 CPU-seconds, 469 s) and the
four channel port mutants (230 to 360 CPU-seconds each).

The system testbench build is the critical path, and `sys_long_bag` (123
CPU-seconds) runs last. From its CPU-seconds the run needs at least 13
minutes on 8 idle cores and about 50 minutes on two, with `make mutants` on
top of that.

## Known issues

Each line is a listed known issue; its test stays in the suite and does not
fail CI.

- A tenant's deterministic bags are merged one after another with one term in
  flight per bag, so one tenant's deterministic throughput is low
  (`sys_det_long_spread` takes about 24 cycles per index).
- `rank_full_rate` (design review R6) misses the 70% bus target with one-
  and two-row BF16 bags of dim 128 and concurrent chunk reads, at 37.4% and
  37.2%. Each bag's FP32 partial is eight chunks, and the host's eight reads
  in flight per rank carry about 0.56 chunk reads per cycle at the result
  unit's read latency, which bounds the rate before the accumulator banks.
- The splitter reaches 3.56 indices per cycle against its design point of 4
  in `host_splitter_rate`. Most of the loss comes from the test's interleave
  (a full channel queue) and rank slot quota, and about 3% from the
  splitter's own bag-end and bag-start cycles.
- `sys_det_formats_all` (every format and op in deterministic mode over 24
  ranks) passed its one run with INT4 unchecked, because its INT4 table was
  numbered past the 64 table descriptors and those descriptors were refused.
  The table numbers are fixed, and the test has not been run since.
- The all-channel figures of indices and chunks per cycle come from
  `sys_all_channels`, whose load is too light to reach the splitter's and
  the merge's design point of 4 per cycle. No all-channel run at that load
  has been made.
- `sys_rst_rank` fails. Bags that reach a reset rank before software
  writes its tables again have a table of dim 0, and a read of any chunk of
  such a slot frees it. The testbench's link monitor and the channel port
  checker `a_free_not_held` still count a slot's chunks from the host's
  table, so they report a slot given again or handed back while the rank
  holds it (first at about cycle 1,460).
- CI misses its ten-minute aim. `make -k -j8 lint test elab` took 2,171 s on
  a shared machine, and its 6,024 CPU-seconds need at least 13 minutes even
  on 8 idle cores (see Testing). The last `.ci/run`, with `make mutants`,
  took 1,249 s. Most of them go to compiling the C++ of the
  testbenches, which are built on every run.
- Neither top has been synthesized whole (`make synth`). The flat ABC
  mapping of the rank reduction datapath and of the host descriptor fetch
  each ran past 40 minutes alone, so units and parts are synthesized one by
  one instead (see Synthesis). The rank result unit, the host splitter and
  the merge reducer have not been synthesized.
- Two planted bugs are not caught. `ds_window` drops `win_ds_open` from the
  DRAM scheduler's issue gate, which by reasoning changes no command, because
  an ACT also needs `win_ds_act_allow` and an RD or PRE an open bank. No
  equivalence check has been run on it. `sched_new_first` removes the early
  turn of a newly backlogged tenant, and `rank_first_burst` still passes at
  980 cycles, because plain deficit round robin at that test's weights
  reaches the new tenant within two rounds. No planted bug has made the
  first-burst figure fail. `rank_first_burst_large_rows` was added for this
  case, and the bug has not been rerun against it.
- `a_chunk_once` of the merge checker has no planted bug that reaches it. No
  source repeats a chunk in the system tests, and the merge's own chunk order
  check drops a repeat first. The planted row for `a_no_lost_update` of the
  merge has not been run.
- Eight of the 30 mutants are still to come in CI and have not been run:
  the four of the merge, which only the system testbench exercises, and the
  four of the rank mailbox, address generator and result registers, which
  need a rank engine build of about 325 CPU-seconds per mutant.
- The test plan's cover points, coverage, formal and layout runs are not
  done.
