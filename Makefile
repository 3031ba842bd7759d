# Krump-LOD build and check targets

BUILD ?= build
SYNTH_TOP ?= krl_top
SHELL := bash
export TMPDIR := /tmp

# Verilator objects go through ccache. Paths under the repository are hashed relative to the
# working folder, so the mutants' copies of the tree hit the entries of the first build. The
# unit testbenches are built with one object per generated file (--output-groups 0), because
# Verilator otherwise joins the generated files into as many objects as there are build jobs,
# and a mutated line would then recompile about half of its bench.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
endif
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# The test builds are instrumented, so that make coverage reads their data instead of running
# every test again
export COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt

# Each build sets its own job count, so a parallel make must not hand its job slots down to
# Verilator's make, which would then compile with them alone
unexport MAKEFLAGS

.PHONY: ci lint elab test coverage formal unit tb mutants synth pnr gls clean

# The stages run side by side, except that coverage reads the test builds' data. The mutants
# take longest, so they start at once, beside the tests whose unit builds fill the compiler
# cache for them. Each stage prints when it started and ended, in seconds from the start.
CI_STAGES := ci-lint ci-elab ci-test ci-coverage ci-formal ci-mutants

CI_START ?= $(shell date +%s)

ci:
	LINT_JOBS=2 ELAB_JOBS=2 $(MAKE) --no-print-directory -j$(words $(CI_STAGES)) --output-sync=target \
	  BUILD=$(BUILD) CI_START=$$(date +%s) $(CI_STAGES)

ci-coverage: ci-test

# Lint and elaboration are short jobs that no other stage waits for, so they run at a lower
# priority and leave the cores to the long chains of the tests and the proofs. The tests and
# the mutant rows keep theirs, because they run under time-outs.
CI_NICE_lint := 10
CI_NICE_elab := 10

ci-%:
	@start=$$(date +%s); status=0; \
	nice -n $(or $(CI_NICE_$*),0) $(MAKE) --no-print-directory BUILD=$(BUILD) $* || status=$$?; \
	echo "ci: $* from $$((start - $(CI_START))) s to $$(($$(date +%s) - $(CI_START))) s, exit status $$status"; \
	exit $$status

lint:
	scripts/lint.sh $(BUILD)/lint

elab:
	scripts/elab.sh $(BUILD)/elab

test:
	scripts/test.sh $(BUILD)/test

coverage:
	scripts/coverage.sh $(BUILD)/coverage $(BUILD)/test

unit:
	dv/run_units.sh $(BUILD)/unit

tb:
	dv/run_tests.sh $(BUILD)/tb

# MUTANTS picks rows by id, e.g. make mutants MUTANTS="M01 M20"
mutants:
	python3 scripts/run_mutants.py $(BUILD)/mutants $(MUTANTS)

# The proofs and the equivalence checks run side by side
formal:
	formal/run.sh $(BUILD)/formal & proofs=$$!; \
	formal/equiv/run.sh $(BUILD)/formal/equiv; equivalence=$$?; \
	wait $$proofs && exit $$equivalence

# SYNTH_TOP picks the top, e.g. make synth SYNTH_TOP=krl_smp_top BUILD=build/smp
synth:
	SYNTH_TOP=$(SYNTH_TOP) syn/synth.sh $(BUILD)/synth

pnr:
	syn/pnr.sh $(BUILD)/pnr

# GLS_TOP picks the top as SYNTH_TOP does, e.g. make gls SYNTH_TOP=krl_smp_top BUILD=build/smp,
# and GLS_NETLIST another netlist of that top
GLS_TOP ?= $(SYNTH_TOP)
GLS_NETLIST ?= $(BUILD)/synth/flow/results/asap7/$(GLS_TOP)/base/1_2_yosys.v

gls:
	GLS_TOP=$(GLS_TOP) syn/gls.sh $(BUILD)/gls/$(GLS_TOP) $(GLS_NETLIST)

clean:
	rm -rf $(BUILD)
