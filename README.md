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
  and decoder, deficit round robin scheduler, address generator, two FR-FCFS
  DRAM schedulers with full timing tracking and the window controller, read
  return with Hsiao correction, the 32-lane reduction datapath and the result
  unit. The rank tests that pass are listed below.
- Host (`cnmp_host_top`) with descriptor fetch, registers, bag splitter, 12
  channel ports and merge, clean in lint and elaboration. The splitter,
  descriptor fetch and register unit tests pass (`host_splitter_`,
  `host_desc_fetch_` and `host_regs_` tests), and the channel port passes five
  of its eight unit tests. No system test passes yet.
- Reference model with golden vectors from NumPy, softfloatpy and ml-dtypes
  (`model_` tests), used as the only source of expected values.
- Murphi models of the host-to-rank protocol and of the merge slot pipeline
  (`make model`, results in `doc/protocol_model.rst`).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Data bus busy, random BF16 256-byte rows over 16 tables, 200,000 cycles | 70% per subchannel | 82.4% and 82.8% | `make test-rank_bus_busy` |
| Burst share error at weights 1:2:4:8, every 65,536-cycle window | 3 points | 0.01 points | `make test-rank_fairness` |
| First burst of a newly active tenant, 15 backlogged, INT4 | 1,500 cycles | 941 cycles | `make test-rank_first_burst_int4` |
| Close request to last command, default timing | 48 cycles | 17 cycles (unit test) | `make test-rank_dram_sched_window` |
| Splitter indices per cycle, long bags over 24 ranks | 4 (design point) | 3.56 | `make test-host_splitter_rate` |

The figures were read from single runs of these targets on fixed seeds.
Layout (`make pnr`), synthesis of the full design, coverage, formal and
mutation runs have not been done.

## Testing

The checks run from the repository root with Verilator 5.052, slang 11 and
Yosys 0.69 (with `read_slang`) on PATH:

    make -k lint test elab

- `make lint` runs Verilator `-Wall` (waivers with their reasons in
  `rtl/lint/verilator.vlt`) and slang on each top in `TOPS` (default
  `cnmp_rank_top cnmp_host_top`), and lints the ASAP7 RAM tiling at every RAM
  size of the design.
- `make test` builds every test binary, then runs each test with a time limit
  (`TEST_TIMEOUT`, 600 s). A test passes when its command exits 0 and its log
  `build/results/<test>.log` has a line starting `TEST PASSED` and no error.
  `make test-<name>` runs one test, and `make test TESTS_FILTER=lib_` runs the
  tests whose name contains `lib_`.
- `make elab` reads each top into Yosys with the behavioral RAMs and fails on
  any latch, combinational loop, multiply driven net or undriven bit.
- Each target prints one PASS or FAIL line per check and closes with
  `N passed, N failed`. Tests on the known-issues list print KNOWN-FAIL or
  KNOWN-PASS and never fail the target.
- `bash .ci/run` installs the Python packages it needs (numpy, softfloatpy,
  ml-dtypes), runs the three targets and prints the summed count as its last
  line.
- `make model` runs the Murphi protocol models (Debian package `rumur`). It
  is not part of CI.

## Known issues

Each line is a listed known issue; its test stays in the suite and does not
fail CI.

- `rank_abort`, `rank_empty_bags`, `rank_formats`, `rank_page_cross`,
  `rank_row_sizes`, `rank_tenants16`, `rank_window` and
  `rank_first_burst_one_bank` stop on the cycle watchdog: a slot never
  completes or is never freed (aborted slots, end-only bags, some row sizes).
- `rank_random_2`, `rank_random_3` and `rank_random_4` see wrong chunk data on
  a weighted deterministic bag.
- `rank_reset` fires the result checker's slot-free assertion under reset.
- `sys_smoke`, `sys_example`, `sys_formats` and `sys_empty_repeat`: the system
  testbench stalls in the reference model's prediction of the first
  descriptor, so no system test reaches its checks.
- Deterministic mode is not built in the host (order trace and term grants),
  so a deterministic bag ends by its timeout.
- `host_chan_abort`, `host_chan_timeout` and `host_chan_teardown` stop with
  fenced rank slots that the rank never frees: an aborted slot whose bag end
  mark has already left the rank decoder gets no abort end marker.
- Host timeouts, abort fences and teardown in the channel port, and the
  completion feedback that limits a tenant to two descriptors in progress, are
  incomplete.
- The scheduler reserves one read queue entry for every other backlogged
  tenant, not only for those holding none, and does not check a
  deterministic row's term place.
- The Murphi message model has passed only at one tenant with rank and host
  resets. The teardown run at the reduced size has not finished, so `make
  model` has not been seen to pass.
- CI misses its ten-minute aim. A full `.ci/run` on a clean clone took 48
  minutes on this machine with other jobs running, most of it in the rank and
  system testbench builds and the host elaboration.
- The test plan's cover points, coverage, formal, mutation, synthesis and
  layout runs are not done.
