# ============================================================================
# synth.mk : full-size synthesis and its area report
# ============================================================================

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_BUILD   := $(BUILD)/synth

# Slow corner, RVT. The sequential library comes first because the first
# Liberty file sets the time unit.
SYNTH_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_MACRO_LIBS := $(foreach f,$(shell cat $(MACRO_F)),\
  $(ASAP7_LIB_DIR)/$(basename $(notdir $(f))).lib)

SYNTH_LIB_ARGS := $(foreach f,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),--lib $(f))
SYNTH_BOXES    := $(foreach f,$(shell cat $(MACRO_F)),--blackbox $(basename $(notdir $(f))))

SYNTH_MACROS  := $(foreach f,$(shell cat $(MACRO_F)),$(basename $(notdir $(f))))
SYNTH_SOURCES := $(shell cat $(MACRO_F) $(RTL_F))

# $(call synth_engine,FOLDER,MODE,DEFINES): the whole engine by the script,
# with the worst endpoints in the log
synth_engine = mkdir -p $(1) && \
  $(GATESYN) tools/synth_engine.tcl $(TOP) $(1) syn/vfw.sdc "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
    "$(SYNTH_MACROS)" "$(SYNTH_SOURCES)" $(JOBS) $(2) "$(3)" > $(1)/synth.log 2>&1 && \
  $(GATESYN) counts $(SYNTH_LIB_ARGS) --top $(TOP) -o $(1)/counts.txt \
    $(1)/$(TOP).v > $(1)/counts.log 2>&1 && \
  grep "\[FLOW-04[06]\]" $(1)/synth.log

.PHONY: synth synth-layout synth-units synth-acl synth-lookup synth-tcp synth-events synth-rule_counters \
        synth-csr synth-counters synth-sweeper
# Cell and SRAM caps, then the clock
synth:
	$(call synth_engine,$(SYNTH_BUILD),flat)
	python3 syn/area_report.py $(SYNTH_BUILD)/counts.txt --netlist $(SYNTH_BUILD)/$(TOP).v
	python3 tools/synth_clock.py $(SYNTH_BUILD)/synth.log

# The layout size (256 rules, 2,048 slots), whose netlist the gate-level runs
# take. The caps of the requirements hold for the full size and are not
# checked here.
SYNTH_LAYOUT_BUILD := $(SYNTH_BUILD)/layout

synth-layout:
	$(call synth_engine,$(SYNTH_LAYOUT_BUILD),flat,VFW_LAYOUT)
	python3 syn/area_report.py $(SYNTH_LAYOUT_BUILD)/counts.txt \
	  --netlist $(SYNTH_LAYOUT_BUILD)/$(TOP).v --no-caps

# Cells of each unit, from a build that keeps the unit borders in the names
synth-units:
	$(call synth_engine,$(SYNTH_BUILD)/units,units)
	python3 syn/area_report.py $(SYNTH_BUILD)/units/counts.txt \
	  --netlist $(SYNTH_BUILD)/units/$(TOP).v --units --no-caps

synth-acl:
	mkdir -p $(SYNTH_BUILD)/acl
	$(GATESYN) --top vfw_acl $(SYNTH_LIB_ARGS) $(SYNTH_BOXES) --sdc syn/vfw.sdc \
	  --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --threads $(JOBS) \
	  -o $(SYNTH_BUILD)/acl/vfw_acl.v -f $(MACRO_F) -f rtl/vfw_acl.f \
	  > $(SYNTH_BUILD)/acl/synth.log 2>&1
	$(GATESYN) counts $(SYNTH_LIB_ARGS) --top vfw_acl -o $(SYNTH_BUILD)/acl/counts.txt \
	  $(SYNTH_BUILD)/acl/vfw_acl.v > $(SYNTH_BUILD)/acl/counts.log 2>&1
	python3 syn/area_report.py $(SYNTH_BUILD)/acl/counts.txt
	python3 tools/synth_clock.py $(SYNTH_BUILD)/acl/synth.log

