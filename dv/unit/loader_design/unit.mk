# ============================================================================
# unit.mk : policy loader with the ACL engine, directed checks
# ============================================================================

UNIT_TESTS += test-loader-design

LOADER_DESIGN_BUILD := $(BUILD)/loader_design
LOADER_DESIGN_FILES := dv/unit/loader_design/files.f

test-loader-design:
	@mkdir -p $(LOADER_DESIGN_BUILD)
	set -o pipefail; for size in full layout; do \
	  $(call sim_run,$(LOADER_DESIGN_FILES),tb_loader_design_$$size,$(SEED),) 2>&1 \
	    | tee $(LOADER_DESIGN_BUILD)/sim_$$size.log || exit 1; \
	  grep -q "^PASS: loader_design_$$size$$" $(LOADER_DESIGN_BUILD)/sim_$$size.log || exit 1; \
	done
	set -o pipefail; $(call sim_run,$(LOADER_DESIGN_FILES),tb_loader_design_layout,$(SEED),+path_to_accept) 2>&1 \
	  | tee $(LOADER_DESIGN_BUILD)/sim_layout_path_to_accept.log
	grep -q "^PASS: loader_design_layout$$" $(LOADER_DESIGN_BUILD)/sim_layout_path_to_accept.log
