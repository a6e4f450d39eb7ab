# Centaury-NMP

Centaury-NMP is a near-memory embedding gather-and-reduce subsystem in
SystemVerilog, with two variants on one 533 MHz clock for ASAP7. The rank
engine (`cnmp_rank_top`) sits in a DDR5 RDIMM buffer chip, gathers embedding
rows over two 32-bit subchannels and reduces up to 32 bags in flight on 32
FP32 lanes. The host merge reducer (`cnmp_host_top`) splits each tenant's
embedding-bag call over 12 channels of two ranks and merges the partial sums
for 16 isolated tenants.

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
| `rtl/` | RTL and file lists (`common.f`, `ram_model.f`, `rank.f`, `host.f`, and the checkers in `chk.f`, `rank_chk.f`, `host_chk.f`) |
| `rtl/common/` | package, FP32 units, Hsiao SEC-DED, RAM wrappers, FIFOs, arbiters |
| `syn/` | ASAP7 flow configuration and constraints of each top, RAM tiling onto fakeram7 and fakeregfile macros, timing and layout checks, Yosys elaboration script |
| `dv/` | reference model, unit and top-level testbenches, protocol models, test inputs in `dv/tests/cases/` |
| `dv/formal/`, `dv/coverage/`, `dv/gate/` | SymbiYosys harnesses, coverage rules and lists, gate-level testbenches |
| `dv/mutants/`, `dv/planted/` | one-line mutants and planted checker bugs, applied to copies of the design |
| `doc/` | interface specification, architecture, unit notes, design review, verification plan |
| `include/` | register header for software |

## Features

Each feature runs in the tests named with it.

- FP32 add, multiply, one-rounding dequantization, FP16 and BF16 unpack and
  the correctly rounded MEAN division, bit-exact against softfloatpy vectors,
  and the Hsiao (39,32) code at every single and double error position
  (`fp_` tests).
- RAM wrappers with behavioral models and an ASAP7 tiling checked against
  them at every RAM size of both tops, FIFOs and arbiters (`lib_` tests).
- The rank engine with every unit on the main path: mailbox and decoder,
  deficit round robin scheduler, address generator, two FR-FCFS DRAM
  schedulers with full timing tracking and the window controller, read return
  with Hsiao correction and per-bag reorder, the 32-lane reduction and the
  result unit (`rank_` tests). They cover every format and op, 32 bags in
  flight, rows of 64 B to 1 KiB, empty and repeated bags, 16 tenants, ECC
  errors, out-of-range rows, aborts, resets under traffic, window close inside
  a 1 KiB row and every register.
- The host with descriptor fetch, registers and error log (checked against
  `include/cnmp_regs.h`), bag splitter, 12 channel ports with link start,
  timeouts and teardown, and the merge with its deterministic index-order
  chain, each with a unit testbench (`host_` tests).
- End to end from doorbell to completion entry with two rank engines on one
  channel, against the reference model: the example WSUM call of 1,024 BF16
  bags (`sys_example`), every op and format in both modes (`sys_formats`), the
  default-mode error bound (`sys_accuracy`), deterministic mode bit-exact
  (`sys_det_`), registers (`sys_reg_`), error isolation (`sys_err_`), resets,
  mid-row window closes, teardown and quotas (`sys_rst_`,
  `sys_window_mid_row`, `sys_teardown`, `sys_rank_quota`).
- Checks on the checks: planted bugs (`make planted`), 30 mutants
  (`make mutants`), SymbiYosys proofs with each property also a bound
  assertion (`make formal`), and line, branch and cover point coverage
  (`make coverage`).
- Murphi models of the host-to-rank protocol and the merge slot pipeline
  (`make model`, outside CI). The whole rank meets 533 MHz in `make synth-rank`,
  and its netlist is checked from X in Icarus and in `rank_smoke` in Verilator
  (`make test-gate_rank_reset`, `make test-gate_rank_smoke`, outside CI).

## Measured results

