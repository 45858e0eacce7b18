# Marias-QAE build targets, run from the repository root

PYTHON ?= python3

# Test name filter (regex) and units of the mutant run
TESTS ?=
MUTANT_UNITS ?=

# Top and file list of the layout flow, which is found through FLOW_HOME
SYNTH_TOP ?= qae_top
SYNTH_FLIST ?= rtl/qae.f
FLOW_HOME ?=

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile SYNTH_TOP=$(SYNTH_TOP) SYNTH_FLIST=$(SYNTH_FLIST) \
       QAE_ROOT=$(CURDIR) TMPDIR=/tmp

.PHONY: lint elab cases test perf formal formal-faults synth pnr mutants clean

lint:
	$(PYTHON) scripts/lint.py

elab:
	$(PYTHON) scripts/elab.py

# Join cases and their sqlite3 and NumPy oracle results, read by the tests
cases:
	$(PYTHON) dv/oracle/gen_cases.py --cases dv/tests/cases --out build/cases

test: cases
	$(PYTHON) scripts/run_tests.py $(if $(TESTS),--filter '$(TESTS)')

perf: cases
	$(PYTHON) scripts/run_tests.py --filter '^perf_'

# SymbiYosys proofs at small sizes, and each proof against its planted fault
formal:
	$(PYTHON) scripts/formal.py

formal-faults:
	$(PYTHON) scripts/formal.py --faults

mutants:
	$(PYTHON) scripts/run_mutants.py $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Layout flow, outside CI
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf build/synth/results build/synth/logs build/synth/reports build/synth/objects
	$(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config_full.mk WORK_HOME=$(CURDIR)/build/synth synth
	@cat build/synth/summary.txt

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config_reduced.mk WORK_HOME=$(CURDIR)/build/pnr

clean:
	rm -rf build
