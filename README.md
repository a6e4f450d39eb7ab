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
| `syn/` | ASAP7 flow configuration and constraints of each top, RAM tiling onto fakeram7 and fakeregfile macros, timing and layout check scripts, Yosys elaboration script |
| `dv/` | reference model, unit and top-level testbenches, protocol models, test inputs in `dv/tests/cases/` |
| `dv/formal/`, `dv/coverage/`, `dv/gate/` | SymbiYosys harnesses, coverage rules and lists, gate-level testbenches |
| `dv/mutants/` | the 30 mutants, applied to copies of the design by `make mutants` |
| `dv/planted/` | deliberate test bugs for the checkers and monitors, applied to copies of the design by `make planted` |
| `doc/` | interface specification, architecture, unit notes, design review, verification plan |
| `include/` | register header for software |

## Features

This list names only what runs in the tests listed under Testing.

- FP32 add, multiply, one-rounding dequantization, FP16 and BF16 unpack and
  the correctly rounded MEAN division, bit-exact against softfloatpy vectors
  (`make test TESTS_FILTER=fp_`), and the Hsiao (39,32) encoder and decoder
  with every single and double error position (`fp_hsiao`).
- RAM wrappers with behavioral models and an ASAP7 tiling checked against
  them at every RAM size of both tops, FIFOs and arbiters (`lib_` tests).
- Rank engine (`cnmp_rank_top`) with every unit on the main path: mailbox
  and decoder, deficit round robin scheduler with term places and a signed
  deficit, address generator, two FR-FCFS DRAM schedulers with full timing
  tracking and the window controller, read return with Hsiao correction and
  the per-bag sequence reorder, the 32-lane reduction datapath and the result
  unit. Every rank top-level test but `rank_full_rate` passes
  (`make test TESTS_FILTER=rank_%`): every format with SUM, WSUM and MEAN, 32
  bags in flight, rows of 64 B to 1 KiB, page crossing, one-row bags,
  repeated indices, empty bags, 16 tenants, ECC single and double errors,
  out-of-range rows, aborts, reset rank and reset under traffic, window close
  inside a 1 KiB row, window handover, random default, deterministic and
  mixed traffic, packets dropped before link start (`rank_link_tag`), every
  rank register (`rank_registers`), and bags on a table that is not valid
  answered flagged and held until abort slot (`rank_invalid_table`).
- Host (`cnmp_host_top`) with descriptor fetch and completion feedback,
  registers with a per-tenant error log and `include/cnmp_regs.h` checked
  against the RTL's register package, bag splitter with the deterministic
  order trace, 12 channel ports with link start, timeouts, abort fences and
  teardown, and the merge with a two-chunk buffer per port, same-address
  forwarding in the adder, a one-entry write buffer per slot bank, a lane
  pick that skips banks already taken, and the deterministic index-order
  chain, which works on up to eight bags of a tenant side by side and parks
  a bag whose next term is not ready. Unit testbenches: `host_desc_fetch_`,
  `host_regs_`, `host_splitter_`, `host_chan_` and `host_merge_` tests. The
  merge testbench drives the merge alone against the reference model (every
  op, both modes, dim 16 to 256, up to 24 sources, stale, repeated and
  flagged chunks, timeouts, stops, AXI write errors, teardown and completion
  rings of one and two entries, eight deterministic bags of one tenant
  finishing out of start order in `host_merge_det_window`, and a ready term
  behind bags on a closed window in `host_merge_det_park`).
- End to end from doorbell to completion entry, with two real rank engines on
  one channel, against the reference model: the example call of the
  requirements (WSUM, BF16, dim 128, table 7, 1,024 bags, `sys_example`),
  every op and format in both modes (`sys_formats`), long bags past the
  prefetch region (`sys_long_bag`), empty bags and repeated indices
  (`sys_empty_repeat`), mixed weights (`sys_tenants`) and the default-mode
  error bound (`sys_accuracy`).
