# =============================================================================
# Makefile : lint, test, elab, synth and model targets
# =============================================================================

SHELL      := /bin/bash
export TMPDIR := /tmp

TOP        ?= blr_slice
FILELIST   ?= rtl/blr_slice.f
CONFIGS    := 2048 256
JOBS       ?= $(shell nproc)
SYNTH_TOP  ?= blr_slice
SYNTH_SETS ?= 2048

.PHONY: all lint test elab mutants synth model regs-check clean

all: lint test elab

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
lint: regs-check
	@for sets in $(CONFIGS); do \
	  bash syn/lint.sh $(FILELIST) $(TOP) $$sets || exit 1; \
	done

elab:
	@for sets in $(CONFIGS); do \
	  bash syn/elab.sh $(FILELIST) $(TOP) $$sets || exit 1; \
	done

regs-check:
	@python3 sw/gen_regs.py --check

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test:
	@bash dv/scripts/run_suite.sh dv/tests.txt $(JOBS) dv/unit/common/negative.txt

# Deliberate test bugs, each applied to a copy, for the units whose own tests pass
mutants:
	@MUTANT_JOBS=$$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )) MUTANT_TOP_JOBS=$${MUTANT_TOP_JOBS:-3} bash mutants/run.sh

# -----------------------------------------------------------------------------
# ASAP7 synthesis and slow-corner timing (outside CI)
# -----------------------------------------------------------------------------
synth:
	@bash syn/synth.sh $(SYNTH_TOP) $(SYNTH_SETS)

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	@command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	@bash model/run.sh

clean:
	rm -rf build
