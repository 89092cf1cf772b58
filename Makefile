BUILDS      := large small
BUILD_DIR   := build
VERILATOR   ?= verilator
PYTEST_JOBS ?= auto

.PHONY: all lint test elab model formal clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/ydm.vlt -F rtl/ydm_$*.f --top-module ydm_top
	slang --quiet -F rtl/ydm_$*.f --top ydm_top

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl -- rtl/ydm_$*.f

test:
	python3 -m pytest -n $(PYTEST_JOBS) -q dv

model:
	bash model/run.sh $(BUILD_DIR)/model

formal:
	bash formal/run.sh

clean:
	rm -rf $(BUILD_DIR)

include syn/Makefile.inc
