`verilator_config

// the synchronized reset drives asynchronous resets and is also sampled by the
// assertion macros in disable iff, which the linter counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/common/vn_rst_sync.sv"

// the package serves both builds and the testbench, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
