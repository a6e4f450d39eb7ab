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
- Checks on the checks: `make planted` (24 deliberate one-line bugs, 23
  caught), `make mutants` (all 30 one-line mutants run in CI, 29 killed and
  1 waived as equivalent by reasoning), `make formal` (SymbiYosys proofs of
  the scheduler, mailbox order, head flags and head entries, release order,
  DRAM scheduler, merge slots and channel port credits, each property also a concurrent assertion in a bound
  checker) and `make coverage` (line, branch and cover point coverage of
  both tops from the runs of `make test`).
- Murphi models of the host-to-rank protocol and of the merge slot pipeline
  (`make model`, outside CI).

## Measured results

The figures were read from single runs of these targets on fixed seeds, in
the last complete `.ci/run` where the target is part of `make test`. 

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Data bus busy, random BF16 256-byte rows over 16 tables, 200,000 cycles | 70% per subchannel | 81.4% and 81.6% | `make test-rank_bus_busy` |
| Burst share error at weights 1:2:4:8, 193 windows of 65,536 cycles sliding in steps of 1,024 | 3 points | 0.02 points | `make test-rank_fairness_sliding` |
| First burst of a newly active tenant, 15 backlogged (BF16, INT4, one bank, all on one bank, 1 KiB rows) | 1,500 cycles | 121 cycles at most | `make test-rank_first_burst` and its `_int4`, `_one_bank`, `_all_one_bank`, `_large_rows` variants |
| Close request to last command at the rank top, 1 KiB rows, 60 closes | 48 cycles | 17 cycles, no bank open at release | `make test-rank_window_close` |
| Default-mode error over the bound (n+1)·2^-24·Σ\|w·x\|, worst element | at most 1 | 0.006 | `make test-sys_accuracy` |
| Splitter indices per cycle, long bags over 24 ranks | 4 (design point) | 3.56 | `make test-host_splitter_rate` |
| Merge chunks per cycle, 16 tenants, bags of 8 to 64 indices over 24 sources, every port offering each cycle, 22,000 cycles | 4 (design point) | 3.93 | `make test-host_merge_rate` |
| One tenant's deterministic call at dim 128, merge alone, cycles per term | none | 3.62 | `make test-host_merge_det_rate` |
| Deterministic example call (1,024 bags of 1 to 16 indices), one channel, cycles per index | none | 14.1 | `make test-sys_det_rate` |
| Deterministic 3,007-index bag over two ranks, cycles per index | none | 25.1 | `make test-sys_det_long_spread` |
| All 12 channels, 16 tenants, every format and op: indices and chunks per cycle over 32,400 cycles | 4 and 4 (design points) | 0.72 and 1.42, at a load that does not reach the design points | `make TEST_TIMEOUT=3600 test-sys_all_channels` |
| Rank top line and branch coverage | 90% each | 99.8% and 99.7% | `make coverage` |
| Host top line and branch coverage | 90% each | 99.4% and 98.8% | `make coverage` |
| Rank top whole, worst setup slack at 1,876 ps, slow corner | 0 ps or more | -868 ps, 8,310 endpoints failing | `make synth-rank` |

Line coverage counts the lines that hold a Verilator coverage point, and
branch coverage counts the arms of every `if`, `case` and conditional
operator, as `doc/verification.rst` defines them.

## Synthesis and layout

`make synth` synthesizes each top with the OpenROAD flow's Yosys script for
ASAP7 (slang front end, RAMs on the fakeram7 and fakeregfile macros) and times
it with OpenSTA at 1,876 ps at the slow corner, with input and output delays
of 20% of the period on every port. Each run writes `synth_summary.txt` with
the cell count, area, worst setup slack and the ten worst paths under
`build/synth/reports/asap7/<design>/base/`. `SYNTH_RANK_UNITS` and
`SYNTH_HOST_UNITS` run named modules alone, for example
`make synth-rank_acc SYNTH_RANK_UNITS=cnmp_rank_acc`.

The tops are synthesized hierarchically (`SYNTH_HIERARCHICAL = 1`, keeping
every module above 1,000 NAND2 equivalents), because the flat run maps a top
in one ABC call that did not finish in 40 minutes on the reduction datapath
alone. The slang front end gives every instance a module of its own, so the
32 lanes are still mapped in 32 ABC calls, but each call is small. The speed
script of ABC is used.

| Top | Cells | Cell area (µm²) | Macros | Worst setup slack | Failing endpoints | Run |
| --- | --- | --- | --- | --- | --- | --- |
| `cnmp_rank_top` | 1,238,293 | 157,964 | 34 | -868 ps | 8,310 | 3 h 24 min, 6,083 CPU-seconds, 3.3 GB peak, on a loaded machine |
| `cnmp_host_top` | not finished | | | | | see below |