- Deterministic mode end to end, bit-exact against the model's index-order
  FP32 chain: the design review's first case on one and two ranks
  (`sys_det_r1`), a 3,000-index bag over every rank (`sys_det_long_spread`),
  a 2,000-index bag with its first index alone on one rank
  (`sys_det_one_tenant_2000`), repeats and empty bags
  (`sys_det_repeat_empty`), an uncorrectable error in a bag's last burst
  (`sys_det_ecc_last`) and in the first burst of a bag still being split
  (`sys_det_ecc_first_split`), a slowly read tenant next to a default-mode
  tenant that keeps its share (`sys_det_slow_reader`), random short bags
  (`sys_det_random`), one tenant's descriptors over ranks of different
  speeds with completions in descriptor order (`sys_det_out_of_order`),
  bags that overtake a bag on a slow rank (`sys_det_rank_speed`), and the
  example call in deterministic mode (`sys_det_rate`).
- Registers at system level (`sys_reg_` tests), error isolation (`sys_err_`
  tests: bounds, ECC and timeout errors of 16 tenants, corrected errors, AXI
  read and write errors, a term poisoned during its split, design review R2,
  stale partials after slot reuse and generation wrap), and resets and
  packet boundaries (`sys_rst_host`, a reset of one rank under traffic with
  bags refused at that rank until software writes its tables again
  (`sys_rst_rank`), `sys_rst_both`, `sys_window_mid_row`,
  `sys_mid_bag_switch`, `sys_teardown`, `sys_rank_quota`).
- All 12 channels of two ranks on their own build, run by name:
  `sys_all_channels`, `sys_teardown_all`, and every format with SUM, WSUM
  and MEAN in deterministic mode spread over every channel, bit-exact
  (`sys_det_formats_all`).
- The rank netlist from `make synth` leaves reset with every control output
  known, started from X in Icarus (`make test-gate_rank_reset`, outside CI).
- Checks on the checks: `make planted` (24 deliberate one-line bugs, 23
  caught), `make mutants` (all 30 one-line mutants run in CI, all 30 killed
  at their last run), `make formal` (SymbiYosys proofs of
  the scheduler, mailbox order, head flags and head entries, release order,
  DRAM scheduler, merge slots and channel port credits, each property also a concurrent assertion in a bound
  checker) and `make coverage` (line, branch and cover point coverage of
  both tops from the runs of `make test`).
- Murphi models of the host-to-rank protocol and of the merge slot pipeline
  (`make model`, outside CI).

## Measured results

The figures were read from single runs of these targets on fixed seeds, in
the last complete `.ci/run` where the target is part of `make test`. The
all-channel figures come from runs by name on the build of an earlier tree,
before the mailbox entry registers, the merge port buffers and the order
unit's registered picks, and the synthesis figures from runs on copies of
the tree.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Data bus busy, random BF16 256-byte rows over 16 tables, 200,000 cycles | 70% per subchannel | 81.4% and 81.6% | `make test-rank_bus_busy` |
| Burst share error at weights 1:2:4:8, 193 windows of 65,536 cycles sliding in steps of 1,024 | 3 points | 0.02 points | `make test-rank_fairness_sliding` |
| First burst of a newly active tenant, 15 backlogged (BF16, INT4, one bank, all on one bank, 1 KiB rows) | 1,500 cycles | 121 cycles at most | `make test-rank_first_burst` and its `_int4`, `_one_bank`, `_all_one_bank`, `_large_rows` variants |
| Close request to last command at the rank top, 1 KiB rows, 60 closes | 48 cycles | 17 cycles, no bank open at release | `make test-rank_window_close` |
| Default-mode error over the bound (n+1)·2^-24·Σ\|w·x\|, worst element | at most 1 | 0.0065 | `make test-sys_accuracy` |
| Splitter indices per cycle, long bags over 24 ranks | 4 (design point) | 3.56 | `make test-host_splitter_rate` |
| Merge chunks per cycle, 16 tenants, bags of 8 to 64 indices over 24 sources, every port offering each cycle, 22,000 cycles | 4 (design point) | 3.931 | `make test-host_merge_rate` |
| One tenant's deterministic call at dim 128, merge alone, cycles per term | none | 3.76 | `make test-host_merge_det_rate` |
| Deterministic example call (1,024 bags of 1 to 16 indices), one channel, cycles per index | none | 14.3 | `make test-sys_det_rate` |
| Deterministic 3,007-index bag over two ranks, cycles per index | none | 26.1 | `make test-sys_det_long_spread` |
| All 12 channels, 16 tenants, every format and op: index words and chunks per cycle over 20,275 cycles of traffic | 4 and 4 (design points) | 1.17 and 2.28, at a load that does not reach the design points | `make TEST_TIMEOUT=3600 test-sys_all_channels` |
| Deterministic example call over all 24 ranks, cycles per index | none | 7.88 | `make TEST_TIMEOUT=6600 test-sys_det_rate_all` |
| Rank top line and branch coverage | 90% each | 99.8% and 99.7% | `make coverage` |
| Host top line and branch coverage | 90% each | 99.4% and 98.9% | `make coverage` |
| Rank top whole, worst setup slack at 1,876 ps, slow corner | 0 ps or more | -420.6 ps, 1,568 endpoints failing | `make synth-rank` |
| Host top whole, worst setup slack at 1,876 ps, slow corner | 0 ps or more | no figure, no run has finished | `make synth-host` |

