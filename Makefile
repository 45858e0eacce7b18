# Marias-QAE build targets, run from the repository root

PYTHON ?= python3

# Test name filter (regex) and units of the mutant run
TESTS ?=
MUTANT_UNITS ?=

# Top and file list of the layout flow, which is found through FLOW_HOME
SYNTH_TOP ?= qae_top
SYNTH_FLIST ?= rtl/qae.f
FLOW_HOME ?=
# Put in front of every flow and OpenSTA command, for example a job slot wrapper
SYNTH_WRAP ?=

FLOW_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile SYNTH_TOP=$(SYNTH_TOP) SYNTH_FLIST=$(SYNTH_FLIST) \
            QAE_ROOT=$(CURDIR) TMPDIR=/tmp
FLOW = $(SYNTH_WRAP) $(FLOW_MAKE)

.PHONY: lint elab elab-long cases test test-long perf sim-rate coverage formal formal-long formal-faults synth synth-one synth-check synth-stat pnr pnr-one gate-reset \
        mutants mutants-all mutants-prove clean

lint:
	$(PYTHON) scripts/lint.py

elab:
	$(PYTHON) scripts/elab.py

# Elaboration of the builds too large for CI (rtl/elab_long.txt)
elab-long:
	$(PYTHON) scripts/elab.py --long

# Join cases and their sqlite3 and NumPy oracle results, read by the tests. The
# segment cases are written again for the 512-row match bitmap of the reduced
# build into build/cases_reduced.
cases:
	$(PYTHON) dv/oracle/gen_cases.py --cases dv/tests/cases --out build/cases
	rm -rf build/specs_reduced
	mkdir -p build/specs_reduced
	cp dv/tests/cases/segcase_*.json build/specs_reduced/
	$(PYTHON) dv/oracle/gen_cases.py --cases build/specs_reduced --out build/cases_reduced \
	  --table-entries 2048 --bitmap-rows 512

# The cases are written beside the builds, and only the tests that read them wait
RUN_TESTS = $(PYTHON) scripts/run_tests.py --prepare '$(MAKE) --no-print-directory cases'

# Every test, in builds with line, branch and cover point counters, whose data
# are merged into build/coverage/summary.txt. One set of builds gives both the
# results and the coverage figures, and this is the test run of CI.
test:
	$(RUN_TESTS) --coverage $(if $(TESTS),--filter '$(TESTS)')

# Tests too long for CI (dv/top/long/long_tests.txt)
test-long:
	$(RUN_TESTS) --long $(if $(TESTS),--filter '$(TESTS)')

perf:
	$(RUN_TESTS) --filter '^perf_'

# Simulated cycles per wall and CPU second of the engine model on a join, a
# grace join and a sort of the reduced build. Each test runs RATE_RUNS times,
# one run at a time, and its run with the least CPU time counts. JOBS limits
# the compile jobs.
RATE_TESTS ?= join_inner join_grace_2x sort_random
RATE_RUNS ?= 3
empty :=
space := $(empty) $(empty)

sim-rate:
	$(RUN_TESTS) --rate --repeat $(RATE_RUNS) $(if $(JOBS),--jobs $(JOBS)) --filter '^($(subst $(space),|,$(strip $(RATE_TESTS))))$$'

# The same run as make test, kept under its own name
coverage: test

# SymbiYosys proofs at small sizes, and each proof against its planted fault
formal:
	$(PYTHON) scripts/formal.py --jobs 2

# Proofs too slow for CI
formal-long:
	$(PYTHON) scripts/formal.py --long --jobs 2

formal-faults:
	$(PYTHON) scripts/formal.py --faults --jobs 2

# Mutant rows against their catching tests. The runner shares the job slots of
# make -jN between its copies, or takes one slot per core.
mutants: cases
	+$(PYTHON) scripts/run_mutants.py $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Every unit test of each row's unit, to find the catching tests
mutants-all:
	+$(PYTHON) scripts/run_mutants.py --all-tests --stop-at-kill \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# eqy proofs of the rows that have one in dv/mutants
MUTANT_PROOF_UNITS ?= filter,pagedec,cmd

mutants-prove:
	+$(PYTHON) scripts/run_mutants.py --prove --units $(MUTANT_PROOF_UNITS)

# Layout flow, outside CI. SYNTH_TOP may name one unit (qae_cmd, qae_hash and
# so on), which is synthesized and timed alone in build/synth/<unit>. A unit
# with its own file list in rtl/builds.txt is read from it unless SYNTH_FLIST
# is given.
#
# qae_top and qae_sort are built from parts. Every part is synthesized on its
# own, the parent is synthesized with its parts as black boxes, and the
# netlists are then linked and timed together, so the paths between parts are
# timed as well. A part is synthesized again only when one of its sources is
# newer than its results. Run it with -j2 to build two parts at a time.
SYNTH_WORK = $(CURDIR)/build/synth/$(SYNTH_TOP)
SYNTH_UNIT_FLIST = $(call synth_flist,$(SYNTH_TOP))
SYNTH_LIST = $(if $(filter command line,$(origin SYNTH_FLIST)),$(SYNTH_FLIST),$(SYNTH_UNIT_FLIST))

