# Bamburgh-ATTN build targets
BUILD ?= build
NPROC := $(shell nproc)
VERILATOR ?= verilator
SIM_LIST := rtl/bmb_sim.f
SYN_LIST := rtl/bmb_syn.f
MACRO_LIST := rtl/bmb_macros.f

.PHONY: lint test elab model mutants formal coverage synth sta pnr pnr-report gls gls-x netlist-sim accuracy tables clean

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
	python3 syn/area.py --enforce $(BUILD)/synth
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

# Sign-off table of every layout top, failing on any that BUILD does not hold
pnr-report:
	python3 syn/pnr_report.py $(BUILD)/pnr

# Netlist checks of the bmb_top netlist that make synth left in BUILD
GLS_NETLIST = $(BUILD)/synth/results/asap7/bmb/base/1_2_yosys.v
GLS_TESTS ?= four_sequences,fp8_one_page_b2b,int4_app_boundary,topk3_g1_20,aw_waits_w_decode
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS = $(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
ASAP7_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# Verilator does not take the UDP tables of the PDK models, so Yosys flattens every cell
# into the gates and flops of its Liberty function first
gls:
	@test -f $(GLS_NETLIST) || (echo "no netlist at $(GLS_NETLIST), run make synth first"; false)
	mkdir -p $(BUILD)/gls/netlist
	GLS_LIBS="$(ASAP7_LIBS)" GLS_NETLIST=$(GLS_NETLIST) GLS_OUT=$(BUILD)/gls/netlist/bmb_top_gates.v \
	  yosys -q -l $(BUILD)/gls/yosys.log -c dv/gls/bmb_gls.tcl
	printf '%s\n' -f $(abspath dv/gls/bmb_gls.f rtl/bmb_pkg.sv $(BUILD)/gls/netlist/bmb_top_gates.v $(wildcard rtl/macros/*.sv)) \
	  > $(BUILD)/gls/netlist/bmb_sim.f
	python3 dv/run_tests.py --rtl $(BUILD)/gls/netlist --build $(BUILD)/gls/tb --only $(GLS_TESTS) --jobs 2

# Icarus starts every flop and macro output at X, which Verilator cannot
gls-x:
	@test -f $(GLS_NETLIST) || (echo "no netlist at $(GLS_NETLIST), run make synth first"; false)
	mkdir -p $(BUILD)/gls
	iverilog -g2012 -I dv/tb -s tb_bmb_gls_x -o $(BUILD)/gls/tb_x.vvp $(ASAP7_MODELS) rtl/bmb_pkg.sv $(GLS_NETLIST) \
	  rtl/macros/*.sv dv/tb/bmb_axi_if.sv dv/tb/bmb_apb_if.sv dv/gls/tb_bmb_gls_x.sv > $(BUILD)/gls/tb_x_build.log 2>&1 || (grep -i error $(BUILD)/gls/tb_x_build.log | head; false)
	vvp -n $(BUILD)/gls/tb_x.vvp

# Generic netlist of bmb_top from the synthesis frontend, through the top-level testbench
NETLIST_TESTS ?= four_sequences,mixed_dims,long_random,accuracy_ci,prefill_causal,decode_g16_d128,err_random_1,abort_clear,fp8_mixed_formats,fp8_special_bytes,accuracy_ci_fp8,int4_mixed_formats,int4_specials,accuracy_ci_int4,sparse_mixed,topk3_g1_20,sparse_abort_between,accuracy_ci_sparse

netlist-sim:
	mkdir -p $(BUILD)/netlist/rtl
	yosys -q -l $(BUILD)/netlist/yosys.log -s dv/gls/bmb_netlist.ys -p 'write_verilog -noattr $(BUILD)/netlist/rtl/bmb_top.v'
	printf '%s\n' -f $(abspath dv/gls/bmb_gls.f rtl/bmb_pkg.sv $(BUILD)/netlist/rtl/bmb_top.v $(wildcard rtl/macros/*.sv)) \
	  > $(BUILD)/netlist/rtl/bmb_sim.f
	python3 dv/run_tests.py --rtl $(BUILD)/netlist/rtl --build $(BUILD)/netlist/tb --only $(NETLIST_TESTS) --jobs 2

accuracy:
	python3 dv/run_tests.py --build $(BUILD)/tb --only accuracy_full,accuracy_full_fp8,accuracy_full_int4,accuracy_full_sparse

tables:
	python3 rtl/gen_tables.py

clean:
	rm -rf $(BUILD)
