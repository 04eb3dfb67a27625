# ============================================================================
# pnr.mk : unit layouts by gatesyn, laypnr and eqcheck
# ============================================================================

# Each unit is synthesized at the layout size by gatesyn, placed and routed
# by laypnr under the stock OpenROAD-flow-scripts, and its routed netlist is
# proved equal to its RTL by eqcheck. The layout config and the unit list
# stay in pnr/. These targets run outside CI.

include pnr/units.mk

PNR_BUILD  := $(BUILD)/pnr
PNR_CORES  ?= 3
PNR_CONFIG := $(abspath pnr/config.mk)
LAYPNR_EXE ?= $(shell command -v $(LAYPNR))

# The equivalence proof takes the slow corner's cells, which hold the same
# functions as the fast corner's
PNR_EQ_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Flags of a unit's top parameters
pnr_params = $(foreach p,$(PNR_PARAMS_$(1)),-G $(p))

# A unit with parts (PNR_PARTS_<unit>) is synthesized with the parts kept
# as modules, and pnr/cut_parts.py cuts them out before layout and puts
# them back into the routed netlist for the equivalence proof
pnr_keep = $(if $(PNR_PARTS_$(1)),$(foreach p,$(PNR_PARTS_$(1)),--keep $(p)) --keep-ports)
pnr_synth_out = $(PNR_BUILD)/$(1)/eq/in/$(if $(PNR_PARTS_$(1)),parts.v,synth.v)

# ============================================================================
# One unit
# ============================================================================

# $(call pnr_ref_whole,UNIT): the reference of the unit's whole RTL, macros
# as boxes
define pnr_ref_whole
$(GATESYN) ref --top vfw_$(1) -D VFW_LAYOUT $(call pnr_params,$(1)) \
  $(foreach f,$(PNR_EQ_LIBS),--lib $(f)) $(SYNTH_BOXES) \
  -o $(PNR_BUILD)/$(1)/eq/in/ref.v --findings $(PNR_BUILD)/$(1)/eq/ref.findings \
  -f $(MACRO_F) -f $(RTL_F) > $(PNR_BUILD)/$(1)/ref.log 2>&1
endef

# $(call pnr_ref_boxed,UNIT): the reference of the unit's own logic, with
# every part a black box compared at its pins. gatesyn refuses a black box
# that takes type parameters (SV-037), so the RTL is elaborated first with
# the hierarchy kept, which writes each part once for every set of its
# parameters and with none left, and the reference is read from that.
define pnr_ref_boxed
$(GATESYN) elab --top vfw_$(1) -D VFW_LAYOUT $(call pnr_params,$(1)) $(SYNTH_BOXES) \
  --keep-hier --no-params -o $(PNR_BUILD)/$(1)/eq/elab.sv -f $(MACRO_F) -f $(RTL_F) \
  > $(PNR_BUILD)/$(1)/elab.log 2>&1
python3 pnr/cut_parts.py kinds $(PNR_BUILD)/$(1)/eq/elab.sv vfw_$(1) $(PNR_PARTS_$(1)) \
  > $(PNR_BUILD)/$(1)/eq/boxes.txt
$(GATESYN) ref --top vfw_$(1) $(foreach f,$(PNR_EQ_LIBS),--lib $(f)) \
  $$(sed 's/^/--blackbox /' $(PNR_BUILD)/$(1)/eq/boxes.txt) \
  -o $(PNR_BUILD)/$(1)/eq/in/ref.v --findings $(PNR_BUILD)/$(1)/eq/ref.findings \
  $(PNR_BUILD)/$(1)/eq/elab.sv > $(PNR_BUILD)/$(1)/ref.log 2>&1
endef

# $(call pnr_unit,UNIT): synthesis, layout, equivalence and the figures. The
# equivalence checker runs in the unit's eq folder, with its inputs in eq/in.
# Each run takes a copy of the constraints and budgets at its start, so
# that a later make pnr-crossings does not change a run under way.
define pnr_unit
rm -rf $(PNR_BUILD)/$(1)
mkdir -p $(PNR_BUILD)/$(1)/eq/in
date +%s > $(PNR_BUILD)/$(1)/start.txt
git log -1 --format=%h -- rtl dv/macros > $(PNR_BUILD)/$(1)/rtl_commit.txt
git diff --quiet HEAD -- rtl dv/macros || echo modified >> $(PNR_BUILD)/$(1)/rtl_commit.txt
mkdir -p $(PNR_BUILD)/$(1)/sdc
cp syn/vfw.sdc syn/vfw_budgets.sdc $(PNR_BUILD)/$(1)/sdc
VFW_SDC_UNIT=$(1) VFW_SDC_DIR=$(abspath $(PNR_BUILD)/$(1)/sdc) $(GATESYN) --top vfw_$(1) -D VFW_LAYOUT \
  $(call pnr_params,$(1)) $(SYNTH_LIB_ARGS) $(SYNTH_BOXES) --sdc $(PNR_BUILD)/$(1)/sdc/vfw.sdc \
  --sdc-dir $(PNR_BUILD)/$(1)/sdc \
  --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' --threads $(PNR_CORES) \
  $(if $(filter $(1),$(PNR_BOXED)),,--stages $(PNR_BUILD)/$(1)/eq/in/stages) $(call pnr_keep,$(1)) \
  -o $(call pnr_synth_out,$(1)) -f $(MACRO_F) -f $(RTL_F) \
  > $(PNR_BUILD)/$(1)/synth.log 2>&1
