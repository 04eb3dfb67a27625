# ============================================================================
# top.mk : engine top-level tests
# ============================================================================

TOP_BUILD    := $(BUILD)/top
TOP_FILES    := dv/top/files.f
TOP_TB       := vfw_tb
TOP_SELFTEST := dv/top/selftest.f
TOP_CHECK    := dv/top/files_check.f

# Figures printed by the tests, copied from each log to the make output
TOP_FIGURES := '^(LINE_RATE|LATENCY|CLASSIFY|RX_ERROR|HOST|BUFFER|OVERLOAD|RESET_BOUNDARY|REGISTERS|PARSE_CASES|SELFTEST|FLOOD|LOAD|COMMIT|OCCUPANCY|ACL_RANDOM|DROP_SWEEP|TABLE):'

# Extra plusargs for every test, for example +MODEL_ONLY=1
TOP_ARGS ?=

# Seed override for runs by hand (make TOP_SEED=N top-...). It replaces the
# target's own seed and adds -seedN to the log name, so the CI seeds and
# their logs are untouched while it is unset.
TOP_SEED ?=
top_seed = $(if $(TOP_SEED),$(TOP_SEED),$(1))
top_log  = $(1)$(if $(TOP_SEED),-seed$(TOP_SEED))
top_file = $(TOP_BUILD)/$(call top_log,$(1)).log

# $(call top_finish,LOG,PASS_NAME): after a run whose exit is in rc, print
# its exit and last lines, and pass only on a zero exit and the test's own
# PASS line
top_finish = echo "top $(call top_log,$(1)): exit $$rc, log $(call top_file,$(1))"; \
  tail -n 2 $(call top_file,$(1)); \
  [ $$rc -eq 0 ] && grep -q '^PASS: $(2)$$' $(call top_file,$(1))

# $(call top_run,FILES,LOG,SEED,TEST,PASS_NAME,EXTRA): one test of a file
# list, with its figures
top_run = mkdir -p $(TOP_BUILD); \
  $(call sim_run,$(1),$(TOP_TB),$(call top_seed,$(3)),+TEST=$(4) $(6) $(TOP_ARGS)) \
    > $(call top_file,$(2)) 2>&1; \
  rc=$$?; grep -E $(TOP_FIGURES) $(call top_file,$(2)); \
  $(call top_finish,$(2),$(5))

# $(call top_sim,LOG,SEED,TEST,PASS_NAME,EXTRA): run one test and keep its log
top_sim = $(call top_run,$(TOP_FILES),$(1),$(2),$(3),$(4),$(5))

# The same with the tracker merge checker bound in. Its properties cost more
# than twice the simulation time of a top-level run, so the simulator binds
# it only in the tests that drive the sweeper's lock, release and attach
# ports hardest.
top_sim_check = $(call top_run,$(TOP_CHECK),$(1),$(2),$(3),$(4),$(5))

top_sim_random = mkdir -p $(TOP_BUILD); \
  $(call sim_run_random,$(TOP_FILES),$(TOP_TB),$(call top_seed,$(2)),vfw_top,+TEST=$(3) $(5)) \
    > $(call top_file,$(1)) 2>&1; \
  rc=$$?; $(call top_finish,$(1),$(4))

# ============================================================================
# Testbench self-check (no engine)
# ============================================================================

top-selftest:
	@mkdir -p $(TOP_BUILD); \
	  $(call sim_run,$(TOP_SELFTEST),vfw_tb_selftest,1,) > $(TOP_BUILD)/selftest.log 2>&1; \
	  rc=$$?; grep -E $(TOP_FIGURES) $(TOP_BUILD)/selftest.log; tail -n 2 $(TOP_BUILD)/selftest.log; \
	  [ $$rc -eq 0 ] && grep -q '^PASS: top_selftest$$' $(TOP_BUILD)/selftest.log

# ============================================================================
# Datapath tests
# ============================================================================

TOP_LINE_RATE_SIZES := 64 66 129 153 1518 9216
TOP_LINE_RATE       := $(addprefix top-line-rate-,$(TOP_LINE_RATE_SIZES))
TOP_RANDOM          := top-random-11 top-random-12 top-random-13

$(TOP_LINE_RATE): top-line-rate-%:
	@$(call top_sim,line-rate-$*,1,line_rate,line_rate_$*,+WIRE=$* +WATCHDOG=400000)

# Sizes of 64 to 9,216 bytes mixed, both TX MACs ready at every cycle
top-line-rate-mixed:
	@$(call top_sim,line-rate-mixed,5,line_rate,line_rate_mixed,+RANDOM_SIZES=1 +TX_UNPACED=1 +GAP=6)

top-tx-pause:
	@$(call top_sim,tx-pause,2,tx_pause,tx_pause,)

top-classify:
	@$(call top_sim_check,classify,3,classify,classify,)

top-vlan-zone:
	@$(call top_sim,vlan-zone,4,vlan_zone,vlan_zone,)

top-rx-error:
	@$(call top_sim,rx-error,5,rx_error,rx_error,)