Each figure is one run of its make target on a fixed seed, on the present
tree unless its row says otherwise. The unit synthesis and layout figures are
in the verification plan.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Data bus busy, random BF16 256-byte rows over 16 tables, 200,000 cycles | 70% per subchannel | 92.94% and 92.23% | `make test-rank_bus_busy` |
| Data bus busy, 16 tenants of 256-row BF16 bags with every mailbox FIFO full, read latency 20, 200,000 cycles | 70% per subchannel | 74.63% and 75.10%, status polled every 3 cycles | `make test-rank_bus_busy_long` |
| Burst share error at weights 1:2:4:8, 193 windows of 65,536 cycles sliding by 1,024 | 3 points | 0.02 points | `make test-rank_fairness_sliding` |
| First burst of a newly active tenant, 15 backlogged | 1,500 cycles | 131 cycles at most | `make test-rank_first_burst` and its `_int4`, `_one_bank`, `_all_one_bank`, `_large_rows` variants |
| Close request to last command, 1 KiB rows, 60 closes | 48 cycles | 17 cycles, no bank open at release | `make test-rank_window_close` |
| Default-mode error over the bound (n+1)·2^-24·Σ\|w·x\|, worst element | at most 1 | 0.0065 | `make test-sys_accuracy` |
| Splitter indices per cycle, long bags over 24 ranks | 4 (design point) | 3.56 | `make test-host_splitter_rate` |
| Merge chunks per cycle, 16 tenants over 24 sources, 22,000 cycles | 4 (design point) | 3.931 | `make test-host_merge_rate` |
| Deterministic call at dim 128, merge alone, cycles per term | none | 3.74 | `make test-host_merge_det_rate` |
| Deterministic example call, one channel, cycles per index | none | 14.3 | `make test-sys_det_rate` |
| Deterministic 3,007-index bag over two ranks, cycles per index | none | 26.1 | `make test-sys_det_long_spread` |
| Rank top line and branch coverage | 90% each | 99.8% and 99.7% | `make coverage` |
| Host top line and branch coverage | 90% each | 99.4% and 98.8% | `make coverage` |
| Mutants killed or proved equivalent | 30, at most two waived | 29 killed, 1 waived (`df_beat_error`) | `make mutants` |
| Rank top whole, worst setup slack at 1,876 ps, slow corner | 0 ps or more | +94.5 ps, no failing endpoint, 1,247,339 cells, 34 macros | `make synth-rank` |
| Host top whole, worst setup slack at 1,876 ps, slow corner | 0 ps or more | -5,506.0 ps, 78,115 endpoints failing, 4,291,486 cells, 210 macros, bottom-up | `make synth-host` |
| Units laid out through detailed route, both corners, no external hold budget at the ports | every unit of `syn/pnr.mk` | 12 of 22 pass, worst hold slack +10.8 ps (BC), the other 10 not laid out | `make pnr` |
| Rank netlist from X, control outputs known after reset | every cycle | pass | `make test-gate_rank_reset` |
| Rank netlist, `rank_smoke` in Verilator | pass | pass, and on Verilator seeds 1 to 40 | `make test-gate_rank_smoke` |
| CI on 8 cores, clean clone, empty HOME, wall time | 30 min | 29 min (make 1,731 s), 486 checks passed and 0 failed, 10,028 CPU-seconds | `bash .ci/run` |

## Testing

The checks run from the repository root with Verilator 5.052, slang 11,
Yosys 0.69 (with `read_slang`) and SymbiYosys on PATH. `bash .ci/run` runs

    jobs=$(nproc)
    make --no-print-directory -k -j"$jobs" lint test elab formal
    make --no-print-directory -k -j"$jobs" mutants
    make --no-print-directory coverage

It installs numpy, softfloatpy, ml-dtypes and Debian's ccache where they are
missing, and prints each target's count, the ten longest checks, the summed
CPU-seconds and the summed count as its last line. It also checks that
bitwuzla is on PATH, because four proofs run on it. The testbenches are
compiled file by file through ccache, the RTL at -O1 and the files that hold
only initial blocks (test programs and models) at -O0. The mutants run after
the testbenches of `make test` are built, and a mutant copy recompiles only
the generated files that its fault changes, or the whole copy at -O0 when the
fault changes a generated header.

- `make lint` runs Verilator `-Wall` (waivers with reasons in `rtl/lint/verilator.vlt`) and slang on each top.
- `make test` runs every test on `JOBS` jobs, `make test-<name>` one test, and `TESTS_FILTER` a pattern. A test passes when it exits 0 within `TEST_TIMEOUT` (600 s) with a `TEST PASSED` line and no error. The all-channel tests need their own build and run only by name.
- `make elab` fails on any latch, combinational loop, multiply driven net or undriven bit that Yosys finds in either top.
- `make formal`, `make mutants` and `make coverage` run the proofs, the mutant table and the coverage check of the verification plan.
- Every target prints PASS or FAIL per check and closes with `N passed, N failed`. Known issues print KNOWN-FAIL or KNOWN-PASS and do not fail the target.
- `make planted`, `make model`, `make synth`, `make pnr` and `make gate` run outside CI.

## Known issues

Each test named here stays in the suite and does not fail CI.

