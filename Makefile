# Ashland-BDT build and check targets
SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
RTL_F := rtl/ashl_bdt_top.f
SVA_F := rtl/ashl_bdt_sva.f
CASC_F := rtl/ashl_bdt_cascade_top.f
CASC_SVA_F := rtl/ashl_bdt_cascade_sva.f
MACROS := dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv
TRK_F := rtl/ashl_trk_top.f
TRK_SVA_F := rtl/ashl_trk_sva.f
TRK_MACROS := $(MACROS) dv/macros/fakeram7_64x256.sv
UNITS := secded rx sort feat tree xform lat regs casc mon play
CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.json)))
export TMPDIR := /tmp

# Simulation builds, instrumented for coverage
# Verilator only writes the C++, and the compile runs as a sub-make so that every build
# shares the job limit of the calling make (make -j) and goes through ccache. The unit
# benches run for seconds, so their C++ is compiled without optimization. The tree
# bench is no exception, because its cold build took 13 CPU-minutes at -Os and 4.5 at
# -O0 with the run, and every engine mutant compiles a third of its C++ again. The
# top-level testbenches keep Verilator's -Os (TB_OPT) for the length of the cases.
COVERAGE ?= --coverage-line --coverage-user
UNIT_OPT ?= -O0
TB_OPT ?= -Os
SIM_FLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal -O1 $(COVERAGE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
OBJCACHE := $(shell command -v ccache)
SIM_CXX = $(MAKE) -C $(1) -f V$(2).mk OBJCACHE=$(OBJCACHE) $(3)
# The top-level testbenches count coverage only in the files that no unit bench holds
# (dv/coverage/top_scope.vlt), and their C++ files are joined into JOBS groups. Every
# file includes the 1 MB model header, and compiled one by one the two testbenches had
# done 89 of 578 files after 28 minutes at 6 jobs.
TOP_SCOPE := dv/coverage/top_scope.vlt

.PHONY: synth-trk-units
.PHONY: ci all lint elab test unit-tests tb-build tb-casc-build top-tests model-selftest coverage mutants mutant-equiv synth-units synth pnr soak soak-ci clean

all: lint elab test

# Verilator -Wall and slang on both shipped tops, with and without the checkers;
# waivers live in dv/lint/verilator.vlt
LINT_TOP_bdt := ashl_bdt_top
LINT_TOP_casc := ashl_bdt_cascade_top
LINT_FILES_bdt := -f $(RTL_F) $(MACROS)
LINT_FILES_bdt-sva := -f $(RTL_F) -f $(SVA_F) $(MACROS)
LINT_FILES_casc := -f $(CASC_F) $(MACROS)
LINT_FILES_casc-sva := -f $(CASC_F) -f $(CASC_SVA_F) $(MACROS)
LINT_TOP_trk := ashl_trk_top
LINT_FILES_trk := dv/lint/trk.vlt -f $(TRK_F) $(TRK_MACROS)
LINT_FILES_trk-sva := dv/lint/trk.vlt -f $(TRK_F) -f $(TRK_SVA_F) $(TRK_MACROS)
LINT_SETS := bdt bdt-sva casc casc-sva trk trk-sva

# Every flat-port shell and layout slice alone as well, from the file list that names it,
# so that an open or unused shell port fails. A shell with a CASCADE parameter is
# linted in both builds. Waivers for the interface fields that one unit leaves alone
# live in dv/lint/shells.vlt.
SHELLS := $(basename $(notdir $(shell grep -h '^syn/.*\.sv$$' syn/*/*.f)))
CASC_SHELLS := $(basename $(notdir $(shell grep -l 'parameter bit CASCADE' $(shell grep -h '^syn/.*\.sv$$' syn/*/*.f))))
SHELL_LINT = verilator --lint-only -Wall dv/lint/verilator.vlt dv/lint/shells.vlt \
  -f $(shell grep -l '^syn/.*/$(1)\.sv$$' syn/*/*.f) $(MACROS) --top-module $(1)

# The track trigger's shells live one folder deeper and take its own waivers
TRK_SHELLS := $(basename $(notdir $(shell grep -h '^syn/trk/.*\.sv$$' syn/trk/*/*.f)))
TRK_SHELL_LINT = verilator --lint-only -Wall dv/lint/verilator.vlt dv/lint/shells.vlt dv/lint/trk.vlt \
  -f $(shell grep -l '^syn/trk/.*/$(1)\.sv$$' syn/trk/*/*.f) $(TRK_MACROS) --top-module $(1)

lint: $(addprefix lint-verilator-,$(LINT_SETS)) $(addprefix lint-slang-,$(LINT_SETS)) \
  $(addprefix lint-shell-,$(SHELLS)) $(addprefix lint-casc-shell-,$(CASC_SHELLS)) \
  $(addprefix lint-trk-shell-,$(TRK_SHELLS))

lint-verilator-%:
	verilator --lint-only -Wall dv/lint/verilator.vlt $(LINT_FILES_$*) --top-module $(LINT_TOP_$(subst -sva,,$*))

lint-slang-%:
	slang --top $(LINT_TOP_$(subst -sva,,$*)) $(filter-out %.vlt,$(LINT_FILES_$*))

lint-shell-%:
	$(call SHELL_LINT,$*)

lint-casc-shell-%:
	$(call SHELL_LINT,$*) -GCASCADE=1

lint-trk-shell-%:
	$(call TRK_SHELL_LINT,$*)

# Yosys elaboration of both tops: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Model self-tests, unit benches and the testbench builds side by side, then the top-level cases
test: top-tests unit-tests model-selftest trk-model-selftest trk-unit-tests trk-top-tests
	$(MAKE) soak-ci
	@dv/summary.sh $(BUILD)/results

model-selftest:
	mkdir -p $(BUILD)/results
	cd dv/model && python3 -m ashl_ref.selftest 2>&1 | tee ../../$(BUILD)/results/model.log

unit-tests: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/results $(BUILD)/coverage
	@rm -f $(BUILD)/coverage/unit_$*.dat
	@echo "building unit testbench $*"
	@{ verilator $(SIM_FLAGS) -Mdir $(BUILD)/unit_$* -f dv/unit/$*/tb.f --top-module tb_$* \
	  && $(call SIM_CXX,$(BUILD)/unit_$*,tb_$*,OPT_FAST=$(UNIT_OPT) OPT_GLOBAL=$(UNIT_OPT)); } > $(BUILD)/unit_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit_$*.build.log; echo "$*: 0 passed, 1 failed (build)" > $(BUILD)/results/unit_$*.log; exit 0; }
	$(BUILD)/unit_$*/Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(BUILD)/coverage/unit_$*.dat \
	  2>&1 | tee $(BUILD)/results/unit_$*.log; true

