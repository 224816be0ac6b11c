# Ashland-BDT build and check targets
SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
RTL_F := rtl/ashl_bdt_top.f
SVA_F := rtl/ashl_bdt_sva.f
CASC_F := rtl/ashl_bdt_cascade_top.f
CASC_SVA_F := rtl/ashl_bdt_cascade_sva.f
MACROS := dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv
UNITS := secded rx sort feat tree xform lat regs casc mon play
SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
	-j $(JOBS) --build-jobs $(JOBS) -O1
export TMPDIR := /tmp

.PHONY: ci all lint elab test unit-tests tb-build tb-casc-build top-tests model-selftest mutants mutant-equiv synth-units synth clean

all: lint elab test

# Verilator -Wall and slang on both shipped tops; waivers live in dv/lint/verilator.vlt
lint:
	verilator --lint-only -Wall dv/lint/verilator.vlt -f $(RTL_F) $(MACROS) --top-module ashl_bdt_top
	verilator --lint-only -Wall dv/lint/verilator.vlt -f $(RTL_F) -f $(SVA_F) $(MACROS) --top-module ashl_bdt_top
	slang --top ashl_bdt_top -f $(RTL_F) $(MACROS)
	slang --top ashl_bdt_top -f $(RTL_F) -f $(SVA_F) $(MACROS)
	verilator --lint-only -Wall dv/lint/verilator.vlt -f $(CASC_F) $(MACROS) --top-module ashl_bdt_cascade_top
	verilator --lint-only -Wall dv/lint/verilator.vlt -f $(CASC_F) -f $(CASC_SVA_F) $(MACROS) --top-module ashl_bdt_cascade_top
	slang --top ashl_bdt_cascade_top -f $(CASC_F) $(MACROS)
	slang --top ashl_bdt_cascade_top -f $(CASC_F) -f $(CASC_SVA_F) $(MACROS)

# Yosys elaboration of both tops: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Unit testbenches, then the top-level cases; the builds run side by side
test: model-selftest
	$(MAKE) -j 4 JOBS=2 tb-build tb-casc-build unit-tests
	$(MAKE) top-tests
	@dv/summary.sh $(BUILD)/results

model-selftest:
	mkdir -p $(BUILD)/results
	cd dv/model && python3 -m ashl_ref.selftest 2>&1 | tee ../../$(BUILD)/results/model.log

unit-tests: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/results
	@echo "building unit testbench $*"
	@verilator $(SIM_FLAGS) -Mdir $(BUILD)/unit_$* -f dv/unit/$*/tb.f --top-module tb_$* > $(BUILD)/unit_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*.build.log; echo "$*: 0 passed, 1 failed (build)" > $(BUILD)/results/unit_$*.log; exit 0; }
	$(BUILD)/unit_$*/Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee $(BUILD)/results/unit_$*.log; true

tb-build:
	@mkdir -p $(BUILD)/tb
	@echo "building top-level testbench"
	@verilator $(SIM_FLAGS) -Mdir $(BUILD)/tb -f $(RTL_F) -f $(SVA_F) $(MACROS) -f dv/tb/tb.f --top-module tb_top > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }

# A failed build leaves no simulator, so every cascade case fails
tb-casc-build:
	@mkdir -p $(BUILD)/tb_casc
	@rm -f $(BUILD)/tb_casc/Vtb_casc_top
	@echo "building cascade testbench"
	@verilator $(SIM_FLAGS) -Mdir $(BUILD)/tb_casc -f $(CASC_F) -f $(CASC_SVA_F) $(MACROS) -f dv/tb/tb_casc.f --top-module tb_casc_top > $(BUILD)/tb_casc/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb_casc/build.log; echo "cascade testbench not built, see $(BUILD)/tb_casc/build.log"; }

top-tests:
	@test -x $(BUILD)/tb/Vtb_top || $(MAKE) tb-build
	@test -x $(BUILD)/tb_casc/Vtb_casc_top || $(MAKE) tb-casc-build
	mkdir -p $(BUILD)/results
	dv/tb/run_all.sh $(BUILD) 2>&1 | tee $(BUILD)/results/top.log; true

# One standalone top-level case, for the mutants whose test is a case
top-case-%:
	@test -x $(BUILD)/tb/Vtb_top || $(MAKE) tb-build
	mkdir -p $(BUILD)/results
	SIMULATOR=$(BUILD)/tb/Vtb_top dv/tb/run_case.sh $* 2>&1 | tee $(BUILD)/results/case_$*.log; true

.PHONY: formal

# SymbiYosys proofs in dv/formal, two at a time; an undecided proof fails
formal:
	dv/formal/run.sh

# Deliberate test bugs, applied to copies (see dv/mutants/mutants.tsv)
mutants:
	dv/mutants/run.sh

# Equivalence proofs of the mutants listed in dv/mutants/equivalent.tsv (outside CI)
mutant-equiv:
	dv/mutants/equiv.sh M17 ashl_xform_syn syn/xform/xform.f
	dv/mutants/equiv.sh M30 ashl_tree_engine syn/tree/engine.f

# Post-synthesis timing of every unit alone (slow corner)
synth-units:
	syn/unit_timing.sh ashl_rx_syn syn/rx/rx.f
	syn/unit_timing.sh ashl_sort_syn syn/sort/sort.f
	syn/unit_timing.sh ashl_feat_syn syn/feat/feat.f
	syn/unit_timing.sh ashl_bcast_syn syn/bcast/bcast.f
	syn/unit_timing.sh ashl_tree_engine syn/tree/engine.f
	syn/unit_timing.sh ashl_score_syn syn/score/score.f
	syn/unit_timing.sh ashl_xform_syn syn/xform/xform.f
	syn/unit_timing.sh ashl_score_casc_syn syn/score/score_casc.f
	syn/unit_timing.sh ashl_dec_syn syn/dec/dec.f
	syn/unit_timing.sh ashl_lat_syn syn/lat/lat.f
	syn/unit_timing.sh ashl_model_syn syn/model/model.f
	syn/unit_timing.sh ashl_regs_syn syn/regs/regs.f

.PHONY: gate

# Unit netlists at gate level: reset from X in Icarus, smoke with netlists in the top (outside CI)
NETLISTS ?= $(BUILD)
gate:
	NETLISTS=$(NETLISTS) dv/gate/run.sh

# Full-size synthesis and slow-corner timing of a top (outside CI); the file list defaults to rtl/$(TOP).f
TOP ?= ashl_bdt_top
TOP_F ?= rtl/$(TOP).f

synth:
	syn/synth_top.sh $(TOP) $(TOP_F)

clean:
	rm -rf $(BUILD)


# Everything CI runs, in order
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) mutants
