BUILDS      := large small
BUILD_DIR   := build
VERILATOR   ?= verilator
PYTEST_JOBS ?= auto
MUTANT_JOBS ?= 2
TEST_STAMP  := $(BUILD_DIR)/sim/suite.done

# units that neither build instantiates yet, checked on their own
UNIT_TOPS   :=

.PHONY: all lint test elab coverage mutants model formal sweep clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS)) lint-units

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/ydm.vlt -F rtl/ydm_$*.f --top-module ydm_top
	slang --quiet -F rtl/ydm_$*.f --top ydm_top

lint-units:
	for top in $(UNIT_TOPS); do \
	  $(VERILATOR) --lint-only -Wall rtl/lint/ydm.vlt rtl/lint/ydm_unit.vlt -F rtl/ydm_files.f \
	    --top-module $$top || exit 1; \
	  slang --quiet -F rtl/ydm_files.f --top $$top || exit 1; \
	done

elab: $(addprefix elab-,$(BUILDS)) elab-units

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl -- rtl/ydm_$*.f

elab-units:
	@mkdir -p $(BUILD_DIR)/elab
	for top in $(UNIT_TOPS); do \
	  yosys -q -l $(BUILD_DIR)/elab/$$top.log -c syn/elab.tcl -- rtl/ydm_files.f $$top || exit 1; \
	done

# Every test build is a coverage build, so coverage reads the data of the last run. The stamp
# is set even when a test fails, so that make coverage never runs the whole suite a second time.
test:
	@mkdir -p $(BUILD_DIR)/sim
	rm -f $(TEST_STAMP)
	find $(BUILD_DIR)/sim -name coverage.dat -delete
	python3 -m pytest -n $(PYTEST_JOBS) -q --durations=20 dv; status=$$?; \
	touch $(TEST_STAMP); exit $$status

coverage:
	@test -f $(TEST_STAMP) || $(MAKE) --no-print-directory test
	python3 dv/cover/report.py

# the repeats that make test leaves out, listed in dv/conftest.py (SWEEP_ONLY)
sweep:
	@mkdir -p $(BUILD_DIR)/sim
	YDM_SWEEP=1 python3 -m pytest -n $(PYTEST_JOBS) -q --durations=20 dv/tests

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

model:
	bash model/run.sh $(BUILD_DIR)/model

formal:
	bash formal/run.sh

clean:
	rm -rf $(BUILD_DIR)

include syn/Makefile.inc