tb-build:
	@mkdir -p $(BUILD)/tb
	@echo "building top-level testbench"
	@{ verilator $(SIM_FLAGS) -Mdir $(BUILD)/tb --output-groups $(JOBS) $(TOP_SCOPE) -f $(RTL_F) -f $(SVA_F) $(MACROS) -f dv/tb/tb.f --top-module tb_top \
	  && $(call SIM_CXX,$(BUILD)/tb,tb_top,OPT_FAST=$(TB_OPT)); } > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }

# A failed build leaves no simulator, so every cascade case fails
tb-casc-build:
	@mkdir -p $(BUILD)/tb_casc
	@rm -f $(BUILD)/tb_casc/Vtb_casc_top
	@echo "building cascade testbench"
	@{ verilator $(SIM_FLAGS) -Mdir $(BUILD)/tb_casc --output-groups $(JOBS) $(TOP_SCOPE) -f $(CASC_F) -f $(CASC_SVA_F) $(MACROS) -f dv/tb/tb_casc.f --top-module tb_casc_top \
	  && $(call SIM_CXX,$(BUILD)/tb_casc,tb_casc_top,OPT_FAST=$(TB_OPT)); } > $(BUILD)/tb_casc/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb_casc/build.log; echo "cascade testbench not built, see $(BUILD)/tb_casc/build.log"; }

top-tests: tb-build tb-casc-build
	mkdir -p $(BUILD)/results
	dv/tb/run_all.sh $(BUILD) 2>&1 | tee $(BUILD)/results/top.log; true

# Line, branch and covergroup coverage of the instrumented runs of make test, merged
# A case listed in dv/tests/known_issues.txt may stop before its simulation, so it is left out
KNOWN_CASES := $(shell cat dv/tests/known_issues.txt)
COVERAGE_DATA := $(UNITS:%=$(BUILD)/coverage/unit_%.dat) $(patsubst %,$(BUILD)/cases/%/coverage.dat,$(filter-out $(KNOWN_CASES),$(CASES)))

