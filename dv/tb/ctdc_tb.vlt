`verilator_config
// Testbench arithmetic mixes longint cycle numbers, int indices and package constants, and the
// implicit widening is the intended behaviour.
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"
// Channel and slot indices are int loop variables of which only the low bits are used, and
// observation variables are read by tests through hierarchical names.
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
// Model state in testbench processes is updated at once so that later steps of the same edge see it.
lint_off -rule BLKSEQ -file "*dv/*"
// Testbench monitors sample the reset both asynchronously and at clock edges.
lint_off -rule SYNCASYNCNET -file "*dv/*"
// Reset is released at random times inside a cycle.
lint_off -rule ZERODLY -file "*dv/tests/*"
// Counters and settings with declaration values are then updated by processes.
lint_off -rule PROCASSINIT -file "*dv/*"