Line coverage counts the lines that hold a Verilator coverage point, and
branch coverage counts the arms of every `if`, `case` and conditional
operator, as `doc/verification.rst` defines them.

## Synthesis and layout

`make synth` synthesizes each top with the OpenROAD flow's Yosys script for
ASAP7 (slang front end, RAMs on the fakeram7 and fakeregfile macros) and times
it with OpenSTA at 1,876 ps at the slow corner, with input and output delays
of 20% of the period on every port. Each run writes `synth_summary.txt` with
the cell count, area, macro count, worst setup slack and the ten worst paths
under `build/synth/reports/asap7/<design>/base/`. `SYNTH_RANK_UNITS` and
`SYNTH_HOST_UNITS` run named modules alone, for example
`make synth-rank_acc SYNTH_RANK_UNITS=cnmp_rank_acc`.

The tops are synthesized hierarchically (`SYNTH_HIERARCHICAL = 1`, keeping
every module above 1,000 NAND2 equivalents), because the flat run maps a top
in one ABC call that did not finish in 40 minutes on the reduction datapath
alone. The slang front end is run with instance caching
(`--disable-instance-caching=false`), so that instances with equal
parameters share one module and each kept module is mapped once: the 32
lanes are one ABC call, and the 12 channel ports, which take their channel
number on an input, are one. The speed script of ABC is used.

| Top | Tree | Cells | Cell area (µm²) | Macros | Worst setup slack | Failing endpoints | Run |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `cnmp_rank_top` | before the registered pick | 1,216,828 | 156,060 | 34 | -420.6 ps | 1,568 | 54 min, 5.9 GB peak |
| `cnmp_rank_top` | before the mailbox entry registers | 1,218,912 | 155,856 | 34 | -543.9 ps | 977 | 45 min, 5.8 GB peak |
| `cnmp_rank_top` | first whole run | 1,238,293 | 157,964 | 34 | -868 ps | 8,310 | 3 h 24 min, without instance caching |
| `cnmp_host_top` | present | not finished | | | | | see below |

