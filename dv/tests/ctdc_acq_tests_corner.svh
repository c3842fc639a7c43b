// Corner-case tests: define CTDC_ACQ_CORNER_TESTS and task run_corner_test(input string name, inout bit found) here.