top-host-backpressure:
	@$(call top_sim,host-backpressure,6,host_backpressure,host_backpressure,)

top-reset-traffic:
	@$(call top_sim,reset-traffic,7,reset_traffic,reset_traffic,)

top-first-cycle:
	@$(call top_sim,first-cycle,8,first_cycle,first_cycle,)

# The first two rounds only (60 and 360-byte frames)
top-first-cycle-short:
	@$(call top_sim,first-cycle-short,8,first_cycle,first_cycle,+ROUNDS=2)

# The first round only: a 60-byte frame, which needs one page, on each port
# and a register write and read, all in the first cycle after reset
top-first-cycle-access:
	@$(call top_sim,first-cycle-access,8,first_cycle,first_cycle,+ROUNDS=1)

top-buffer-pressure:
	@$(call top_sim,buffer-pressure,12,buffer_pressure,buffer_pressure,)

# The same with eight lane output entries in place of six
top-buffer-pressure-lane8:
	@$(call top_sim,buffer-pressure-lane8,12,buffer_pressure,buffer_pressure,+define+VFW_LANE_OUT_ENTRIES=8)

top-parse-cases:
	@$(call top_sim,parse-cases,13,parse_cases,parse_cases,)

top-error-storm:
	@$(call top_sim,error-storm,14,error_storm,error_storm,)

top-buffer-reserve:
	@$(call top_sim,buffer-reserve,15,buffer_reserve,buffer_reserve,)

top-reset-mid-frame:
	@$(call top_sim,reset-mid-frame,1,reset_mid_frame,reset_mid_frame,)

top-overload:
	@$(call top_sim,overload,17,overload,overload,+WATCHDOG=400000)

top-reset-boundary:
	@$(call top_sim,reset-boundary,18,reset_boundary,reset_boundary,)

top-buffer-pages:
	@$(call top_sim,buffer-pages,19,buffer_pages,buffer_pages,)

top-registers:
	@$(call top_sim,registers,10,registers,registers,)

# The layout build (256 rules, 2,048 slots) through the same tests
top-layout-registers:
	@$(call top_sim,layout-registers,10,registers,registers,+define+VFW_LAYOUT)

top-layout-classify:
	@$(call top_sim,layout-classify,3,classify,classify,+define+VFW_LAYOUT)

top-reset-access:
	@$(call top_sim,reset-access,20,reset_access,reset_access,)

top-random-init:
	@$(call top_sim_random,random-init,9,smoke,smoke,)

# Further random starts. Twelve run in make ci, and the sweep runs all
# thirty seeds from 101 to 130.
TOP_RANDOM_INIT_SEEDS := 101 102 103 104 105 106 107 108 112 116 118 120
TOP_RANDOM_INIT_CI    := $(addprefix top-random-init-,$(TOP_RANDOM_INIT_SEEDS))
TOP_RANDOM_INIT_SWEEP := $(addprefix top-random-init-,101 102 103 104 105 106 107 108 109 110 \
                           111 112 113 114 115 116 117 118 119 120 121 122 123 124 125 126 127 \
                           128 129 130)

$(TOP_RANDOM_INIT_SWEEP): top-random-init-%:
	@$(call top_sim_random,random-init-$*,$*,smoke,smoke,)

top-random-init-sweep: $(TOP_RANDOM_INIT_SWEEP)

$(TOP_RANDOM): top-random-%:
	@$(call top_sim,random-$*,$*,random,random,)

# ============================================================================
# Lookup path: first tests and flow-state model cases
# ============================================================================

TOP_FLOW_CASES := $(addprefix top-flow-case-,1 2 3 4 5 6 7 8 9)
TOP_LOOKUP     := top-syn-ack-early top-fcs-segment top-commit-in-flight top-table-full \
                  top-both-directions top-tcp-bidir top-flush-traffic top-syn-flood \
                  $(TOP_FLOW_CASES)

top-syn-ack-early:
	@$(call top_sim,syn-ack-early,21,syn_ack_early,syn_ack_early,)

top-fcs-segment:
	@$(call top_sim,fcs-segment,22,fcs_segment,fcs_segment,)

top-commit-in-flight:
	@$(call top_sim,commit-in-flight,23,commit_in_flight,commit_in_flight,)

top-table-full:
	@$(call top_sim,table-full,24,table_full,table_full,)

top-both-directions:
	@$(call top_sim,both-directions,25,both_directions,both_directions,)

top-tcp-bidir:
	@$(call top_sim,tcp-bidir,26,tcp_bidir,tcp_bidir,)

top-flush-traffic:
	@$(call top_sim,flush-traffic,27,flush_traffic,flush_traffic,)

top-syn-flood:
	@$(call top_sim_check,syn-flood,28,syn_flood,syn_flood,)

# The cases of the flow-state models, one target each
$(TOP_FLOW_CASES): top-flow-case-%:
	@$(call top_sim,flow-case-$*,3$*,flow_cases,flow_case_$*,+CASE=$*)

# ============================================================================
# Lookup path at line rate, under floods and commits
# ============================================================================

