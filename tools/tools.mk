# COMMON
PYTHON      ?= python3
NPROC       := $(shell nproc 2>/dev/null || echo 2)

# SIMULATION
SIM         ?= poppy
SIMRUN      := $(PYTHON) tools/simrun.py
SIMRUN_ARGS := --sim $(SIM) -j $(NPROC)

# MODEL TESTS
PYTEST      := $(PYTHON) -m pytest

# LINT AND ELABORATION
LINT        := $(PYTHON) tools/lint.py --step lint
ELAB        := $(PYTHON) tools/lint.py --step elab

# COVERAGE AND PROOFS
COVERAGE    := $(PYTHON) tools/coverage.py -j $(NPROC)
FORMAL      := $(PYTHON) tools/formal.py -j $(NPROC)

# SYNTHESIS
SYNTH       := $(PYTHON) tools/synth.py -j $(NPROC)

# LAYOUT AND EQUIVALENCE
PNR         := $(PYTHON) tools/pnr.py --threads $(NPROC)

# GATE-LEVEL SIMULATION
GATESIM     := $(PYTHON) tools/gatesim.py -j $(NPROC)
