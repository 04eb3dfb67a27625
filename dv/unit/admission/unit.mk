# ============================================================================
# unit.mk : admission unit test
# ============================================================================

UNIT_TESTS += test-admission

ADMISSION_BUILD     := $(BUILD)/admission
ADMISSION_FILES     := dv/unit/admission/files.f
ADMISSION_VERILATOR := $(ADMISSION_BUILD)/verilator

# $(call admission_check,LOG): the run printed its PASS line
admission_check = grep -q "^PASS: test-admission$$" $(1)

test-admission:
	@mkdir -p $(ADMISSION_BUILD)
	set -o pipefail; for seed in 1 2 3; do \
	  $(call sim_run,$(ADMISSION_FILES),tb_admission,$$seed,) > $(ADMISSION_BUILD)/sim_$$seed.log 2>&1 || exit 1; \
	  echo "admission full size, seed $$seed"; tail -n 2 $(ADMISSION_BUILD)/sim_$$seed.log; \
	  $(call admission_check,$(ADMISSION_BUILD)/sim_$$seed.log) || exit 1; \
	done
	set -o pipefail; $(call sim_run,$(ADMISSION_FILES),tb_admission,4,-D VFW_LAYOUT) \
	  > $(ADMISSION_BUILD)/sim_layout_4.log 2>&1
	@echo "admission layout size, seed 4"
	$(call admission_check,$(ADMISSION_BUILD)/sim_layout_4.log)
	set -o pipefail; $(call sim_run_random,$(ADMISSION_FILES),tb_admission,7,vfw_admission,) \
	  > $(ADMISSION_BUILD)/sim_random_7.log 2>&1
	@echo "admission from a random start state, seed 7"
	$(call admission_check,$(ADMISSION_BUILD)/sim_random_7.log)
	@rm -rf $(ADMISSION_VERILATOR)
	@mkdir -p $(ADMISSION_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-initial unique -j 2 --Mdir $(ADMISSION_VERILATOR) -f $(ADMISSION_FILES) \
	  --top-module tb_admission -o tb_admission > $(ADMISSION_VERILATOR)/build.log 2>&1
	set -o pipefail; for seed in 1 2; do \
	  $(ADMISSION_VERILATOR)/tb_admission +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(ADMISSION_VERILATOR)/run_$$seed.log 2>&1 || exit 1; \
	  echo "admission under Verilator, seed $$seed"; \
	  $(call admission_check,$(ADMISSION_VERILATOR)/run_$$seed.log) || exit 1; \
	done
