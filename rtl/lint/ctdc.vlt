`verilator_config

// The assertion macros disable every property while rst_ni is low, which makes the synchronized
// reset look like a mixed synchronous and asynchronous net to Verilator. The flops themselves only
// use it asynchronously.
lint_off -rule SYNCASYNCNET

// ctdc_pkg holds widths and constants for both builds and for the testbench, so a unit or a build
// leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/ctdc_pkg.sv"

// The trigger engine package likewise serves both builds and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/ctdc_trig_pkg.sv"

// The acquisition controller's package likewise serves both builds and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/ctdc_acq_pkg.sv"

// The decimator's package likewise serves both builds, the controller and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/ctdc_dec_pkg.sv"
