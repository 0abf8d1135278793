# Bamburgh-ATTN build targets
BUILD ?= build
NPROC := $(shell nproc)
VERILATOR ?= verilator
SIM_LIST := rtl/bmb_sim.f
SYN_LIST := rtl/bmb_syn.f
MACRO_LIST := rtl/bmb_macros.f

.PHONY: lint test elab model mutants formal coverage synth sta pnr pnr-report accuracy tables clean

lint:
	$(VERILATOR) --lint-only -Wall --top-module bmb_top -f $(SIM_LIST)
	$(VERILATOR) --lint-only -Wall --top-module bmb_top -f $(SYN_LIST) -f $(MACRO_LIST)
	slang --top bmb_top -f $(SIM_LIST) -q
	slang --top bmb_top -f $(SYN_LIST) -f $(MACRO_LIST) -q

test:
	python3 dv/run_tests.py --build $(BUILD)/tb

elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log syn/elab.ys

model:
	bash dv/protocol/run_models.sh $(BUILD)/model

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants

# This is also CI's test run, so the summary line comes after the coverage report
coverage:
	python3 dv/run_tests.py --coverage --build $(BUILD)/cov --jobs $(NPROC)

formal:
	bash dv/formal/run_formal.sh $(BUILD)/formal

FLOW := $(MAKE) -C $(BUILD)/synth -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk

synth:
	mkdir -p $(BUILD)/synth
	$(FLOW) synth
	python3 syn/area.py $(BUILD)/synth
	$(MAKE) sta BUILD=$(BUILD)

# Slow-corner setup check of the netlist that make synth left in BUILD
sta:
	$(FLOW) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta run

# Layout of one unit (UNIT=bmb_wdma) or of the block, then its sign-off figures
UNIT ?= bmb_top
PNR_FLOW := $(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT)

pnr:
	mkdir -p $(BUILD)/pnr
	echo "$$(git rev-parse --short=12 HEAD)$$(git status --porcelain -- rtl syn | grep -q . && echo -dirty)" \
	  > $(BUILD)/pnr/$(UNIT).commit
	$(PNR_FLOW) finish
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=6_pnr_timing run
	python3 syn/pnr_report.py $(BUILD)/pnr $(UNIT)

# Table of every unit laid out in BUILD
pnr-report:
	python3 syn/pnr_report.py $(BUILD)/pnr

accuracy:
	python3 dv/run_tests.py --build $(BUILD)/tb --only accuracy_full

tables:
	python3 rtl/gen_tables.py

clean:
	rm -rf $(BUILD)
