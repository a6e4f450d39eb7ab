RAM wrappers, FIFOs and arbiters
================================

Both tops build their storage, queues and arbitration from the modules below.
They take plain parameters and import no package, and those that hold control
state reset on ``rst_n``.

RAM wrappers
------------

Every RAM is an instance of ``cnmp_ram_1rw`` or ``cnmp_ram_1r1w``. The
behavioral model in ``rtl/common/ram_model/`` is used for simulation, lint and
elaboration, and the ASAP7 version of the same name and ports in
``syn/asap7/ram/`` for synthesis. Contents are never reset.

============= === ================= ============================================================
Port          Dir Width             Meaning
============= === ================= ============================================================
``clk``       in  1                 clock
``in_en``     in  1                 access this cycle (``1rw``)
``in_we``     in  1                 the access is a write (``1rw``), write this cycle (``1r1w``)
``in_addr``   in  ``$clog2(DEPTH)`` word address (``1rw``)
``in_re``     in  1                 read this cycle (``1r1w``)
``in_raddr``  in  ``$clog2(DEPTH)`` read address (``1r1w``)
``in_waddr``  in  ``$clog2(DEPTH)`` write address (``1r1w``)
``in_wdata``  in  ``WIDTH``         write data
``out_rdata`` out ``WIDTH``         read data, valid the cycle after a read, held until the next
============= === ================= ============================================================

A ``1r1w`` read of the address written in the same cycle returns the old word.
``DEPTH`` must be at least 2, and an address at or above ``DEPTH`` is an error
that the bound checker reports.

ASAP7 mapping
~~~~~~~~~~~~~

An array of 4,096 bits or less stays in flops, because the flow refuses a
larger memory (``SYNTH_MEMORY_MAX_BITS``, raised to 8,192 for the host so that
the reciprocal tables of the MEAN division map to logic). A larger array is
tiled onto the macro that needs the fewest tiles and, among those, leaves the
fewest bits unused. Depth tiles are selected by the upper address bits,
registered for the cycle after the read. The macro models drive undefined data
after a cycle without a read, so the wrapper keeps the last read word in a
``WIDTH``-bit register and returns it until the next read. The register-file
macros are written with the mask at all ones.

=================================== ==== ============= =============================================
RAM (instances)                     Type Depth x width Macros
=================================== ==== ============= =============================================
Host merge slot bank (16)           1rw  256 x 512     2 x ``fakeram7_256x256``
Rank accumulator half bank (8)      1rw  256 x 512     2 x ``fakeram7_256x256``
Rank return buffer                  1r1w 128 x 512     8 x ``fakeregfile_128x64``
Rank mailbox                        1r1w 128 x 640     10 x ``fakeregfile_128x64``
Host order trace                    1r1w 2048 x 80     32 x ``fakeregfile_128x64`` (16 deep, 2 wide)
Host prefetch bank (2)              1r1w 256 x 512     16 x ``fakeregfile_128x64`` (2 deep, 8 wide)
Channel port chunk buffer (12)      1r1w 16 x 573      9 x ``fakeregfile_64x64``
Descriptor fetch next slot          1r1w 16 x 362      6 x ``fakeregfile_64x64``
=================================== ==== ============= =============================================

``syn/asap7/ram.f`` lists the wrapper sources, ``syn/asap7/ram_models.f`` the
macro models, and ``syn/asap7/ram/macros.mk`` the macros with their LEF and
Liberty files.

FIFOs
-----

``cnmp_fifo_flop`` and ``cnmp_fifo_ram`` have the same ports and behave the
same at them. Both are show-ahead, so ``out_data`` is the oldest entry while
``out_valid`` is asserted. ``in_ready`` is asserted exactly when fewer than
``DEPTH`` entries are held, and ``out_valid`` when at least one is. A push and
a pop can happen in the same cycle except when the FIFO is full, where the
push waits one cycle.

============================ ======= =================== ==============================================
Port                         Dir     Width               Meaning
============================ ======= =================== ==============================================
``clk``, ``rst_n``           in      1                   clock and asynchronous reset
``in_valid``, ``in_ready``   in, out 1                   push handshake
``in_data``                  in      ``WIDTH``           pushed entry
``out_valid``, ``out_ready`` out, in 1                   pop handshake
``out_data``                 out     ``WIDTH``           oldest entry
``out_count``                out     ``$clog2(DEPTH+1)`` entries held, including a push or pop of the
                                                          last cycle
