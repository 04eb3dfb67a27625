# ============================================================================
# Makefile : lint, test, elab, synth, formal, mutants
# ============================================================================

SHELL := /bin/bash
BUILD ?= build
SEED  ?= 1

include tools/flow.mk

UNIT_TESTS :=
TOP_TESTS  :=
FORMAL     :=

-include dv/unit/*/unit.mk
-include dv/top/top.mk
-include dv/formal/*/formal.mk

.PHONY: all lint test elab formal model clean $(UNIT_TESTS) $(TOP_TESTS) $(FORMAL)

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)

formal: $(FORMAL)

clean:
	rm -rf $(BUILD)
