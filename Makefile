SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD   := build
RTL_F   := rtl/hdfe.f
CHECK_F := rtl/check/check.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
WAIVERS := rtl/lint_waivers.vlt

LARGE := -GNUM_ANT=4 -GNUM_LUT=12 -GNUM_COEF=40 -GNUM_LANES=64
SMALL := -GNUM_ANT=2 -GNUM_LUT=8 -GNUM_COEF=24 -GNUM_LANES=32

.PHONY: all lint lint-large lint-small test elab mutants papr aclr regs ci clean

all: lint test elab

lint: lint-large lint-small

lint-large lint-small: lint-%:
	verilator --lint-only -Wall -Irtl/include --top-module hdfe_top \
	  $(if $(filter large,$*),$(LARGE),$(SMALL)) $(WAIVERS) $(RTL_SRC)
	slang -q -Irtl/include --top hdfe_top \
	  $(if $(filter large,$*),$(subst -G,-G ,$(LARGE)),$(subst -G,-G ,$(SMALL))) \
	  $(RTL_SRC) $(shell cat $(CHECK_F))

test:
	python3 -m pytest -q -n auto --dist loadfile dv/tests

elab:
	mkdir -p $(BUILD)/elab
	HDFE_BUILD=large yosys -q -l $(BUILD)/elab/large.log -c syn/elab.tcl
	HDFE_BUILD=small yosys -q -l $(BUILD)/elab/small.log -c syn/elab.tcl

mutants:
	python3 dv/mutants/run_mutants.py

papr:
	python3 dv/tests/measure_papr.py

aclr:
	python3 dv/model/pa_model.py

regs:
	python3 sw/gen_regs.py

ci: lint test elab mutants

clean:
	rm -rf $(BUILD)
