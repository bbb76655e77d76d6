# Cittern-NPU build, lint, elaboration and test entry points.
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
JOBS      ?= 2

BUILDS      := default minimal
FLIST_default := rtl/cit_default.f
FLIST_minimal := rtl/cit_minimal.f
CHECKERS    := rtl/checkers.f

UNIT_TESTS :=
TOP_TESTS  :=

.PHONY: all lint elab test tables clean lint-default lint-minimal elab-default elab-minimal

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))

# Waivers are in rtl/lint_waivers.vlt, each with its reason.
lint-default lint-minimal: lint-%:
	$(VERILATOR) --lint-only -Wall --top-module cit_top rtl/lint_waivers.vlt -f $(FLIST_$*) -f $(CHECKERS)
	$(SLANG) --top cit_top -f $(FLIST_$*) -f $(CHECKERS) --error-limit 50

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-default elab-minimal: elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p 'read_slang --top cit_top -f $(FLIST_$*); hierarchy -check -top cit_top; proc; opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr'
	@echo "elab-$*: no latch, combinational loop, undriven or multiply driven net"

# GENERATED TABLES
tables:
	$(PYTHON) scripts/gen_tables.py

# TESTS
-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk
-include syn/signoff.mk
-include syn/ports.mk
-include dv/coverage/coverage.mk

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# MUTANTS
# The table of deliberate test bugs is dv/mutants.tsv, and each run writes its verdicts to
# dv/mutant_results.tsv, with the cycles of each top-level row at its verdict. The top-level rows
# share one unmutated model without coverage, which the script builds with MUTANT_JOBS compile jobs
# beside the first unit-test rows, and each recompiles only the files that its fault changes.
# MUTANT_UNITS limits a run to some units. MUTANT_PARALLEL rows run at a time. MUTANT_TIMEOUT is
# the wall-clock limit of a row's test (of its whole make for a unit-test row), and a row that
# reaches it is not killed: the cycle watchdogs of the testbench must end every top-level test
# long before it.
MUTANT_UNITS ?=
MUTANT_PARALLEL ?= 5
MUTANT_JOBS ?= 3
MUTANT_TIMEOUT ?= 900

# Only the generator test reads the generator case, and building it takes minutes, so the mutants
# wait for it only if a row runs that test.
MUTANT_CASE := $(if $(shell grep -s top:generator dv/mutants.tsv),$(GENERATOR_CASE))

.PHONY: mutants mutants-all
mutants: $(MUTANT_CASE)
	$(if $(MUTANT_CASE),CIT_GENERATOR_CASE=$(MUTANT_CASE)) $(PYTHON) scripts/mutants.py run $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) --record \
	  --work $(BUILD)/mutants --parallel $(MUTANT_PARALLEL) --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-all: mutants