# One unit alone at full size, from its own file list, with its area report:
# $(call synth_alone,TOP,FILELIST)
synth_alone = mkdir -p $(SYNTH_BUILD)/$(1) && \
  $(GATESYN) --top $(1) $(SYNTH_LIB_ARGS) $(SYNTH_BOXES) --sdc syn/vfw.sdc \
    --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
    --dont-use 'SDF*' --dont-use 'ICG*' --threads $(JOBS) \
    -o $(SYNTH_BUILD)/$(1)/$(1).v -f $(MACRO_F) -f $(2) > $(SYNTH_BUILD)/$(1)/synth.log 2>&1 && \
  grep "\[FLOW-040\]" $(SYNTH_BUILD)/$(1)/synth.log && \
  $(GATESYN) counts $(SYNTH_LIB_ARGS) --top $(1) -o $(SYNTH_BUILD)/$(1)/counts.txt \
    $(SYNTH_BUILD)/$(1)/$(1).v > $(SYNTH_BUILD)/$(1)/counts.log 2>&1 && \
  python3 syn/area_report.py $(SYNTH_BUILD)/$(1)/counts.txt && \
  python3 tools/synth_clock.py $(SYNTH_BUILD)/$(1)/synth.log

synth-events:
	$(call synth_alone,vfw_events,rtl/vfw_events.f)

synth-rule_counters:
	$(call synth_alone,vfw_rule_counters,rtl/vfw_rule_counters.f)

synth-csr:
	$(call synth_alone,vfw_csr,rtl/vfw_csr.f)

synth-counters:
	$(call synth_alone,vfw_counters,rtl/vfw_counters.f)

synth-sweeper:
	$(call synth_alone,vfw_sweeper,rtl/vfw_sweeper.f)

# Lookup core alone, with every module kept, so that the cell table of the
# statistics file gives each unit's share
synth-lookup:
	mkdir -p $(SYNTH_BUILD)/lookup
	$(GATESYN) --top vfw_lookup $(SYNTH_LIB_ARGS) $(SYNTH_BOXES) --sdc syn/vfw.sdc \
	  --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --threads $(JOBS) --hierarchical \
	  --stat $(SYNTH_BUILD)/lookup/stat.txt \
	  -o $(SYNTH_BUILD)/lookup/vfw_lookup.v -f $(MACRO_F) -f $(RTL_F) \
	  > $(SYNTH_BUILD)/lookup/synth.log 2>&1
	$(GATESYN) counts $(SYNTH_LIB_ARGS) --top vfw_lookup -o $(SYNTH_BUILD)/lookup/counts.txt \
	  $(SYNTH_BUILD)/lookup/vfw_lookup.v > $(SYNTH_BUILD)/lookup/counts.log 2>&1
	python3 syn/area_report.py $(SYNTH_BUILD)/lookup/counts.txt
	python3 tools/synth_clock.py $(SYNTH_BUILD)/lookup/synth.log

# TCP step between its registers, as the forwarded state stage holds it. Both
# slacks must be met: the estimate of the layout (FLOW-040) and the worst
# slack before repair. A second build for speed shows the shortest period the
# logic reaches, because the balanced build spends spare time on area.
SYNTH_THREADS      ?= 4
TCP_TIMING_SOURCES := $(shell cat rtl/vfw_tcp_tracker.f) dv/unit/tcp/tcp_step_timing.sv

synth-tcp:
	mkdir -p $(SYNTH_BUILD)/tcp
	$(GATESYN) tools/synth_unit.tcl tcp_step_timing $(SYNTH_BUILD)/tcp syn/vfw.sdc \
	  "$(SYNTH_CELL_LIBS)" "$(TCP_TIMING_SOURCES)" $(SYNTH_THREADS) \
	  > $(SYNTH_BUILD)/tcp/synth.log 2>&1
	grep "\[FLOW-040\]" $(SYNTH_BUILD)/tcp/synth.log
	grep "^unit worst slack" $(SYNTH_BUILD)/tcp/synth.log
	grep -q "\[FLOW-040\].* is met with" $(SYNTH_BUILD)/tcp/synth.log
	grep -q "^unit worst slack [0-9]" $(SYNTH_BUILD)/tcp/synth.log
	mkdir -p $(SYNTH_BUILD)/tcp/speed
	$(GATESYN) tools/synth_unit.tcl tcp_step_timing $(SYNTH_BUILD)/tcp/speed syn/vfw.sdc \
	  "$(SYNTH_CELL_LIBS)" "$(TCP_TIMING_SOURCES)" $(SYNTH_THREADS) speed \
	  > $(SYNTH_BUILD)/tcp/speed/synth.log 2>&1
	grep "\[FLOW-040\]" $(SYNTH_BUILD)/tcp/speed/synth.log