The figures are from `make synth-rank` on copies of the tree. In the first
run the failing endpoints fell in three groups: the mailbox, decoder and
scheduler (worst -868 ps), the reduction's slot table and step unit
(-504 ps), and the reduction lanes (-397 ps). The RTL was changed for all
three (head flags held in flops, a row register with bypass in the step
unit, and registered control copies in each lane, `cnmp_rank_rd_lane`). In
the second run every failing endpoint was in the mailbox and its decoder,
with the worst paths from a mailbox abort register into the decoder's head
flags. The mailbox now keeps the entry after each tenant's head in a
register, so no head flag waits on the entry RAM or the arrival checks, and
it met the clock alone (+26.3 ps,
`make synth-rank_mailbox SYNTH_RANK_UNITS=cnmp_rank_mailbox`). In the third
whole run every failing endpoint was again in the mailbox and its decoder,
and 1,552 of the 1,568 started at the mailbox's FIFO counts. The worst paths
ran from a count through the decoder's candidates into the scheduler's pick
and back into the decoder's copy, marker and slot registers in one cycle
(41 to 42 levels). The scheduler's pick is now registered and carried out by
the decoder one cycle later (see the rank control notes), which breaks that
loop. Alone, the mailbox now meets the clock by 109.2 ps and the scheduler
by 176.8 ps, each with the 20% input delay on the other's outputs. The whole
top has not been synthesized since.

The host has been run four times, and no run has finished. The first two
stopped at the flow's memory check (the merge slot table, write FIFO and
reciprocal tables read as memories over 4,096 bits, now flops and logic,
with the host's limit at 8,192 bits for the constant tables). The third,
without instance caching, was stopped by hand in ABC after 3 h 38 min at
11.4 GB with 432 modules mapped. The fourth, with instance caching and the
channel number on an input, was stopped by hand in ABC after 2 h 26 min at
7.3 GB with 31 kept modules mapped (the channel port and its parts once
each, the descriptor fetch's parts, and the merge's adder, completion,
order, input and slot units), to free memory for the test run. Left were
the merge's trace and writer units, the host registers, the splitter and
its parts, and the top. No whole host netlist exists yet.

Units synthesized alone meet the clock, among them the merge input unit
with its port buffers (+6.9 ps, 81,871 cells,
`make synth-host_mg_in SYNTH_HOST_UNITS=cnmp_host_mg_in`) and the merge's
deterministic order unit (+445.6 ps, 161,268 cells,
`make synth-host_mg_det SYNTH_HOST_UNITS=cnmp_host_mg_det`). The unit table
is in `doc/verification.rst`.

`make pnr` lays out the units listed in `syn/pnr.mk` one at a time through
detailed route and checks routing, router DRC and setup and hold slack at
the WC and BC corners. Seven units have been laid out and pass:
`cnmp_rank_window` (159 cells), `cnmp_rank_unpack` (268),
`cnmp_host_mg_abort` (561), `cnmp_fp32_add` (2,542 cells, also the merge's
adder lane), `cnmp_fp_dequant` (4,926), `cnmp_fp32_mul` (5,485) and
`cnmp_rank_slots` (5,537), with worst hold slack +38 ps at BC. The other
units of the lists have not been laid out. Units over about 65,000 cells
with fixed sizes are left off the lists and timed only by `make synth`
(named in `syn/pnr.mk` and `doc/verification.rst`).

The gate-level checks run outside CI (`make gate`). The rank netlist of the
present tree leaves reset with every control output known, started from X
in Icarus (`make test-gate_rank_reset`, 3.8 min, 7.9 GB peak), and so did
the netlist of the second whole run. The
combinational cells are read as assignments built from the platform's own
models (`dv/gate/cnmp_gate_inline.py`), which cut the memory from about
14 GB. `gate_rank_smoke` (`rank_smoke` on the rank netlist in Verilator) has
not passed, and no host netlist exists for `gate_host_reset` and
`gate_sys_smoke`.

## Testing

The checks run from the repository root with Verilator 5.052, slang 11,
Yosys 0.69 (with `read_slang`) and SymbiYosys on PATH. `bash .ci/run`
installs the Python packages it needs (numpy, softfloatpy, ml-dtypes), runs

    make -k -j$(nproc) lint test elab formal mutants
    make coverage

and prints each target's count, the ten longest checks, the wall time of its
make and the summed count as its last line.

