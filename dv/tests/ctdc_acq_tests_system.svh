// System tests: define CTDC_ACQ_SYSTEM_TESTS and task run_system_test(input string name, inout bit found) here.
