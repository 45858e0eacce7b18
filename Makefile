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

.PHONY: lint elab elab-long cases test test-long perf formal formal-faults synth synth-stat pnr mutants \
        mutants-all mutants-prove clean

lint:
	$(PYTHON) scripts/lint.py

elab:
	$(PYTHON) scripts/elab.py

# Elaboration of the builds too large for CI (rtl/elab_long.txt)
elab-long:
	$(PYTHON) scripts/elab.py --long

# Join cases and their sqlite3 and NumPy oracle results, read by the tests
cases:
	$(PYTHON) dv/oracle/gen_cases.py --cases dv/tests/cases --out build/cases

test: cases
	$(PYTHON) scripts/run_tests.py $(if $(TESTS),--filter '$(TESTS)')

# Tests too long for CI: the 100,000-row grace join and the 500,000-row sort
test-long: cases
	$(PYTHON) scripts/run_tests.py --long $(if $(TESTS),--filter '$(TESTS)')

perf: cases
	$(PYTHON) scripts/run_tests.py --filter '^perf_'

# SymbiYosys proofs at small sizes, and each proof against its planted fault
formal:
	$(PYTHON) scripts/formal.py

formal-faults:
	$(PYTHON) scripts/formal.py --faults

mutants:
	$(PYTHON) scripts/run_mutants.py --jobs 4 $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Every unit test of each row's unit, to find the catching tests
mutants-all:
	$(PYTHON) scripts/run_mutants.py --all-tests --jobs 4 $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# eqy proofs of the rows marked equivalent
MUTANT_PROOF_UNITS ?= filter,pagedec

mutants-prove:
	$(PYTHON) scripts/run_mutants.py --prove --jobs 2 --units $(MUTANT_PROOF_UNITS)

# Layout flow, outside CI. SYNTH_TOP may name one unit (qae_cmd, qae_hash and
# so on), which is synthesized and timed alone in build/synth/<unit>. A unit
# that is not yet in rtl/qae.f (qae_part, qae_spill, qae_merge) is read from
# its own file list in rtl/builds.txt unless SYNTH_FLIST is given.
SYNTH_WORK = $(CURDIR)/build/synth/$(SYNTH_TOP)
SYNTH_UNIT_FLIST = $(word 3,$(shell awk '$$2 == "$(SYNTH_TOP)" {print; exit}' rtl/builds.txt))
SYNTH_LIST = $(if $(filter command line,$(origin SYNTH_FLIST)),$(SYNTH_FLIST),$(or \
             $(SYNTH_UNIT_FLIST),$(SYNTH_FLIST)))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_WORK)
	$(FLOW) SYNTH_FLIST=$(SYNTH_LIST) DESIGN_CONFIG=$(CURDIR)/syn/config_full.mk \
	  WORK_HOME=$(SYNTH_WORK) QAE_TIMING_DIR=$(SYNTH_WORK) synth
	@cat $(SYNTH_WORK)/summary.txt

# Cells of every module before mapping, reduced size, in build/synth/stat.txt
STAT_FILES = $(shell $(PYTHON) scripts/flist.py rtl/qae.f) \
             $(shell $(PYTHON) scripts/flist.py syn/models/models.f)

synth-stat:
	mkdir -p build/synth
	TMPDIR=/tmp yosys -q -l build/synth/stat.log -p "read_slang --keep-hierarchy -D SYNTHESIS \
	  -D QAE_SYNTH_MACROS -D QAE_REDUCED -I rtl/include --top qae_top $(STAT_FILES); \
	  hierarchy -top qae_top; blackbox fakeram* fakeregfile* ICGx1*; proc; opt_clean; \
	  tee -q -o build/synth/stat.txt stat -width"

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config_reduced.mk WORK_HOME=$(CURDIR)/build/pnr

clean:
	rm -rf build

# Rows of the units whose rows are all killed by a unit test or settled, each
# against its catching test, within about three minutes on eight cores. The
# other units stay out for the reasons given in the Mutants document.
MUTANT_CI_UNITS ?= filter,keynorm,bloom,out

.PHONY: mutants-ci
mutants-ci:
	$(PYTHON) scripts/run_mutants.py --units $(MUTANT_CI_UNITS) --unit-only --jobs 4 --test-jobs 2