The failing endpoints of that run fell in three groups, read from its
netlist with OpenSTA:

- The mailbox, decoder and scheduler (2,100 endpoints, worst -868 ps). The
  paths started at the mailbox head entry, ran through the decoder's
  candidate logic into the scheduler's pick and came back into the decoder's
  term place ring, slot flags and FIFO pointers in the same cycle, over 55
  to 58 logic levels.
- The reduction's slot table and step unit (3,400 endpoints, worst -504 ps).
  A slot lookup of the step unit fed the slot table's update and came back
  into the step unit in one cycle.
- The reduction lanes (2,800 endpoints, worst -397 ps). A format and mode
  bit of the step register drove 225 loads through one inverter before each
  lane's multiplier.

The RTL has since been changed for all three, and each change was timed on
an uncommitted wrapper of the units involved with the same flow and
constraints:

- The scheduler now picks from head flags held in flops, which the decoder
  computes a cycle ahead from the next state of the slot table and the term
  rings, so a pick adds no cycle. On a wrapper of the mailbox, scheduler and
  slot table the old loop is down to -130 ps, but a new path from the
  mailbox's packet accept through the FIFO pointers and a 128-entry lookup
  into the new flags fails by 757 ps (44 levels), and the mailbox alone now
  fails by 720 ps where it met the clock before. This group still fails.
- The step unit keeps the slot row of the burst in hand in its own register
  and the slot table takes the updated row a cycle later, with a bypass for
  a burst of the same slot. On a copy of the reduction with two lanes the
  worst slack went from -673.6 ps to +288.8 ps.
- Every lane takes registered copies of the step's control fields and a
  registered pipeline enable. Synthesis merged the 32 copies back into one
  flop until the lane module was given `keep_hierarchy`, and that version
  has not been synthesized.

A whole run of the changed tree, before the lane module kept its
hierarchy, was started on a copy and was still in ABC mapping when this
README was written, so no whole-top figure exists yet for the changed RTL.

The first host run stopped at the flow's memory check after 76 minutes,
because the merge slot table, the merge write FIFO and the 16 reciprocal
tables of the MEAN division were read as memories of over 4,096 bits. The
slot table and the FIFO are now packed arrays, which synthesis maps to flops.
A second run then stopped at the same check on the reciprocal tables alone,
because synthesis turns a multiplexer of constants into a ROM of 7,936 bits.
The host configuration now allows memories of up to 8,192 bits, so the ROMs
map to logic. A unit run of the merge writer with this setting passed the
check. The third host run, on that tree, passed the memory check and spent
3 h 38 min in synthesis before it was stopped by hand in ABC mapping, at
11.4 GB of memory, to free the machine for the test run. It had mapped 432
modules. The slang front end gives every instance its own module, so each of
the 24 rank slot units of the channel ports is mapped on its own, at about
five minutes each on a machine shared with other builds. No whole host
netlist exists yet.

