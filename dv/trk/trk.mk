# Track trigger simulation targets, included from the Makefile
TRK_F ?= rtl/ashl_trk_top.f
TRK_SVA_F ?= rtl/ashl_trk_sva.f
TRK_MACROS ?= $(MACROS) dv/macros/fakeram7_64x256.sv
TRK_TB := $(BUILD)/trk_tb
TRK_CASE_DIR := $(BUILD)/trk_cases
TRK_UNITS := match comb fit
TRK_RUN = TRK_SIMULATOR=$(TRK_TB)/Vtb_trk_top TRK_CASE_DIR=$(TRK_CASE_DIR)

.PHONY: trk-tests trk-tb-build trk-top-tests trk-unit-tests trk-model-selftest

# Every part runs even when another fails, and the verdict comes from their result lines
trk-tests: trk-model-selftest trk-unit-tests trk-top-tests
	@status=0; \
	for log in $(BUILD)/results/trk_model.log $(TRK_UNITS:%=$(BUILD)/results/trk_unit_%.log) $(BUILD)/results/trk_top.log; do \
	  line=$$(grep -E '^[a-z_]+: [0-9]+ passed, [0-9]+ failed' $$log 2>/dev/null | tail -1); \
	  case $$line in \
	    *": "*" passed, 0 failed") echo "$$line" ;; \
	    "") echo "$$log has no result line"; status=1 ;; \
	    *) echo "$$line"; status=1 ;; \
	  esac; \
	done; \
	exit $$status

trk-model-selftest:
	@mkdir -p $(BUILD)/results
	cd dv/trk/model && python3 -m trk_ref.selftest 2>&1 | tee $(abspath $(BUILD))/results/trk_model.log; true

trk-unit-tests: $(addprefix trk-unit-,$(TRK_UNITS))

# The vectors come from the reference model, and a unit whose vectors or build fail runs no old simulator
trk-unit-%:
	@mkdir -p $(BUILD)/results $(BUILD)/coverage
	@rm -f $(BUILD)/trk_unit_$*/Vtb_$*
	@echo "building track unit testbench $*"
	@{ python3 dv/trk/unit/trk_unit_vectors.py $* $(BUILD)/trk_unit_$* \
	  && verilator $(SIM_FLAGS) -Mdir $(BUILD)/trk_unit_$* -f dv/trk/unit/$*/tb.f --top-module tb_$* \
	  && $(call SIM_CXX,$(BUILD)/trk_unit_$*,tb_$*,OPT_FAST=$(UNIT_OPT) OPT_GLOBAL=$(UNIT_OPT)); } > $(BUILD)/trk_unit_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/trk_unit_$*.build.log; echo "trk_$*: 0 passed, 1 failed (build)" > $(BUILD)/results/trk_unit_$*.log; exit 0; }
	@test ! -x $(BUILD)/trk_unit_$*/Vtb_$* || $(BUILD)/trk_unit_$*/Vtb_$* +vectors=$(BUILD)/trk_unit_$* \
	  +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(BUILD)/coverage/trk_unit_$*.dat \
	  2>&1 | tee $(BUILD)/results/trk_unit_$*.log; true

# A failed build leaves no simulator, so every case fails rather than running an old one
trk-tb-build:
	@mkdir -p $(TRK_TB)
	@rm -f $(TRK_TB)/Vtb_trk_top
	@echo "building track trigger testbench"
	@{ verilator $(SIM_FLAGS) -Mdir $(TRK_TB) --output-groups $(JOBS) -f $(TRK_F) -f $(TRK_SVA_F) $(TRK_MACROS) -f dv/trk/tb/tb_trk.f --top-module tb_trk_top \
	  && $(call SIM_CXX,$(TRK_TB),tb_trk_top,OPT_FAST=$(TB_OPT)); } > $(TRK_TB)/build.log 2>&1 \
	  || { tail -40 $(TRK_TB)/build.log; echo "track trigger testbench not built, see $(TRK_TB)/build.log"; exit 1; }

# The runner ends with "N passed, N failed", and the copy with a name is for dv/summary.sh
trk-top-tests:
	@mkdir -p $(BUILD)/results
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory trk-tb-build
	JOBS=$(JOBS) $(TRK_RUN) dv/trk/tb/run_all.sh 2>&1 | tee $(BUILD)/results/trk_top.log; true
	@echo "trk_top: $$(tail -1 $(BUILD)/results/trk_top.log)" >> $(BUILD)/results/trk_top.log

trk-case-%:
	@test -x $(TRK_TB)/Vtb_trk_top || $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory trk-tb-build
	$(TRK_RUN) dv/trk/tb/run_case.sh $*

# Mutant rows outside the three unit benches run a short list of top-level cases. This
# testbench build keeps one object per generated file, so a mutated copy compiles only
# the one or two files its fault changes and finds the rest in the compiler cache, which
# dv/mutants/run.sh fills with an unmutated build before the rows start.
TRK_MUTANT_TB := $(BUILD)/trk_mutant_tb
TRK_MUTANT_CASES := trk_dup_off trk_lane_enable

.PHONY: trk-mutant-build trk-mutant-cases

trk-mutant-build:
	@mkdir -p $(TRK_MUTANT_TB)
	@rm -f $(TRK_MUTANT_TB)/Vtb_trk_top
	@{ verilator $(SIM_FLAGS) -Mdir $(TRK_MUTANT_TB) -f $(TRK_F) -f $(TRK_SVA_F) $(TRK_MACROS) -f dv/trk/tb/tb_trk.f --top-module tb_trk_top \
	  && $(call SIM_CXX,$(TRK_MUTANT_TB),tb_trk_top,OPT_FAST=$(TB_OPT)); } > $(TRK_MUTANT_TB)/build.log 2>&1 \
	  || { tail -40 $(TRK_MUTANT_TB)/build.log; echo "track trigger testbench not built, see $(TRK_MUTANT_TB)/build.log"; exit 1; }

trk-mutant-cases:
	@mkdir -p $(BUILD)/results
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory trk-mutant-build \
	  || { echo "trk_top: 0 passed, 1 failed (build)" > $(BUILD)/results/trk_mutant.log; exit 0; }
	JOBS=$(JOBS) TRK_SIMULATOR=$(TRK_MUTANT_TB)/Vtb_trk_top TRK_CASE_DIR=$(BUILD)/trk_mutant_cases \
	  dv/trk/tb/run_all.sh $(TRK_MUTANT_CASES:%=dv/tests/cases/trk/%.json) 2>&1 | tee $(BUILD)/results/trk_mutant.log; true
	@echo "trk_top: $$(tail -1 $(BUILD)/results/trk_mutant.log)" >> $(BUILD)/results/trk_mutant.log
