# ============================================================================
# unit.mk : packet buffer unit test
# ============================================================================

UNIT_TESTS += test-pkt_buf test-pkt_buf-lane8

PKT_BUF_BUILD := $(BUILD)/pkt_buf
PKT_BUF_FILES := dv/unit/pkt_buf/files.f

test-pkt_buf:
	@mkdir -p $(PKT_BUF_BUILD)
	set -o pipefail; $(call sim_run,$(PKT_BUF_FILES),tb_pkt_buf,$(SEED),) 2>&1 | tee $(PKT_BUF_BUILD)/sim.log
	grep -q "^PASS: test-pkt_buf" $(PKT_BUF_BUILD)/sim.log
	set -o pipefail; $(call sim_run_random,$(PKT_BUF_FILES),tb_pkt_buf,7,vfw_pkt_buf,) 2>&1 | tee $(PKT_BUF_BUILD)/sim_random.log
	grep -q "^PASS: test-pkt_buf" $(PKT_BUF_BUILD)/sim_random.log

# The same with eight lane output entries in place of six
PKT_BUF_LANE8 := +define+VFW_LANE_OUT_ENTRIES=8

test-pkt_buf-lane8:
	@mkdir -p $(PKT_BUF_BUILD)
	set -o pipefail; $(call sim_run,$(PKT_BUF_FILES),tb_pkt_buf,$(SEED),$(PKT_BUF_LANE8)) 2>&1 | tee $(PKT_BUF_BUILD)/sim_lane8.log
	grep -q "^PASS: test-pkt_buf" $(PKT_BUF_BUILD)/sim_lane8.log
	set -o pipefail; $(call sim_run_random,$(PKT_BUF_FILES),tb_pkt_buf,7,vfw_pkt_buf,$(PKT_BUF_LANE8)) 2>&1 | tee $(PKT_BUF_BUILD)/sim_lane8_random.log
	grep -q "^PASS: test-pkt_buf" $(PKT_BUF_BUILD)/sim_lane8_random.log
