# ============================================================================
# gate_level.mk : layout-size netlist under the top-level testbench
# ============================================================================

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(SYNTH_LAYOUT_BUILD)/$(TOP).v
GATE_FILES   := dv/top/gate_level.f

# Typical-corner RVT cell models of the platform. Each file is named, so that
# a missing one stops the run instead of leaving cells unresolved.
ASAP7_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := \
  $(ASAP7_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(ASAP7_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(ASAP7_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(ASAP7_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(ASAP7_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  $(ASAP7_CELL_DIR)/empty.v

# Zero-delay cells (-nospecify) and the simulator's four-state start: no
# random or zero initial values are given, so every flop begins at X.
GATE_SIM_ARGS := $(foreach f,$(GATE_CELL_MODELS),-v $(f)) -nospecify +define+VFW_LAYOUT

# Threads of one netlist run
GATE_THREADS ?= 2

# The netlist runs keep the simulator's default build threads, since the
# single build thread of the other runs was not timed on a netlist compile
gate-level-test gate-level-xstart gate-level-xstart-fault: SIM_BUILD_THREADS :=

# $(call gate_run,LOG,SEED,TEST,EXTRA,NETLIST): one test on a netlist, with
# its figures, exit and run time printed
gate_run = mkdir -p $(GATE_BUILD); \
  for f in $(5) $(GATE_CELL_MODELS); do \
    [ -f $$f ] || { echo "gate $(1): missing $$f"; exit 1; }; done; \
  start=$$(date +%s); \
  $(call sim_run,$(GATE_FILES),$(TOP_TB),$(2),$(5) $(GATE_SIM_ARGS) --threads $(GATE_THREADS) \
    +TEST=$(3) $(4)) > $(GATE_BUILD)/$(1).log 2>&1; \
  rc=$$?; \
  grep -E $(TOP_FIGURES)'|^CYCLES:|^XSTART' $(GATE_BUILD)/$(1).log; \
  echo "gate $(1): exit $$rc in $$(( $$(date +%s) - start )) s, log $(GATE_BUILD)/$(1).log"

# $(call gate_sim,LOG,SEED,TEST,PASS_NAME,EXTRA): one test on the netlist. It
# passes on a zero exit, the test's own PASS line and the X-start checker's
# pass line.
gate_sim = $(call gate_run,$(1),$(2),$(3),$(5),$(GATE_NETLIST)); \
  [ $$rc -eq 0 ] && grep -q '^PASS: $(4)$$' $(GATE_BUILD)/$(1).log && \
    grep -q '^XSTART PASS: ' $(GATE_BUILD)/$(1).log

# The netlist is rebuilt when a source, the constraints or the script change
$(GATE_NETLIST): $(SYNTH_SOURCES) $(RTL_F) $(MACRO_F) syn/vfw.sdc tools/synth_engine.tcl
	$(MAKE) synth-layout

.PHONY: gate-level gate-level-test gate-level-xstart gate-level-xstart-fault

gate-level: gate-level-test gate-level-xstart gate-level-xstart-fault

# Forwarding, stateful lookups and register writes, as top-layout-classify
gate-level-test: $(GATE_NETLIST)
	@$(call gate_sim,classify,3,classify,classify,)

# Frames and a register access in the first cycle after a reset, from X, with
# every control output checked from the first clock edge in reset
gate-level-xstart: $(GATE_NETLIST)
	@$(call gate_sim,xstart,8,first_cycle,first_cycle,+ROUNDS=1 +XSTART_CYCLES=500)

# Deliberate test bug on a copy of the netlist: the register read state loses
# its reset. The target passes only when the X-start check reports unknown
# control outputs and the run fails.
GATE_FAULT_NETLIST := $(GATE_BUILD)/fault/$(TOP).v

gate-level-xstart-fault: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)/fault
	@python3 dv/top/netlist_fault.py $(GATE_NETLIST) u_csr.read_state_q -o $(GATE_FAULT_NETLIST)
	@$(call gate_run,xstart-fault,8,first_cycle,+ROUNDS=1 +XSTART_CYCLES=500 +WATCHDOG=20000,$(GATE_FAULT_NETLIST)); \
	  [ $$rc -ne 0 ] && grep -q '^XSTART FAIL: unknown outputs' $(GATE_BUILD)/xstart-fault.log && \
	  grep -q 'xstart: s_axil_\(arready\|rvalid\) is x' $(GATE_BUILD)/xstart-fault.log
