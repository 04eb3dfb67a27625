# ============================================================================
# flow.mk : tool commands for simulation, synthesis and equivalence
# ============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

# Compiled images are kept in SIM_CACHE and used again by later runs of the
# same sources, top and defines. A mutant's copy has its own build folder, so
# it never shares images with the tree it was copied from.
SIM_CACHE ?= $(BUILD)/sim-cache

# Threads of one simulator run. make ci keeps every core busy with runs of
# its own, where more threads a run only add contention (in one pair of
# top-classify runs on a loaded machine, 133 s of wall time with one thread
# and 209 s with the default).
SIM_THREADS ?= 1

# Threads of the simulator's compile and output work. Its default of one a
# core keeps about two cores busy through a whole run with --threads 1, so
# every run is held to one (top-rule-counters-retire: 69 s of processor time
# against 88 s, and 61 s of wall time against 58 s). Empty gives the default.
SIM_BUILD_THREADS ?= 1
SIM_BUILD_OPTION   = $(if $(SIM_BUILD_THREADS),--build-threads $(SIM_BUILD_THREADS))

# With SIM_STOP_ON_ERROR=1 a run ends at its first $$error or failed
# assertion instead of running on to its summary. The mutant runner sets it,
# since a run that reports an error has failed whatever follows.
SIM_STOP_ON_ERROR ?= 0
SIM_STOP_OPTION    = $(if $(filter 1,$(SIM_STOP_ON_ERROR)),--stop-after-errors 1)

# Simulation: $(call sim_run,FILELIST,TOP,SEED,EXTRA_ARGS)
sim_run = $(POPPY) sim --cache $(SIM_CACHE) --threads $(SIM_THREADS) $(SIM_BUILD_OPTION) $(SIM_STOP_OPTION) \
  -f $(1) --top $(2) --seed $(3) $(4)

# Simulation from a random two-state start of one module:
# $(call sim_run_random,FILELIST,TOP,SEED,MODULE,EXTRA_ARGS)
sim_run_random = $(POPPY) sim --cache $(SIM_CACHE) --threads $(SIM_THREADS) $(SIM_BUILD_OPTION) $(SIM_STOP_OPTION) \
  -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# Elaboration check by the synthesis tool: no latch, loop, undriven or
# multiply driven net. The macro models are trusted and read as boxes.
ELAB_OURS = $(foreach f,$(shell cat $(MACRO_F)),--ours $(f))

.PHONY: elab-full elab-layout elab-units
elab-full:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(ELAB_OURS) -f $(RTL_F)

elab-layout:
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  $(ELAB_OURS) -D VFW_LAYOUT -f $(RTL_F)

elab-units:
	$(foreach unit,$(STANDALONE),\
	  $(GATESYN) lint --top $(call standalone_top,$(unit)) --rules chip --no-latches --check-all \
	    $(ELAB_OURS) -f $(call standalone_list,$(unit)) &&) true