============================ ======= =================== ==============================================

``cnmp_fifo_flop`` keeps its entries in flops and accepts any ``DEPTH`` from 1.
``cnmp_fifo_ram`` keeps them in a ``cnmp_ram_1r1w`` of ``DEPTH`` words (2 or
more) behind a two-entry output buffer. A push bypasses the RAM when it holds
nothing older and the buffer has room, and a read is issued whenever the RAM
holds an entry and the buffer can take the word a cycle later, so the FIFO
moves one entry per cycle in steady state.

Arbiters
--------

``cnmp_arb_rr #(N)`` and ``cnmp_arb_wrr #(N, WEIGHT_W)`` share their ports.

================== === ==================== ==========================================================
Port               Dir Width                Meaning
================== === ==================== ==========================================================
``clk``, ``rst_n`` in  1                    clock and asynchronous reset
``in_req``         in  ``N``                requests
``in_weight``      in  ``N`` x ``WEIGHT_W`` grants per turn, weighted arbiter only
``in_advance``     in  1                    the current grant is used this cycle
``out_grant``      out ``N``                one-hot grant, combinational from ``in_req`` and the state
``out_grant_idx``  out ``$clog2(N)``        index of the grant
``out_valid``      out 1                    some request is granted
================== === ==================== ==========================================================

A grant is given whenever a request is present, and the state moves only when
``in_advance`` is asserted with ``out_valid``. The round-robin arbiter grants
the first requester after the last used grant. The weighted arbiter gives each
requester a turn of up to its weight in used grants while it keeps requesting,
and the next turn goes to the first requester after the holder. A weight of
zero is served as one.

``cnmp_prio_enc #(N)`` returns the index of the lowest set bit of ``in_req``
with ``out_valid``, as a balanced tree of ``$clog2(N)`` 2:1 levels.
``cnmp_rst_sync`` (``clk``, ``in_rst_n``, ``out_rst_n``) asserts its output
asynchronously and releases it two clock edges after ``in_rst_n`` is released.

Checkers and tests
------------------

``rtl/common/chk/cnmp_common_bind.sv`` binds these checkers into every
instance, and ``rtl/chk.f`` compiles them into every simulation.

===================== ==============================================================================
Checker               Properties
===================== ==============================================================================
``cnmp_fifo_chk``     no push when full, no pop when empty, count steps by push minus pop, ready
                       unless full, valid unless empty, ``out_data`` stable while not taken
``cnmp_fifo_ram_chk`` reads only from a non-empty RAM, room for every landing word, count equal to
                       RAM, in-flight and buffer entries
``cnmp_arb_chk``      grant one-hot and requested, valid exactly when a request is present, index
                       matching the grant, a held request waiting at most ``N-1`` used grants (round
                       robin) or ``(N-1)(2^WEIGHT_W-1)`` (weighted)
``cnmp_ram_chk``      addresses in range and known on every access
===================== ==============================================================================

The tests in ``dv/unit/lib`` run from random initial state, the RAM test on
seed 1 and the others on seeds 1 and 7.

================ ===================================================================================
Test             Stimulus and check
================ ===================================================================================
``lib_fifo``     both FIFOs at depths 1 to 64 against a reference queue, with bursts, stalls, full
                  and empty, and resets under traffic
``lib_arb``      both arbiters at 1 to 16 requesters against a reference model, weights changing
                  during turns and including zero, resets under traffic
``lib_prio_enc`` exhaustive for widths 1 to 13, random sparse values at 16, 24, 32, 33, 48 and 64
``lib_ram``      the behavioral RAMs against the ASAP7 tiling with the macro models, on every size
                  of the two tops and on flop-mapped and ragged sizes. Every row is written and read
                  at least four times, the two-port wrapper also reads each row in its write cycle,
                  and the two read-data traces must match
================ ===================================================================================

The macro models of ``fakeram7_256x32``, ``fakeram7_2048x39``,
``fakeram7_128x64``, ``fakeram_256x128`` and ``fakeregfile_32x46`` are not
exercised, because no size of the design or the test picks them.
