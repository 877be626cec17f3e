# =============================================================================
# Makefile
# Lint, test, elaboration, mutation and synthesis entry points
# =============================================================================

PYTHON   ?= python3
JOBS     ?= $(shell nproc)
TOP      := slec_top
FILELIST := rtl/slec.f
INCDIR   := rtl/include
REDUCED  := -GTONE_EN=0 -GCNG_EN=0 -GIPNLMS_EN=0

export TMPDIR := /tmp

.PHONY: all lint test elab mutants formal synth pnr clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the default and the reduced build
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -I$(INCDIR) -f $(FILELIST) --top-module $(TOP)
	verilator --lint-only -Wall -I$(INCDIR) -f $(FILELIST) --top-module $(TOP) $(REDUCED)
	slang -q -I$(INCDIR) -f $(FILELIST) --top $(TOP)
	slang -q -I$(INCDIR) -f $(FILELIST) --top $(TOP) $(REDUCED)

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
test:
	$(PYTHON) -m pytest -n $(JOBS) -q -rxXs --junitxml=build/test-results.xml dv/tests

# -----------------------------------------------------------------------------
# Elaboration checks: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab:
	mkdir -p build
	yosys -q -l build/elab.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Mutation: the committed table, each fault applied to a copy
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Formal proofs (SymbiYosys)
# -----------------------------------------------------------------------------
formal:
	TMPDIR=/tmp $(PYTHON) dv/formal/run_formal.py

# -----------------------------------------------------------------------------
# Full-size synthesis and timing, layout (outside CI)
# -----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf build
