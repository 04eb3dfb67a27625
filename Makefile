# ============================================================================
# Makefile : lint, test, elab, synth, formal, model and mutants
# ============================================================================

SHELL  := /bin/bash
BUILD  ?= build
SEED   ?= 1
JOBS   ?= $(shell nproc)

RTL_F   := rtl/vfw.f
MACRO_F := dv/macros/macros.f
TOP     := vfw_top

include tools/flow.mk
include tools/synth.mk
include tools/gate_level.mk
include tools/pnr.mk

UNIT_TESTS :=
TOP_TESTS  :=
FORMAL     :=

-include dv/unit/*/unit.mk
-include dv/top/top.mk
-include dv/formal/*/formal.mk
-include dv/model/model.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk

# ============================================================================
# Verilator run-time cache
# ============================================================================

# Verilator's run-time library is compiled once for the Verilator builds of
# the unit tests and copied into the others (dv/coverage/runtime_cache.py).
# The folder is named by the Verilator version, so that an object never
# outlives the installation that compiled it. The coverage builds set these
# for their own folder.

# Verilator is asked for its version and root only when make first passes
# its environment to a command, and a make called from a recipe takes both
# from that environment. They are defined after every include, because make
# exports the variables defined so far to every $(shell) call, and one at
# parse time would then ask Verilator at every make start.
empty             :=
space             := $(empty) $(empty)
verilator_version  = $(subst $(space),_,$(strip $(shell verilator --version)))
verilator_include  = $(shell verilator --getenv VERILATOR_ROOT)/include

export VFW_VERILATOR_VERSION ?= $(eval VFW_VERILATOR_VERSION := $$(verilator_version))$(VFW_VERILATOR_VERSION)
export VFW_VERILATOR_INCLUDE ?= $(eval VFW_VERILATOR_INCLUDE := $$(verilator_include))$(VFW_VERILATOR_INCLUDE)
export OBJCACHE              := $(abspath dv/coverage/runtime_cache.py)
export VFW_RUNTIME_CACHE      = $(abspath $(BUILD)/verilator-runtime/$(VFW_VERILATOR_VERSION))

.PHONY: all ci lint lint-full lint-layout lint-units test elab formal clean \
        $(UNIT_TESTS) $(TOP_TESTS) $(FORMAL)

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

# SYNCASYNCNET: assertions read the asynchronous reset through disable iff,
# and the parser gates its descriptor valid with the reset so that nothing
# leaves it before the first clock edge of a power-up reset. Verilator
# reports both as a synchronous use of an asynchronous net.
VERILATOR_WAIVERS := -Wno-SYNCASYNCNET

# $(call lint_build,TOP,FILELIST,DEFINE): Verilator and slang on one build
lint_build = verilator --lint-only -Wall $(VERILATOR_WAIVERS) $(if $(3),+define+$(3)) \
  -f $(MACRO_F) -f $(2) --top-module $(1) && \
  slang --quiet $(if $(3),-D$(3)) -f $(MACRO_F) -f $(2) --top $(1)

lint: lint-full lint-layout lint-units

lint-full:
	$(call lint_build,$(TOP),$(RTL_F),)

lint-layout:
	$(call lint_build,$(TOP),$(RTL_F),VFW_LAYOUT)

# Units that are shipped but not yet instantiated in the top are linted as
# builds of their own, each as TOP:FILELIST, at both sizes.
STANDALONE := vfw_admission:rtl/vfw_admission.f vfw_sweeper:rtl/vfw_sweeper.f

standalone_top  = $(word 1,$(subst :, ,$(1)))
standalone_list = $(word 2,$(subst :, ,$(1)))

lint-units:
	$(foreach unit,$(STANDALONE),\
	  $(call lint_build,$(call standalone_top,$(unit)),$(call standalone_list,$(unit)),) && \
	  $(call lint_build,$(call standalone_top,$(unit)),$(call standalone_list,$(unit)),VFW_LAYOUT) &&) true

# ============================================================================
# Tests, proofs, elaboration
# ============================================================================

test: $(UNIT_TESTS) $(TOP_TESTS)

formal: $(FORMAL)

elab: elab-full elab-layout elab-units

clean:
	rm -rf $(BUILD)

# ============================================================================
# Continuous integration
# ============================================================================

# All stages run in one make call, so they share its -j job slots. Make
# starts its goals in the order given, so the longest chains go first: the
# coverage builds and runs, the proofs (the merge proof's tasks run one after
# another), then the test targets, the equivalence proof of the mutants and
# the deliberate faults of the merge proof that took longest (longest first),
# and the mutant table. None of them is then left running alone at the end.
# The coverage inputs are made beforehand because make starts a goal whose
# prerequisite is still being made only after every later goal has started.
# Every test target exits non-zero on failure, so reaching the last line
# means all of them passed.
CI_FIRST := formal-miss_merge formal \
            top-rule-counters-retire top-commit-flood top-reset-stats top-evict-busy test-lookup \
            top-rule-counters top-loader-rows mutants-equiv top-syn-flood test-sweeper \
            top-acl-random-41 formal-miss_merge-faults top-commit-revalidate top-aging-refresh \
            top-walk-reread top-acl-random-43 test-admission top-rule-counter-reuse \
            top-drop-reasons top-rule-counter-retired top-control top-acl-random-42 mutants

ci:
	@$(MAKE) --no-print-directory $(COVERAGE_INPUTS)
	@$(MAKE) --no-print-directory coverage $(CI_FIRST) lint elab test
	@echo "$(words $(UNIT_TESTS) $(TOP_TESTS) $(FORMAL) formal-miss_merge-faults mutants mutants-equiv \
	  coverage) passed, 0 failed"