TOP_HIT_LINE_RATE := $(addprefix top-hit-line-rate-,$(TOP_LINE_RATE_SIZES))
TOP_ACL_RANDOM    := top-acl-random-41 top-acl-random-42 top-acl-random-43
TOP_LOOKUP_NEW    := $(TOP_HIT_LINE_RATE) top-hit-line-rate-mixed top-hit-behind-syn \
                     $(TOP_ACL_RANDOM) top-hash-key top-drop-sweep top-loader-status \
                     top-loader-rows

# Connections in both families and directions set up first, then every frame a hit
$(TOP_HIT_LINE_RATE): top-hit-line-rate-%:
	@$(call top_sim,hit-line-rate-$*,5$*,hit_line_rate,hit_line_rate_$*,+WIRE=$*)

top-hit-line-rate-mixed:
	@$(call top_sim,hit-line-rate-mixed,51,hit_line_rate,hit_line_rate_mixed,+RANDOM_SIZES=1)

top-hit-behind-syn:
	@$(call top_sim,hit-behind-syn,52,hit_behind_syn,hit_behind_syn,)

$(TOP_ACL_RANDOM): top-acl-random-%:
	@$(call top_sim,acl-random-$*,$*,acl_random,acl_random,+WATCHDOG=600000)

top-hash-key:
	@$(call top_sim,hash-key,53,hash_key,hash_key,)

top-drop-sweep:
	@$(call top_sim,drop-sweep,54,drop_sweep,drop_sweep,)

top-loader-status:
	@$(call top_sim,loader-status,55,loader_status,loader_status,)

top-loader-rows:
	@$(call top_sim,loader-rows,56,loader_rows,loader_rows,+WATCHDOG=1200000)

# ============================================================================
# Verilator build of the same testbench
# ============================================================================

TOP_VERILATOR := $(TOP_BUILD)/verilator

top-verilator:
	@mkdir -p $(TOP_VERILATOR)
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --timescale 1ns/1ps --assert -j $(JOBS) --Mdir $(TOP_VERILATOR)/selftest \
	  -f $(TOP_SELFTEST) --top-module vfw_tb_selftest -o vfw_tb_selftest \
	  > $(TOP_VERILATOR)/selftest-build.log 2>&1
	$(TOP_VERILATOR)/selftest/vfw_tb_selftest +verilator+seed+1 > $(TOP_VERILATOR)/selftest.log 2>&1
	grep -q '^PASS: top_selftest$$' $(TOP_VERILATOR)/selftest.log
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --timescale 1ns/1ps --assert --coverage-line --coverage-user -j $(JOBS) \
	  --Mdir $(TOP_VERILATOR)/tb -f $(TOP_FILES) --top-module $(TOP_TB) -o vfw_tb \
	  > $(TOP_VERILATOR)/tb-build.log 2>&1
	$(TOP_VERILATOR)/tb/vfw_tb +TEST=classify +verilator+seed+3 \
	  +verilator+coverage+file+$(TOP_VERILATOR)/classify.dat > $(TOP_VERILATOR)/classify.log 2>&1
	grep -q '^PASS: classify$$' $(TOP_VERILATOR)/classify.log

# Known failing, each with its reason in doc/known_issues.rst
TOP_KNOWN_FAILING :=

TOP_LOOKUP_PASSING := $(filter-out $(TOP_KNOWN_FAILING),$(TOP_LOOKUP) $(TOP_LOOKUP_NEW))

test-top-known-failing: $(TOP_KNOWN_FAILING)

.PHONY: top-selftest top-line-rate-mixed top-tx-pause top-classify top-vlan-zone \
        top-parse-cases top-rx-error top-error-storm top-host-backpressure \
        top-buffer-pressure top-buffer-pressure-lane8 top-buffer-reserve top-buffer-pages \
        top-overload top-reset-traffic top-reset-mid-frame top-reset-boundary top-first-cycle \
        top-first-cycle-short top-first-cycle-access top-registers top-random-init \
        top-layout-registers top-layout-classify top-reset-access \
        top-verilator test-top-known-failing $(TOP_LOOKUP) $(TOP_LINE_RATE) $(TOP_RANDOM) \
        $(TOP_LOOKUP_NEW) $(TOP_RANDOM_INIT_SWEEP) top-random-init-sweep

TOP_TESTS += top-selftest $(TOP_LINE_RATE) top-line-rate-mixed top-tx-pause top-classify \
             top-vlan-zone top-parse-cases top-rx-error top-error-storm top-host-backpressure \
             top-buffer-pressure top-buffer-pressure-lane8 top-buffer-reserve top-buffer-pages \
             top-overload top-reset-traffic top-reset-mid-frame top-reset-boundary top-first-cycle \
             top-first-cycle-short top-first-cycle-access top-registers \
             top-reset-access top-layout-registers top-layout-classify top-random-init \
             $(TOP_RANDOM_INIT_CI) $(TOP_RANDOM) $(TOP_LOOKUP_PASSING)

# Further test groups, each with its own targets and known-failing list
-include $(filter-out dv/top/top.mk,$(sort $(wildcard dv/top/*.mk)))
