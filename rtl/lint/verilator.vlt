`verilator_config

// The package holds constants for both tops, and each top uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cnmp_pkg.sv"

// The register map package also lists the rank registers and the doorbell page for the
// register header test, and the host RTL decodes neither.
lint_off -rule UNUSEDPARAM -file "*rtl/host/cnmp_host_regs_pkg.sv"

// Bound checkers sample rst_n in disable iff, which Verilator counts as a synchronous use
// of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The synchronizer chain shifts the release from flop to flop and its last flop drives the
// asynchronous resets, which Verilator reports as mixed use.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cnmp_rst_sync.sv"
