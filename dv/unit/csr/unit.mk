# ============================================================================
# unit.mk : register block and counters unit test
# ============================================================================

UNIT_TESTS += test-csr

CSR_BUILD := $(BUILD)/csr

test-csr:
	@mkdir -p $(CSR_BUILD)
	gcc -fsyntax-only -Wall -Wextra -Werror -std=c11 -pedantic -Isw dv/unit/csr/regs_check.c
	gcc -fsyntax-only -Wall -Wextra -Werror -std=c11 -pedantic -Isw dv/unit/csr/regs_dpi.c
	set -o pipefail; $(call sim_run,dv/unit/csr/files.f,tb_csr,$(SEED),--c-include sw dv/unit/csr/regs_dpi.c) 2>&1 \
	  | tee $(CSR_BUILD)/sim.log
	grep -q "^PASS: test-csr" $(CSR_BUILD)/sim.log