- `make lint` runs Verilator `-Wall` (waivers with their reasons in
  `rtl/lint/verilator.vlt`) and slang on each top, and lints the ASAP7 RAM
  tiling.
- `make test` builds every testbench once, with Verilator line and user
  coverage, and starts each test as soon as its binary exists, with builds and
  tests sharing one pool of `JOBS` jobs. A test passes when it exits 0 within
  `TEST_TIMEOUT` (600 s) and its log has a line starting `TEST PASSED` and no
  error. A test that stalls stops on its cycle watchdog. `make test-<name>`
  runs one test, and `TESTS_FILTER` selects tests by substring or pattern.
  The all-channel tests need their own build and run only by name.
- `make elab` reads each top into Yosys and fails on any latch,
  combinational loop, multiply driven net or undriven bit.
- `make formal` runs the SymbiYosys proofs in `dv/formal/`. Each proof says
  whether it is complete (k-induction) or bounded, and at which depth.
- `make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
  the committed tree, builds that copy's testbench and runs the row's test.
- `make coverage` merges the coverage data of the tests that passed and
  reports lines and branches of each top (floor 90%) and the hit count of
  every cover point of the test plan. Exclusions stand with their reasons in
  `dv/coverage/exclusions.tsv`, and points no test reaches stand with their
  reasons in `dv/coverage/cover_known.tsv`.
- Each target prints one PASS or FAIL line per check and closes with
  `N passed, N failed`. Known issues print KNOWN-FAIL or KNOWN-PASS and never
  fail the target.
- `make planted`, `make model`, `make synth`, `make pnr` and `make gate` run
  outside CI.

The last `.ci/run`, on a clean clone with an empty HOME, passed in 38 min
of wall time with 450 checks passed and none failed. Its make took 2,269 s
on 8 jobs (lint 6, test 173, elab 2, formal 14, mutants 30), with
`rank_full_rate` and `host_merge_det_park` known failures, and its
`make coverage` passed 225 checks (5 cover points on the known-issues list
unreached). A rank synthesis and three all-channel tests ran on the same
machine. The run used 11,495 CPU-seconds, so on two cores it would take at
least 96 minutes, which has not been measured. The longest checks were the
host elaboration (372 CPU-seconds) and the mutant copies of the channel
port and the rank (about 230 to 310 each).

## Known issues

Each line is a listed known issue. A test named here stays in the suite and
does not fail CI.

- `cnmp_rank_top` has not been shown to meet 533 MHz whole. The last whole
  run (`make synth-rank`) missed by 420.6 ps on 1,568 endpoints, all on the
  loop from the mailbox's FIFO counts through the decoder and the
  scheduler's pick back into the decoder in one cycle (whole runs at -868,
  -543.9 and -420.6 ps). The pick is now registered, which breaks that loop,
  and the mailbox and scheduler meet the clock alone, but the whole top has
  not been run on that tree (see Synthesis and layout).
- `cnmp_host_top` has not been synthesized whole. Four runs were made. Two
  stopped at the flow's memory check, and the third (3 h 38 min, 11.4 GB,
  432 modules mapped) and the fourth (with instance caching, 2 h 26 min,
  7.3 GB, 31 kept modules mapped) were stopped by hand in ABC mapping to
  free memory for the test run. No host netlist exists.
- The merge takes 3.931 chunks per cycle against its design point of 4
  (`host_merge_rate`). Lanes come away empty on banks taken by earlier
  lanes, reads held back for the write buffer, chunks whose address is
  still in the adder's first stages, and the writer's bank claim.
- The merge input unit meets the clock alone by only 6.9 ps, and its
  two-chunk port buffers take about 15.5 kbit of flops (81,871 cells against
  13,687 before). The unused header bits of the buffered chunks have not been
  pruned.
- `host_merge_det_park` fails: with the merge's port buffers, a ready term
  waits up to 5 cycles for its grant when counted from the port handshake of
  the term before it, against the test's bound of 4 (design review M7). A
  ready term can still wait up to seven cycles behind contexts of its tenant
  on the same busy rank.
- A deterministic bag has one term in flight, so one long bag runs at one
  term per grant, read and add round trip (26.1 cycles per index for a
  3,007-index bag over two ranks in `sys_det_long_spread`).
- The merge testbench cannot see which of two chunks handed over near an
  aborting event the merge handles first, which the specification leaves to
  the merge, so it accepts either outcome for a source handed over within
  64 cycles of the event.
- A repeat of a deterministic term's last chunk that arrives after the next
  grant to the same source is taken as the next term's chunk, because term
  acceptance does not check the term's sequence number. No port sends such a
  repeat, and the merge testbench repeats only earlier chunks.
- `rank_full_rate` (design review R6) misses the 70% bus target with one-
  and two-row BF16 bags of dim 128 and concurrent chunk reads, at 37.4% and
  37.2%. The host's eight chunk reads in flight per rank bound the rate
  before the accumulator banks.
- The splitter reaches 3.56 indices per cycle against its design point of 4
  in `host_splitter_rate`, mostly because of the test's interleave and rank
  slot quota and about 3% from its own bag-end and bag-start cycles.
- The all-channel tests (`sys_all_channels`, `sys_teardown_all`,
  `sys_det_formats_all`, `sys_det_rate_all`) passed by name on the build of
  an earlier tree, before the mailbox entry registers, the merge port
  buffers and the order unit's registered picks, and have not been run on
  the present tree. Their load does not reach the design points.
  `sys_det_teardown_all` is new, was not in that build and stands as a known
  failure until it has run.
- Five cover points of the test plan are not reached at the top level, each
  with its reason in `dv/coverage/cover_known.tsv`: `cp_axi_b_backpressure`
  (the host never lowers B ready while a write waits for its response),
  `cp_read_queues_both_full` (unreachable by reasoning, because a pick needs
  room in both queues, not proved), `cp_two_chunks_one_merge_chunk` and
  `cp_bag_ranks_24` (they need more than the one channel of the CI system
  build, and only the merge testbench, whose hits do not count for the top,
  reaches them), and `cp_cause_abort_logged` (by reasoning a rank's cause 13
  chunk always meets a merge slot already aborted). An uncorrectable error
  in a parameter burst has no cover point.
- The release order, DRAM scheduler, mailbox order, head flag and head entry
  proofs are bounded, at depths 10, 14, 6, 8 and 8. The release and DRAM
  cover tasks reach a second release and the row-hit cap inside those
  depths, but abc pdr and a k-induction with helper invariants did not
  converge. The scheduler checker's first-pick bound allows two turns of
  other tenants, because a tenant already chosen as next takes its turn
  before a newcomer. The rule that a queued packet's slot is never opened
  or freed in the cycle of its flags is asserted in the mailbox checker and
  in the head flag proof, which is bounded at depth 8.
- The descriptor fetch lets a second read of the offsets stream move the
  offsets frontier past a line that failed, so the index stream can read
  past the offsets that arrived in order. The extra reads stay inside the
  descriptor's index array and are dropped. This was found by reading the
  RTL and has not been run.
- The planted bug `ds_window` is not caught, by reasoning because the term
  it removes is redundant. `a_chunk_once` of the merge checker has no
  planted bug that reaches it.
- CI misses its aim of 30 minutes on 8 cores (38 minutes in the last run),
  and its 11,495 CPU-seconds leave little margin under two hours on two
  cores, which has not been measured.
- `make pnr` has laid out 7 of the units on its lists. `cnmp_rank_rd_step`
  stopped at pin placement at 40% utilization (2,455 pins for 2,016 sites)
  and is set to 25%, which has not been routed, and `cnmp_rank_addr_gen` and
  `cnmp_host_sp_sel` have more port bits than such a die has pin sites. Units
  over about 65,000 cells with fixed sizes are timed only by `make synth`.
- `gate_rank_smoke` has not passed (its build was stopped for lack of
  memory), and the host gate-level checks have no netlist.