coverage:
	@for data in $(COVERAGE_DATA); do [ -s $$data ] || { echo "coverage: $$data is missing, run make test first"; exit 1; }; done
	@echo "merging $(words $(COVERAGE_DATA)) coverage files"
	@verilator_coverage --write $(BUILD)/coverage/merged.dat $(COVERAGE_DATA)
	python3 dv/coverage/report.py $(BUILD)/coverage/merged.dat dv/coverage/exclusions.txt $(BUILD)/coverage
	python3 dv/coverage/cover_points.py $(BUILD)/coverage/merged.dat

# One standalone top-level case, for the mutants whose test is a case
top-case-%:
	@test -x $(BUILD)/tb/Vtb_top || $(MAKE) tb-build
	mkdir -p $(BUILD)/results
	SIMULATOR=$(BUILD)/tb/Vtb_top dv/tb/run_case.sh $* 2>&1 | tee $(BUILD)/results/case_$*.log; true

.PHONY: formal formal-lat

# SymbiYosys proofs in dv/formal, two at a time; an undecided proof fails
formal:
	dv/formal/run.sh

# The latency controller proof alone, with its result where the mutant runner reads it
formal-lat:
	@mkdir -p $(BUILD)/results
	set -o pipefail; dv/formal/run.sh lat 2>&1 | tee $(BUILD)/results/formal_lat.log

# Random soak (outside CI): SEEDS seeds from SEED0, every fourth one on the cascade testbench
SEEDS ?= 200
SEED0 ?= 1
SOAK_CI_SEEDS := 1 3 21 32 36 39
SOAK_SIMULATORS := SIMULATOR=$(BUILD)/tb/Vtb_top CASC_SIMULATOR=$(BUILD)/tb_casc/Vtb_casc_top

soak:
	@test -x $(BUILD)/tb/Vtb_top || $(MAKE) tb-build
	@test -x $(BUILD)/tb_casc/Vtb_casc_top || $(MAKE) tb-casc-build
	set -o pipefail; JOBS=$(JOBS) $(SOAK_SIMULATORS) dv/tb/run_soak.sh $$(seq $(SEED0) $$(($(SEED0) + $(SEEDS) - 1))) 2>&1 | tee $(BUILD)/soak.log

# A few fixed soak seeds, short enough for CI
soak-ci:
	@test -x $(BUILD)/tb/Vtb_top || $(MAKE) tb-build
	@test -x $(BUILD)/tb_casc/Vtb_casc_top || $(MAKE) tb-casc-build
	mkdir -p $(BUILD)/results
	set -o pipefail; JOBS=$(JOBS) $(SOAK_SIMULATORS) dv/tb/run_soak.sh $(SOAK_CI_SEEDS) 2>&1 | tee $(BUILD)/results/soak.log

# Deliberate test bugs, applied to copies (see dv/mutants/mutants.tsv). The runner
# hands the job limit to the make in every copy, so its line is run even by make -n,
# and then it only lists the rows.
mutants:
	+dv/mutants/run.sh $(if $(findstring n,$(firstword -$(MAKEFLAGS))),--list)

# Equivalence proofs of the mutants listed in dv/mutants/equivalent.tsv (outside CI)
mutant-equiv:
	dv/mutants/equiv.sh M17 ashl_xform_syn syn/xform/xform.f
	dv/mutants/equiv.sh M30 ashl_tree_engine syn/tree/engine.f
	dv/mutants/equiv.sh M50 ashl_dec_syn syn/dec/dec.f

# Post-synthesis timing of every unit alone (slow corner), with a timing model per unit for make synth
synth-units:
	syn/unit_timing.sh ashl_rx_syn syn/rx/rx.f ashl_rx
	syn/unit_timing.sh ashl_sort_syn syn/sort/sort.f ashl_sort
	syn/unit_timing.sh ashl_feat_syn syn/feat/feat.f ashl_feat
	syn/unit_timing.sh ashl_bcast_syn syn/bcast/bcast.f ashl_bcast
	syn/unit_timing.sh ashl_tree_engine syn/tree/engine.f
	syn/unit_timing.sh ashl_score_syn syn/score/score.f ashl_score
	syn/unit_timing.sh ashl_score_casc_syn syn/score/score_casc.f ashl_score
	syn/unit_timing.sh ashl_xform_syn syn/xform/xform.f ashl_xform
	syn/unit_timing.sh ashl_dec_syn syn/dec/dec.f ashl_dec
	syn/unit_timing.sh ashl_lat_syn syn/lat/lat.f ashl_lat
	syn/unit_timing.sh ashl_model_syn syn/model/model.f ashl_model
	CASCADE=1 syn/unit_timing.sh ashl_model_syn syn/model/model.f ashl_model
	syn/unit_timing.sh ashl_regs_syn syn/regs/regs.f ashl_regs
	CASCADE=1 syn/unit_timing.sh ashl_regs_syn syn/regs/regs.f ashl_regs
	syn/unit_timing.sh ashl_mon_syn syn/mon/mon.f ashl_mon
	CASCADE=1 syn/unit_timing.sh ashl_mon_syn syn/mon/mon.f ashl_mon

