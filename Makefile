include tools/tools.mk

SUITE ?=
BUILD := build
FILELISTS := rtl/swr_default.f rtl/swr_reduced.f

.PHONY: help test sim-test model-test lts-study lts-seeds loop-study acq-study pullin-long lint elab formal coverage mutants synth gatesim pnr ci clean

help:
	@echo "make test [SUITE=name] [SIM=verilator]  model tests and cocotb suites"
	@echo "make model-test                          pytest on dv/model/tests and the register map"
	@echo "make lts-study [PART=name]               LTS accuracy study in the floating-point chain (more than an hour, or one part)"
	@echo "make lts-seeds                           LTS tracking, 161 seed runs on the default and low-jitter channels, about a minute each (not part of CI)"
	@echo "make loop-study                          timing-loop lock study in the floating-point chain (a few minutes)"
	@echo "make acq-study [SECTORS=n]               acquisition accuracy of the fixed-point model (about a minute)"
	@echo "make pullin-long                         timing pull-in suite with 40,000-bit sectors, not part of CI (about half an hour a test)"
	@echo "make lint                                lint of every shipped build"
	@echo "make elab                                synthesis read with latch, loop and driver checks"
	@echo "make formal                              every formal/*.sby job"
	@echo "make coverage                            line and branch coverage against 90 %"
	@echo "make mutants                             mutants of the landed units"
	@echo "make synth [SYNTH_TOP=unit SYNTH_FILES=..] full-size synthesis report"
	@echo "make gatesim [GATESIM_NETLIST=file]      gate-level tests on the synthesized netlist (build/synth/swr_top.v)"
	@echo "make pnr                                 place and route"
	@echo "make ci                                  lint, test, elab and mutants"
	@echo "make clean                               remove build/"

# TESTS
test: model-test sim-test

sim-test:
	$(SIMRUN) $(SIMRUN_ARGS) $(SUITE)

model-test:
	cd dv/model && $(PYTEST) -q tests
	$(PYTEST) -q dv/tests/regmap

lts-study:
	cd dv/model && $(PYTHON) lts_study.py --jobs $(NPROC) $(if $(PART),--part $(PART))

lts-seeds:
	$(PYTHON) dv/tests/top_lts/seeds/summary.py --clear
	$(SIMRUN) $(SIMRUN_ARGS) top_lts/seeds; status=$$?; $(PYTHON) dv/tests/top_lts/seeds/summary.py || status=1; exit $$status

loop-study:
	cd dv/model && $(PYTHON) loop_study.py --jobs $(NPROC)

acq-study:
	cd dv/model && $(PYTHON) acq_study.py --jobs $(NPROC) $(if $(SECTORS),--sectors $(SECTORS))

# A test with 40,000-bit sectors runs past the suite's own time-out.
pullin-long:
	SWR_PULLIN_LONG=1 $(SIMRUN) $(SIMRUN_ARGS) --timeout 7200 top_pullin

# STATIC CHECKS
lint:
	$(LINT) $(FILELISTS)

elab:
	$(ELAB) $(FILELISTS)

# MUTANTS
mutants:
	$(PYTHON) mutants/run.py -j $(NPROC)

# COVERAGE AND PROOFS
coverage:
	$(COVERAGE) $(SUITE)

formal:
	$(FORMAL)

# SYNTHESIS
# SYNTH_TOP and SYNTH_FILES synthesize a unit before the top exists.
SYNTH_TOP ?=
SYNTH_FILES ?=

synth:
	$(SYNTH) $(if $(SYNTH_TOP),--top $(SYNTH_TOP)) $(if $(SYNTH_FILES),--extra $(SYNTH_FILES))

# GATE-LEVEL TESTS
# The netlist comes from make synth, or from GATESIM_NETLIST.
GATESIM_NETLIST ?= $(BUILD)/synth/swr_top.v

gatesim:
	$(GATESIM) --netlist $(GATESIM_NETLIST)

# LAYOUT
# Every unit of the top is laid out alone, then the netlist of make synth
# runs the gate-level tests. Both run even when the first fails.
pnr:
	status=0; $(PNR) || status=1; $(MAKE) gatesim || status=1; exit $$status

ci: lint test elab formal mutants

clean:
	rm -rf $(BUILD)