SYNTH_PARTS_qae_top = qae_cmd qae_axi qae_pagedec qae_filter qae_keynorm qae_bloom \
                      qae_grace_route qae_hash qae_grace_emit qae_part qae_spill qae_out qae_sort
SYNTH_PARTS_qae_sort = qae_rungen qae_merge

synth_flist = $(or $(word 3,$(shell awk '$$2 == "$(1)" {print; exit}' rtl/builds.txt)),rtl/qae.f)
synth_list_of = $(if $(filter command line,$(origin SYNTH_FLIST)),$(SYNTH_FLIST),$(call synth_flist,$(1)))
synth_all_parts = $(foreach part,$(SYNTH_PARTS_$(1)),$(part) $(call synth_all_parts,$(part)))
synth_netlist = build/synth/$(1)/results/asap7/qae_full/base/1_2_yosys.v
synth_timed = $(if $(SYNTH_PARTS_$(1)),$(call synth_netlist,$(1)),build/synth/$(1)/repaired.v)

# A unit is done when its summary is written, which comes after its repaired
# netlist, and a parent when its netlist is. Its sources are the files of
# every module and package that it reaches in its file list, with its parts
# as black boxes. A file list that cannot be read leaves a missing
# prerequisite, which stops the run.
synth_done = $(if $(SYNTH_PARTS_$(1)),$(call synth_netlist,$(1)),build/synth/$(1)/summary.txt)
synth_sources = $(wildcard rtl/pkg/*.sv rtl/lib/*.sv rtl/*/*_pkg.sv rtl/include/* \
                syn/config_common.mk syn/config_full.mk syn/constraint.sdc) \
                $(shell $(PYTHON) scripts/flist.py --deps $(1) --stop "$(SYNTH_PARTS_$(1))" \
                  $(call synth_list_of,$(1)) || echo sources-of-$(1)-not-found)
SYNTH_REPORTS = summary.txt worst_paths.txt worst_endpoints.tsv hold_paths.txt repaired.v linked.log

# Parts named in SYNTH_SKIP stay black boxes in the linked netlist, so the
# paths into and out of them are not timed
SYNTH_SKIP ?=
# ABC's choice computation took 6 GB and had not finished after 20 minutes on
# one page decode lane, so the largest units are mapped without it
# (syn/abc_fast.script)
SYNTH_ABC_FAST ?= qae_pagedec qae_spill qae_hash qae_merge qae_rungen
SYNTH_PARTS = $(SYNTH_PARTS_$(SYNTH_TOP))
SYNTH_ALL = $(filter-out $(SYNTH_SKIP),$(SYNTH_TOP) $(call synth_all_parts,$(SYNTH_TOP)))

ifneq ($(filter synth,$(MAKECMDGOALS)),)
define synth_rule
$(call synth_done,$(1)): $(call synth_sources,$(1)) \
    $(foreach part,$(filter-out $(SYNTH_SKIP),$(SYNTH_PARTS_$(1))),$(call synth_done,$(part)))
	$$(MAKE) --no-print-directory synth-one SYNTH_TOP=$(1)
endef
$(foreach unit,$(SYNTH_ALL),$(eval $(call synth_rule,$(unit))))
endif

# A netlist or summary whose run failed or was stopped is removed, so that the
# next run makes it again
.DELETE_ON_ERROR:

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }

# The linked netlist is timed by OpenSTA alone at the slow corner, because
# the layout database of the whole engine does not fit beside other builds.
synth: synth-check $(call synth_done,$(SYNTH_TOP))
ifneq ($(SYNTH_PARTS),)
	rm -f $(addprefix $(SYNTH_WORK)/,$(SYNTH_REPORTS))
	QAE_ROOT=$(CURDIR) QAE_TOP=$(SYNTH_TOP) QAE_SDC=$(CURDIR)/syn/constraint.sdc \
	  QAE_TIMING_DIR=$(SYNTH_WORK) QAE_NETLISTS="$(foreach unit,$(SYNTH_ALL),$(call synth_timed,$(unit)))" \
	  QAE_LIBS="$(filter-out WC_LIB_FILES:,$(shell $(FLOW_MAKE) -s --no-print-directory \
	    DESIGN_CONFIG=$(CURDIR)/syn/config_full.mk WORK_HOME=$(SYNTH_WORK) print-WC_LIB_FILES))" \
	  $(SYNTH_WRAP) sta -no_splash -exit syn/sta_linked.tcl > $(SYNTH_WORK)/linked.log 2>&1
endif
	@cat $(SYNTH_WORK)/summary.txt

# One synthesis run, with the parts of SYNTH_TOP as black boxes. A parent
# stops at its netlist and is timed only when linked with its parts. It is
# flattened, because the flow cannot weigh a black box when it decides which
# modules to keep.
#
# The reports of the last run are removed first, and again when this run
# fails, so a summary is never left beside a netlist that it does not describe.
synth-one: synth-check
	rm -rf $(SYNTH_WORK)/results $(SYNTH_WORK)/logs $(SYNTH_WORK)/objects $(SYNTH_WORK)/reports \
	  $(addprefix $(SYNTH_WORK)/,$(SYNTH_REPORTS))
	$(FLOW) SYNTH_FLIST=$(SYNTH_LIST) DESIGN_CONFIG=$(CURDIR)/syn/config_full.mk \
	  WORK_HOME=$(SYNTH_WORK) QAE_TIMING_DIR=$(SYNTH_WORK) \
	  $(if $(filter $(SYNTH_TOP),$(SYNTH_ABC_FAST)),SYNTH_SCRIPT=$(CURDIR)/syn/synth_abc.tcl \
	  QAE_ABC_SCRIPT=$(CURDIR)/syn/abc_fast.script) \
	  $(if $(SYNTH_PARTS),SYNTH_BLACKBOXES="$(SYNTH_PARTS)" SYNTH_HIERARCHICAL=0 \
	  $(CURDIR)/$(call synth_netlist,$(SYNTH_TOP)),synth) \
	  || { rm -f $(addprefix $(SYNTH_WORK)/,$(SYNTH_REPORTS)); exit 1; }
	$(if $(SYNTH_PARTS),$(PYTHON) syn/strip_params.py $(call synth_netlist,$(SYNTH_TOP)) \
	  || { rm -f $(call synth_netlist,$(SYNTH_TOP)); exit 1; })

# Cells of every module before mapping, reduced size, in build/synth/stat.txt
STAT_FILES = $(shell $(PYTHON) scripts/flist.py rtl/qae.f) \
             $(shell $(PYTHON) scripts/flist.py syn/models/models.f)

synth-stat:
	mkdir -p build/synth
	TMPDIR=/tmp yosys -q -l build/synth/stat.log -p "read_slang --keep-hierarchy -D SYNTHESIS \
	  -D QAE_SYNTH_MACROS -D QAE_REDUCED -I rtl/include --top qae_top $(STAT_FILES); \
	  hierarchy -top qae_top; blackbox fakeram* fakeregfile* ICGx1*; proc; opt_clean; \
	  tee -q -o build/synth/stat.txt stat -width"

# Layout at the reduced size, outside CI. The reduced engine is past the
# 40,000 cells up to which a block is placed whole, so every unit of PNR_TOP is
# taken alone through the flow with syn/config_reduced.mk and the one SDC, one
# after another, and syn/check_pnr.py fails a unit that is not routed clean
# or has negative slack at either corner. Results go to build/pnr/<unit>.
PNR_TOP ?= $(SYNTH_PARTS_qae_top)
NUM_CORES ?= 2
PNR_WORK = $(CURDIR)/build/pnr/$(PNR_TOP)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; for unit in $(PNR_TOP); do \
	  $(MAKE) --no-print-directory pnr-one PNR_TOP=$$unit || status=1; \
	done; exit $$status

pnr-one:
	$(SYNTH_WRAP) $(MAKE) -f $(FLOW_HOME)/Makefile SYNTH_TOP=$(PNR_TOP) \
	  SYNTH_FLIST=$(call synth_flist,$(PNR_TOP)) QAE_ROOT=$(CURDIR) TMPDIR=/tmp \
	  DESIGN_CONFIG=$(CURDIR)/syn/config_reduced.mk WORK_HOME=$(PNR_WORK) \
	  NUM_CORES=$(NUM_CORES) finish
	$(PYTHON) syn/check_pnr.py $(PNR_WORK)

# Reset of a unit's routed netlist in Icarus from unknown state, after make pnr
GATE_TOP ?= qae_grace_emit
GATE_NETLIST ?= build/pnr/$(GATE_TOP)/results/asap7/qae_reduced/base/6_final.v

gate-reset:
	@test -n "$(FLOW_HOME)" || { echo "gate-reset: FLOW_HOME is not set"; exit 1; }
	$(PYTHON) syn/gate_reset.py --top $(GATE_TOP) --netlist $(GATE_NETLIST) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --work build/gate/$(GATE_TOP)

clean:
	rm -rf build

# Every row of the table, the CI run. A row runs against its catching test, unit rows
# and top-level rows alike, a proved row runs its proof unless the proof is marked LONG,
# a waived row is listed with its reason, and the rows of dv/mutants/pending.txt are
# listed with theirs. The copies carry the coverage counters of make test, so the
# generated files that a mutant leaves alone come out of the cache of the test builds.
# MUTANT_BASELINE names the results file of a test run beside this one, whose results
# stand for the unchanged tree, and the join cases are then that run's.
MUTANT_BASELINE ?=

.PHONY: mutants-ci
mutants-ci: $(if $(MUTANT_BASELINE),,cases)
	+$(PYTHON) scripts/run_mutants.py --coverage --prove --pending dv/mutants/pending.txt \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))