Unit runs from earlier trees (every one meets the clock alone) are listed in
`doc/verification.rst`. `make pnr` lays out the units listed in `syn/pnr.mk`
one at a time through detailed route and checks routing, router DRC and
setup and hold slack at the WC and BC corners. Five units have been laid out
and pass: `cnmp_rank_window` (159 cells), `cnmp_fp32_add` (2,542 cells, also
the merge's adder lane), `cnmp_fp_dequant` (4,926), `cnmp_fp32_mul` (5,485)
and `cnmp_rank_slots` (5,537), with worst hold slack +38 ps at BC. Their
figures are in `doc/verification.rst`. The other units of the two lists have
not been laid out.

The gate-level checks (`make gate`: each netlist from X in Icarus, and
`rank_smoke` and `sys_smoke` on the netlists) have not passed. The Verilator
builds read a copy of the netlist in which modules with identical bodies are
merged (`dv/gate/cnmp_gate_share.py`, 1,238,293 rank cells written as
681,412) and built as hierarchical blocks, with flop models that Verilator
can carry. Both rank checks were started on the rank netlist and killed by
the kernel for lack of memory while the host synthesis held 11.4 GB. The
Icarus check needs about 14 GB for the whole rank, measured per cell on one
module. No host netlist exists.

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

The last `.ci/run`, on a clean clone with an empty HOME, passed in 58 min
of wall time. Its make took 3,478 s on 8 jobs (lint 6, test 172, elab 2,
formal 13, mutants 30 passed, none failed, with `rank_full_rate` a known
fail), and its `make coverage` passed 169 checks with none failed (57 cover
points of the known-issues list were reached and 2 were not). A whole rank
synthesis ran on the same machine. The longest checks were the host
elaboration (531 CPU-seconds) and the mutant copies of the channel port and
the rank (about 290 to 370 each).

## Known issues

Each line is a listed known issue. A test named here stays in the suite and
does not fail CI.

- `cnmp_rank_top` missed 533 MHz when synthesized whole, by 868 ps on its
  worst path and on 8,310 endpoints (`make synth-rank`). The three groups of
  failing paths have been changed in the RTL (see Synthesis and layout), and
  each change was timed only on a part of the design. The mailbox group still fails on its wrapper by 757 ps, and a whole run of the changed tree had not finished.
- `cnmp_host_top` has not been synthesized whole. Two runs stopped at the
  flow's memory check, and a third was stopped by hand in ABC mapping after
  3 h 38 min at 11.4 GB, with 432 modules mapped, to free the machine's
  memory for the test run (see Synthesis and layout).
- The side-by-side order unit of the merge (eight bag contexts of each of 16
  tenants) has not been synthesized or timed alone, and `sys_det_rate_all`
  (one tenant's deterministic call over 24 ranks) has not been run on it.
  A ready term can wait up to seven cycles for its context's offer (design
  review M7). A single 3,007-index bag gains nothing from it (25.08 cycles
  per index in `sys_det_long_spread` on the branch, against 24.2 before).
- The merge takes 3.93 chunks per cycle against its design point of 4
  (`host_merge_rate`), after a second attempt. Lanes come away empty on
  banks taken by earlier lanes, reads held back for the write buffer,
  chunks whose address is still in the adder's first stages, and the
  writer's bank claim.
- The merge input unit with the new lane pick misses 533 MHz alone by 254 ps
  on 12 endpoints (`make synth-host_mg_in SYNTH_HOST_UNITS=cnmp_host_mg_in`),
  on paths from the writer's read address and the ports' chunks to the
  chunk ready outputs, 29 logic levels between the input and output delays.
- The rank mailbox alone misses 533 MHz by 720 ps since its head flags were
  registered (a wrapper of the unit, see Synthesis and layout).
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
- The all-channel figures come from `sys_all_channels`, whose load does not
  reach the design points. `sys_det_formats_all` and `sys_det_rate_all` have
  not been run on the all-channel build since they were last changed. Two
  tries to run them were killed by the kernel for lack of memory.
- Two cover points of the test plan are reached by no test, each with its reason in `dv/coverage/cover_known.tsv`: `cp_axi_b_backpressure` (the host never lowers B ready while a write waits for its response) and `cp_read_queues_both_full` (unreachable by reasoning, because a pick needs room in both queues, not proved). `cp_abort_slot_chunk_read_issued` is worded too narrowly to count the case `rank_abort` makes. The points that the new tests reach stand in the same file until a whole `make coverage` has counted them, and the plan entries for a term count of zero with its slot open and an abort against a bag's last chunk have no cover point yet.
- The release order proof and the DRAM scheduler proof are bounded, at
  depths 10 and 14 (`formal-rank_rr_release_order-bounded10`,
  `formal-rank_dram_sched_rules-bounded14`). Their cover tasks reach a
  second release and the row-hit cap inside those depths, but abc pdr and a
  k-induction with helper invariants did not converge. The scheduler
  checker's first-pick bound allows two turns of other tenants, because a
  tenant already chosen as next takes its turn before a newcomer.
- The waived mutant `mb_pick_row` is equivalent at the rank ports by
  reasoning only. An eqy run on the earlier decoder was stopped after 4
  minutes without a verdict, and none was run on the present one.
- The descriptor fetch lets a second read of the offsets stream move the
  offsets frontier past a line that failed, so the index stream can read
  past the offsets that arrived in order. The extra reads stay inside the
  descriptor's index array and are dropped. This was found by reading the
  RTL and has not been run.
- The planted bug `ds_window` is not caught, by reasoning because the term
  it removes is redundant. `a_chunk_once` of the merge checker has no
  planted bug that reaches it.
- CI misses its aim of 30 minutes on 8 cores. The last run's make took 3,478 s on 8 jobs, with a rank synthesis and other builds on the same machine. Coverage-instrumented
  builds of the system and rank testbenches and the mutant copies are the
  longest steps, and the whole run has not been timed on two cores.
- `make pnr` has laid out 5 of the units on its list. The accumulator, read
  return, channel port, host registers, descriptor fetch ring state and the
  result fold are over 65,000 cells with fixed sizes and are timed only by
  `make synth`. No gate-level check has passed: the rank checks were killed
  for lack of memory, and no host netlist exists.
