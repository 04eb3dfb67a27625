# ============================================================================
# config.mk : layout settings of every unit, ASAP7
# ============================================================================

# The caller gives UNIT (the module name without vfw_), PNR_NETLIST (the
# unit's synthesized netlist at the layout size), WORK_HOME and optionally
# PNR_SDC_DIR.
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NAME     = vfw_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)

# The constraints and budgets, or the copy that the caller names
PNR_SDC_DIR ?= $(abspath $(PNR_DIR)/../syn)

export SDC_FILE            = $(PNR_SDC_DIR)/vfw.sdc

# Port delays of a unit count from its neighbours' registers (syn/vfw.sdc)
export VFW_SDC_UNIT = $(UNIT)
export VFW_SDC_DIR  = $(PNR_SDC_DIR)

# ============================================================================
# Corners
# ============================================================================

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================

# The platform's RAM and register file views that the netlist instantiates.
# They have one timing view, which serves both corners.
PNR_MACROS := $(sort $(shell grep -o -w 'fake\(ram\|regfile\)[0-9a-z_]*' $(PNR_NETLIST) 2>/dev/null))

export ADDITIONAL_LEFS  = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Vias are kept off the macros' edge pins (pnr/macro_pins.tcl)
export POST_PDN_TCL     = $(abspath $(PNR_DIR)/macro_pins.tcl)

# ============================================================================
# Floorplan and placement
# ============================================================================

# A square die, sized by cell and macro area at the utilization below or by
# the port bits along its edges, whichever needs more. Many units have
# thousands of port bits, so pins go on two layer pairs, one track apart.
PNR_UTILIZATION_DEFAULT           := 45
PNR_UTILIZATION_conn_table_insert := 30
PNR_UTILIZATION_pkt_buf           := 30
PNR_UTILIZATION_acl               := 30
PNR_UTILIZATION_events            := 15
PNR_UTILIZATION_counters          := 30
PNR_UTILIZATION_rule_counters     := 30
PNR_UTILIZATION_conn_table_bank   := 30

PNR_UTILIZATION  = $(or $(PNR_UTILIZATION_$(UNIT)),$(PNR_UTILIZATION_DEFAULT))
PNR_PINS_PER_UM := 20
PNR_MARGIN_UM   := 2
PNR_MIN_SIDE_UM := 20

# Worked out once, at its first use, when the platform's LEF files are known
PNR_FLOORPLAN = $(eval PNR_FLOORPLAN := $$(shell python3 $(PNR_DIR)/floorplan.py \
  $(PNR_NETLIST) $(DESIGN_NAME) $(PNR_UTILIZATION) $(PNR_PINS_PER_UM) $(PNR_MARGIN_UM) \
  $(PNR_MIN_SIDE_UM) $$(SC_LEF) $$(ADDITIONAL_LEFS)))$(PNR_FLOORPLAN)

export DIE_AREA  = $(wordlist 1,4,$(PNR_FLOORPLAN))
export CORE_AREA = $(wordlist 5,8,$(PNR_FLOORPLAN))

export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY   = 0.60

# ============================================================================
# Timing repair and reports
# ============================================================================

# Setup repair aims 20 ps past zero, because the detailed route adds delay
# after the last repair. The insert unit keeps a margin of zero, under which
# its layout meets setup and under 20 ps it missed by 6.9 ps.
PNR_SETUP_ZERO_UNITS := conn_table_insert

export HOLD_SLACK_MARGIN    = 10
export SETUP_SLACK_MARGIN   = $(if $(filter $(UNIT),$(PNR_SETUP_ZERO_UNITS)),0,20)
export TNS_END_PERCENT      = 100
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_DIR)/unit_report.tcl)

# Units whose ports write RAM macros directly get a second hold repair after
# the clock tree
PNR_HOLD_UNITS := conn_table_bank

ifneq ($(filter $(UNIT),$(PNR_HOLD_UNITS)),)
export POST_CTS_TCL = $(abspath $(PNR_DIR)/hold_repair.tcl)
endif
