# Crescent-TDC build targets. Outputs go to build/.

SHELL      := bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
RTL_F      := rtl/ctdc.f
TOP        := ctdc_top
LARGE      := -GNumCh=8 -GNumEng=2
SMALL      := -GNumCh=2 -GNumEng=1
TRIG_F     := rtl/ctdc_trig.f
TRIG_TOP   := ctdc_trig_top
ACQ_F      := rtl/ctdc_acq.f
ACQ_TOP    := ctdc_acq_top
DEC_F      := rtl/ctdc_dec.f
DEC_TOP    := ctdc_dec_top
VLT_WAIVE  := rtl/lint/ctdc.vlt
export TMPDIR := /tmp
export CCACHE_DIR := $(abspath $(BUILD)/ccache)

.PHONY: all ci test-mutants lint elab test test-long coverage formal mutants mutants-draw synth pnr pnr-acq gate clean

all: lint elab test

# Run lists of the per-landing regression: the TDC's, the trigger engine's, the acquisition
# controller's, the decimator's and the system tests'.
RUN_LISTS  := dv/tests/regress.list dv/tests/regress_b.list dv/tests/trig_unit.list \
              dv/tests/trig_regress.list dv/tests/acq_unit.list dv/tests/acq_regress.list \
              dv/tests/acq_regress_b.list dv/tests/sys_regress.list dv/tests/dec_unit.list \
              dv/tests/dec_regress.list dv/tests/sys_dec_regress.list

# Units whose own tests pass take part in the mutant run.
MUTANT_UNITS ?= ingress,lut,drift,merge,hist,cdf,seq,trig_front,trig_width,trig_serial,trig_accept,trig_interp,trig_regs,acq_trig,acq_delay,acq_write,acq_seg,acq_mem,acq_read,acq_regs,dec_in,dec_reduce,dec_pack,dec_ts,dec_regs

# The CI regression is the coverage run. The mutant rows come after it, so that every mutant
# build finds the unchanged objects in the compiler cache. The proofs use little more than one
# core and need no testbench, so they start at once beside the builds. A proof has the tightest
# time limit, so the builds, runs and mutant rows are below it in priority.
ci: COVERAGE = 1
ci: lint elab
	$(MAKE) -k -j2 formal test-mutants COVERAGE=1

test-mutants:
	nice -n 5 $(MAKE) test && nice -n 5 $(MAKE) mutants

# LINT
lint:
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(RTL_F) --top-module $(TOP) $(LARGE)
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(RTL_F) --top-module $(TOP) $(SMALL)
	slang -f $(RTL_F) --top $(TOP) -G NumCh=8 -G NumEng=2 --error-limit=50 -Weverything
	slang -f $(RTL_F) --top $(TOP) -G NumCh=2 -G NumEng=1 --error-limit=50 -Weverything
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(TRIG_F) --top-module $(TRIG_TOP) -GNumCh=4
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(TRIG_F) --top-module $(TRIG_TOP) -GNumCh=2
	slang -f $(TRIG_F) --top $(TRIG_TOP) -G NumCh=4 --error-limit=50 -Weverything
	slang -f $(TRIG_F) --top $(TRIG_TOP) -G NumCh=2 --error-limit=50 -Weverything
	python3 scripts/ctdc_trig_recip.py --check
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(ACQ_F) --top-module $(ACQ_TOP) -GNumCh=4 -GNumTdc=8
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(ACQ_F) --top-module $(ACQ_TOP) -GNumCh=2 -GNumTdc=2
	slang -f $(ACQ_F) --top $(ACQ_TOP) -G NumCh=4 -G NumTdc=8 --error-limit=50 -Weverything
	slang -f $(ACQ_F) --top $(ACQ_TOP) -G NumCh=2 -G NumTdc=2 --error-limit=50 -Weverything
	python3 scripts/ctdc_regs_check.py acq
	python3 scripts/ctdc_regs_check.py dec
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(DEC_F) --top-module $(DEC_TOP) -GNumCh=4 -GNumTdc=8
	verilator --lint-only -Wall $(VLT_WAIVE) -f $(DEC_F) --top-module $(DEC_TOP) -GNumCh=2 -GNumTdc=2
	slang -f $(DEC_F) --top $(DEC_TOP) -G NumCh=4 -G NumTdc=8 --error-limit=50 -Weverything
	slang -f $(DEC_F) --top $(DEC_TOP) -G NumCh=2 -G NumTdc=2 --error-limit=50 -Weverything

# ELABORATION CHECKS
elab:
	bash scripts/elab.sh $(BUILD)/elab

# SIMULATION
test:
	bash scripts/regress.sh $(if $(filter 1,$(COVERAGE)),--coverage) $(BUILD)/sim $(RUN_LISTS)

test-long:
	RUN_TIMEOUT=4000 bash scripts/regress.sh $(BUILD)/sim-long dv/tests/regress_long.list

# COVERAGE
coverage:
	bash scripts/regress.sh --coverage $(BUILD)/coverage $(RUN_LISTS)

# FORMAL
formal:
	bash scripts/formal.sh $(BUILD)/formal

# MUTANTS
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) --units $(MUTANT_UNITS)

mutants-draw:
	python3 scripts/mutants.py draw $(DRAW_ARGS)

# SYNTHESIS AND LAYOUT
synth:
	bash syn/run.sh synth $(BUILD)/syn "$(UNIT)" "$(BUILD_SIZE)"

pnr:
	bash syn/run.sh pnr $(BUILD)/pnr "$(UNIT)" "$(BUILD_SIZE)"

# The acquisition controller's seven units, one by one at the small-build parameters
pnr-acq:
	bash syn/run.sh pnr $(BUILD)/pnr "ctdc_acq_trig ctdc_acq_delay ctdc_acq_write ctdc_acq_seg \
	  ctdc_acq_mem ctdc_acq_read ctdc_acq_regs" small

# GATE-LEVEL SIMULATION
# The three tops by default, or the one named by UNIT.
gate:
	bash dv/gate/run.sh $(BUILD)/gate $(BUILD)/syn/results/asap7 $(or $(UNIT),ctdc_top ctdc_trig_top ctdc_acq_top)

clean:
	rm -rf $(BUILD)