- `cnmp_host_top` misses 533 MHz whole by 5,506.0 ps on 78,115 endpoints (`make synth-host`). Most paths end on nets that reach all 256 merge slots through module ports only, which nothing buffers before placement. The splitter (-1,328.4 ps) and the descriptor fetch (-769.7 ps) also fail inside themselves. The groups are in the verification plan.
- `gate_host_reset` and `gate_sys_smoke` have not run. The host netlist has 4.3 million cells, and the Icarus reset check would need about 30 GB.
- `make pnr` has laid out 12 of the 22 units of its lists, all passing. The other 10 were not run to the end, because each unit took 30 minutes to 3 hours on two cores beside the other runs. `cnmp_host_mg_cpl` had reached 8.5 GB a tenth of the way into detailed route, `cnmp_rank_dram_sched` was in global route, and eight were not started. The verification plan lists them.
- `rank_sched_first_pick_drop_marker` waits 11,134 cycles for a newcomer's next row against the first-burst target of 1,500, because the scheduler gives back the charge of a dropped pick only to a tenant that offers no row, and an abort marker loaded in the pick cycle counts as one.
- `rank_pick_rate` gives 0.889 rows per cycle on its row-hit load against 0.941 with a pick in every cycle, and the cause of the gap has not been measured.
- `rank_full_rate` reaches 37.03% and 37.49% bus use against 70% on one- and two-row bags, because the host's eight chunk reads in flight per rank bound the rate.
- `rank_reduce_skew` takes 0.642 bursts per cycle against the 0.70 offered, for BF16 at `dim` 32 and FP32 at `dim` 16, and the same at one burst per cycle offered. Its 32 bags of 32 one-word rows run each slot one row behind the one before, which puts every accumulator read of a round on one bank, so the write-backs to that bank wait for the cycles it is not read.
- The merge takes 3.931 chunks per cycle against 4, because lanes come away empty on banks that are taken, held for the write buffer or claimed by the writer.
- The splitter takes 3.56 indices per cycle against 4, mostly from the test's interleave and rank slot quota and about 3% from its bag start and end cycles.
- A long deterministic bag runs at 26.1 cycles per index (`sys_det_long_spread`), because it has one term in flight at a time.
- The all-channel tests (`sys_all_channels`, `sys_all_channels_rate`, `sys_teardown_all`, `sys_det_formats_all`, `sys_det_teardown_all`, `sys_det_rate_all`) need their own build and have not run on the present RTL. `sys_det_rate_all` needs about 75 minutes alone. `sys_all_channels_rate` has not shown which splitter wait holds 96-index bags to 39 cycles each against the 26 that its bag start and end cycles allow, and its credit-wait figure reads from two counters that are never cleared.
- Five cover points are unreached at the top level (`cp_axi_b_backpressure`, `cp_read_queues_both_full`, `cp_two_chunks_one_merge_chunk`, `cp_bag_ranks_24`, `cp_cause_abort_logged`), each with its reason in `dv/coverage/cover_known.tsv`.
- The release order, DRAM scheduler, mailbox order, head flag and head entry proofs are bounded at depths 10, 14, 6, 8 and 8, because neither abc pdr nor k-induction converged on them.
- The waived mutant `df_beat_error` is equivalent at the descriptor fetch ports by reasoning only, because an equivalence check over matched registers does not hold the needed invariant.
- The merge testbench accepts either outcome for a source handed over within 64 cycles of an aborting event, and `host_merge_teardown` allows up to three stale drops of a tenant's last chunks per port, because it cannot see which the merge handles first.
- The merge checks only the low 4 bits of a deterministic term's number, so a repeated chunk from exactly 16 terms back at the same source would be taken. No port sends such a repeat.
- The planted bug `ds_window` is not caught, because by reasoning the term it removes is redundant, and `a_chunk_once` has no planted bug that reaches it. `make planted` has not run on the present tree.
- CI takes 10,028 CPU-seconds (5,591 in the checks' own processes) against the 5,400 that fit a two-core machine's 120 minutes, mostly in testbench builds, the system tests, the host elaboration and the `mg_sum_operand` mutant, which rebuilds the merge at -O0, so the two-core wall time has not been measured. On a machine loaded past its cores, `sys_long_bag`, `sys_det_rate`, `sys_det_long_spread` and `sys_err_gen_wrap` (120 to 250 CPU-seconds each) can pass their 600 s wall-clock limits, and `cp_generation_wrap` then goes unreached.
- In Verilator RTL runs a flop behind `cnmp_rst_sync` keeps its random value until the first clock edge in about a quarter of random starts, because the synchronizer output can start low and never fall. Only what is sampled at that edge is affected, and the `rank_smoke` binary run by hand on Verilator seeds 1 to 1,000 passed every time.