$(if $(PNR_PARTS_$(1)),python3 pnr/cut_parts.py cut $(PNR_BUILD)/$(1)/eq/in/parts.v vfw_$(1) \
  $(PNR_BUILD)/$(1)/parts.json $(PNR_BUILD)/$(1)/eq/in/synth.v $(PNR_PARTS_$(1)) \
  > $(PNR_BUILD)/$(1)/cut.log 2>&1)
$(if $(filter $(1),$(PNR_BOXED)),$(call pnr_ref_boxed,$(1)),$(call pnr_ref_whole,$(1)))
date +%s > $(PNR_BUILD)/$(1)/synth_end.txt
-env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(1) PNR_SDC_DIR=$(abspath $(PNR_BUILD)/$(1)/sdc) \
  PNR_NETLIST=$(abspath $(PNR_BUILD)/$(1)/eq/in/synth.v) \
  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/flow) \
  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
  $(if $(PNR_CTS_ARGS_$(1)),CTS_ARGS='$(PNR_CTS_ARGS_$(1))') \
  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl) finish \
  > $(PNR_BUILD)/$(1)/flow.log 2>&1; echo $$? > $(PNR_BUILD)/$(1)/flow_rc.txt
date +%s > $(PNR_BUILD)/$(1)/flow_end.txt
$(if $(filter $(1),$(PNR_BOXED)),-python3 pnr/cut_parts.py boxed $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base/6_final.v \
  $(PNR_BUILD)/$(1)/eq/elab.sv vfw_$(1) $(PNR_BUILD)/$(1)/parts.json $(PNR_BUILD)/$(1)/eq/in/routed.v $(PNR_PARTS_$(1)) \
  >> $(PNR_BUILD)/$(1)/cut.log 2>&1,$(if $(PNR_PARTS_$(1)),-python3 pnr/cut_parts.py restore $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base/6_final.v \
  $(PNR_BUILD)/$(1)/eq/in/parts.v vfw_$(1) $(PNR_BUILD)/$(1)/parts.json $(PNR_BUILD)/$(1)/eq/in/routed.v \
  >> $(PNR_BUILD)/$(1)/cut.log 2>&1,-cp $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base/6_final.v $(PNR_BUILD)/$(1)/eq/in/routed.v))
python3 tools/pnr_job.py --top vfw_$(1) --libs "$(PNR_EQ_LIBS)" $(if $(filter $(1),$(PNR_BOXED)),--no-hints) \
  --threads $(PNR_CORES) -o $(PNR_BUILD)/$(1)/eq/job.yaml
-cd $(abspath $(PNR_BUILD)/$(1)/eq) && $(EQCHECK) --config job.yaml \
  > ../eq.log 2>&1; echo $$? > ../eq_rc.txt
date +%s > $(PNR_BUILD)/$(1)/eq_end.txt
python3 tools/pnr_figures.py $(PNR_BUILD)/$(1) $(1)
endef

PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))

# laypnr's tree builder spends skew on data paths unless a bound stops it.
# In the lookup state unit it gave the copy RAM's clock pins up to 140 ps
# less latency than the unit's registers (skew 179 ps), and the copy read
# address, which comes late from the tracker through the arbiter, then
# missed WC setup by 52 ps. That unit's tree keeps its skew within 60 ps.
PNR_CTS_ARGS_lookup_state := -sink_clustering_enable -repair_clock_nets -max_skew 60

# ============================================================================
# Paths across unit borders
# ============================================================================

# The engine at the layout size with every laid-out unit kept as a module
# of its own, without optimization over its borders, the paths through
# each unit and between units that no register cuts, the port budgets from
# them, and the sum of the budgets along every such path
PNR_KEPT := $(sort $(foreach u,$(PNR_UNITS),$(if $(filter top,$(u)),,vfw_$(u))))

pnr-crossings:
	mkdir -p $(PNR_BUILD)/crossings
	VFW_SDC_UNIT=top VFW_SDC_DIR=$(abspath syn) $(GATESYN) --top $(TOP) -D VFW_LAYOUT \
	  $(SYNTH_LIB_ARGS) $(SYNTH_BOXES) --sdc syn/vfw.sdc --sdc-dir syn --same-polarity --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
	  --dont-use 'SDF*' --dont-use 'ICG*' --threads $(PNR_CORES) \
	  $(foreach m,$(PNR_KEPT),--keep $(m)) --keep-ports \
	  -o $(PNR_BUILD)/crossings/kept.v -f $(MACRO_F) -f $(RTL_F) \
	  > $(PNR_BUILD)/crossings/synth.log 2>&1
	python3 pnr/crossings.py $(PNR_BUILD)/crossings/kept.v $(TOP) $(PNR_EQ_LIBS) \
	  > $(PNR_BUILD)/crossings/crossings.txt
	python3 pnr/budgets.py $(PNR_BUILD)/crossings/crossings.txt syn/vfw_budgets.sdc \
	  $(PNR_BUILD)/crossings/chains.txt
	python3 pnr/budget_check.py $(PNR_BUILD)/crossings/crossings.txt syn/vfw_budgets.sdc \
	  > $(PNR_BUILD)/crossings/budget_check.txt; status=$$?; tail -n 1 $(PNR_BUILD)/crossings/budget_check.txt; exit $$status

.PHONY: pnr pnr-table pnr-crossings $(PNR_TARGETS)
$(PNR_TARGETS): pnr-%:
	$(call pnr_unit,$*)

# Every unit in turn, one flow at a time; the table lists each unit's
# figures and fails if any unit did
pnr:
	$(foreach unit,$(PNR_UNITS),$(MAKE) pnr-$(unit) || true;)
	python3 tools/pnr_figures.py --table $(PNR_BUILD) $(PNR_UNITS)

pnr-table:
	python3 tools/pnr_figures.py --table $(PNR_BUILD) $(PNR_UNITS)
