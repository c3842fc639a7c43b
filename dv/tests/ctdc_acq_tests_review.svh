// Design-review tests: define CTDC_ACQ_REVIEW_TESTS and task run_review_test(input string name, inout bit found) here.
