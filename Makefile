# Krump-LOD build and check targets

BUILD   ?= build
export TMPDIR := /tmp

.PHONY: ci lint elab test unit tb mutants formal synth pnr gls clean

ci: lint elab test mutants

lint:
	scripts/lint.sh $(BUILD)/lint

elab:
	scripts/elab.sh $(BUILD)/elab

test:
	scripts/test.sh $(BUILD)/test

unit:
	dv/run_units.sh $(BUILD)/unit

tb:
	dv/run_tests.sh $(BUILD)/tb

mutants:
	python3 scripts/run_mutants.py $(BUILD)/mutants

formal:
	formal/run.sh $(BUILD)/formal
	formal/eqy/run.sh $(BUILD)/formal/eqy

synth:
	syn/synth.sh $(BUILD)/synth

pnr:
	syn/pnr.sh $(BUILD)/pnr

gls:
	syn/gls.sh $(BUILD)/gls $(BUILD)/synth/flow/results/asap7/krl_top/base/1_2_yosys.v

clean:
	rm -rf $(BUILD)
