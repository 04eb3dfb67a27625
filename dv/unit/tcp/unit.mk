# ============================================================================
# unit.mk : TCP tracker prep and step unit test
# ============================================================================

UNIT_TESTS += test-tcp

TCP_BUILD := $(BUILD)/tcp
TCP_FILES := dv/unit/tcp/files.f
TCP_SEEDS := 1 2 3

test-tcp:
	@mkdir -p $(TCP_BUILD)
	set -o pipefail; for seed in $(TCP_SEEDS); do \
	  $(call sim_run,$(TCP_FILES),tb_tcp,$$seed,+SEED=$$seed) 2>&1 | tee $(TCP_BUILD)/sim_$$seed.log || exit 1; \
	  grep -q "^PASS: test-tcp" $(TCP_BUILD)/sim_$$seed.log || exit 1; \
	  grep -q "^[0-9]* passed, 0 failed" $(TCP_BUILD)/sim_$$seed.log || exit 1; \
	done
	set -o pipefail; $(call sim_run_random,$(TCP_FILES),tb_tcp,7,vfw_tcp_prep,+SEED=7) 2>&1 \
	  | tee $(TCP_BUILD)/sim_random_7.log
	grep -q "^PASS: test-tcp" $(TCP_BUILD)/sim_random_7.log
	grep -q "^[0-9]* passed, 0 failed" $(TCP_BUILD)/sim_random_7.log

# The same testbench under Verilator, with line coverage
TCP_VERILATOR := $(TCP_BUILD)/verilator

test-tcp-verilator:
	@rm -rf $(TCP_VERILATOR)
	@mkdir -p $(TCP_VERILATOR)
	verilator --binary --timing --assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  -Wno-TIMESCALEMOD --coverage-line -j $(JOBS) --Mdir $(TCP_VERILATOR) \
	  -f $(TCP_FILES) --top-module tb_tcp -o tb_tcp > $(TCP_VERILATOR)/build.log 2>&1
	set -e; for seed in $(TCP_SEEDS); do \
	  $(TCP_VERILATOR)/tb_tcp +SEED=$$seed +verilator+coverage+file+$(TCP_VERILATOR)/cov_$$seed.dat \
	    > $(TCP_VERILATOR)/sim_$$seed.log 2>&1; \
	  grep -q "^PASS: test-tcp" $(TCP_VERILATOR)/sim_$$seed.log; \
	  grep -q "^[0-9]* passed, 0 failed" $(TCP_VERILATOR)/sim_$$seed.log; \
	  echo "test-tcp seed $$seed under Verilator: passed"; \
	done

.PHONY: test-tcp-verilator