# The track trigger's units alone at the slow corner (outside CI), one run at a time
synth-trk-units:
	syn/unit_timing.sh ashl_trk_stub_syn syn/trk/stub/stub.f ashl_trk_stub
	syn/unit_timing.sh ashl_trk_match_group_syn syn/trk/match/match_group.f ashl_trk_match_group
	syn/unit_timing.sh ashl_trk_match_roads_syn syn/trk/match/match_roads.f ashl_trk_match_roads
	syn/unit_timing.sh ashl_trk_comb_syn syn/trk/comb/comb.f ashl_trk_comb
	syn/unit_timing.sh ashl_trk_fit_unit syn/trk/fit/fit_unit.f
	syn/unit_timing.sh ashl_trk_sel_syn syn/trk/sel/sel.f ashl_trk_sel
	syn/unit_timing.sh ashl_trk_out_syn syn/trk/out/out.f ashl_trk_out
	syn/unit_timing.sh ashl_trk_model_syn syn/trk/model/model.f ashl_trk_model
	syn/unit_timing.sh ashl_trk_regs_syn syn/trk/regs/regs.f ashl_trk_regs

.PHONY: gate

# Unit netlists at gate level: reset from X in Icarus, the tree unit bench with the engine
# netlist, smoke with netlists in the top (outside CI)
NETLISTS ?= $(BUILD)
gate:
	NETLISTS=$(NETLISTS) dv/gate/run.sh

# Full-size synthesis and slow-corner timing of a top, stitched from the unit netlists (outside CI); the file list defaults to rtl/$(TOP).f
TOP ?= ashl_bdt_top
TOP_F ?= rtl/$(TOP).f

synth:
	syn/synth_top.sh $(TOP) $(TOP_F)

# Layout of every piece in turn, roughly by size (outside CI). A third field
# sets the core utilization of a piece whose pins need a larger die.
PNR_PIECES := \
	ashl_model_syn:syn/model/model.f \
	ashl_dec_syn:syn/dec/dec.f \
	ashl_rx_slice:syn/pnr/rx_slice.f \
	ashl_regs_syn:syn/regs/regs.f \
	ashl_score_syn:syn/score/score.f \
	ashl_bcast_slice:syn/pnr/bcast_slice.f \
	ashl_lat_syn:syn/lat/lat.f \
	ashl_score_casc_syn:syn/score/score_casc.f \
	ashl_xform_slice:syn/pnr/xform_slice.f \
	ashl_sort_type:syn/pnr/sort_type.f \
	ashl_feat_slice:syn/pnr/feat_slice.f \
	ashl_mon_syn:syn/mon/mon.f \
	ashl_tree_engine:syn/tree/engine.f

pnr:
	@status=0; \
	for piece in $(PNR_PIECES); do \
	  IFS=: read -r top list util <<< "$$piece"; \
	  CORE_UTILIZATION=$${util:-40} syn/pnr.sh $$top $$list || status=1; \
	done; \
	for piece in $(PNR_PIECES); do \
	  cat $(BUILD)/pnr_$${piece%%:*}/summary.txt 2>/dev/null || { echo "$${piece%%:*}: no figures"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)


# The track trigger's simulation targets
include dv/trk/trk.mk

# Everything CI runs, in order, each stage timed. Lint and elab run side by side. The
# mutants come last because their builds take the unchanged C++ from the compiler cache
# that the test builds filled.
ci:
	time $(MAKE) -j$(JOBS) -Otarget lint elab
	time $(MAKE) -j$(JOBS) test
	time $(MAKE) coverage
	time $(MAKE) formal
	time $(MAKE) -j$(JOBS) mutants
