SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD   := build
RTL_F   := rtl/hdfe.f
CHECK_F := rtl/check/check.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
WAIVERS := rtl/lint_waivers.vlt

LARGE := -GNUM_ANT=4 -GNUM_LUT=12 -GNUM_COEF=40 -GNUM_LANES=64
SMALL := -GNUM_ANT=2 -GNUM_LUT=8 -GNUM_COEF=24 -GNUM_LANES=32

FLOW_HOME   ?= /opt/orfs/flow
SYN_DIR     ?= $(BUILD)/synth
SYN_WORK    := $(abspath $(SYN_DIR)/work)
SYN_MACROS   = $(sort $(shell grep -ho 'fake\(ram7\|regfile\)_[0-9]*x[0-9]*' rtl/hdfe_ram_sp.v rtl/hdfe_ram_1r1w.v))
SYN_JOBS    ?= 3
SYN_LIMIT   ?= 30m

# The alignment and actuator units run ABC once per module instance and need
# longer. The accumulator spends 29 minutes before it reaches its grid, most
# of it mapping the basis.
SYN_LONG_UNITS ?= hdfe_align hdfe_dpd_actuator hdfe_ne_accum
SYN_LONG_LIMIT ?= 60m

# The full top does not fit this machine's memory and time, so every unit is
# synthesized on its own at full size. Per-antenna units stand for one antenna.
# The largest units are listed first so they start first.
SYN_UNITS ?= hdfe_ne_accum hdfe_solver hdfe_lut_builder hdfe_align hdfe_dpd_actuator \
  hdfe_dpd_basis hdfe_adapt_ctrl hdfe_polar_clip hdfe_cfr_stage hdfe_hb_interp \
  hdfe_axi_window hdfe_obs_capture hdfe_obs_sched hdfe_tx_output hdfe_apb_regs \
  hdfe_commit_engine hdfe_tx_ingress

.PHONY: all lint lint-large lint-small test elab synth mutants papr aclr regs ci clean

all: lint test elab

lint: lint-large lint-small

lint-large lint-small: lint-%:
	verilator --lint-only -Wall -Irtl/include --top-module hdfe_top \
	  $(if $(filter large,$*),$(LARGE),$(SMALL)) $(WAIVERS) $(RTL_SRC)
	slang -q -Irtl/include --top hdfe_top \
	  $(if $(filter large,$*),$(subst -G,-G ,$(LARGE)),$(subst -G,-G ,$(SMALL))) \
	  $(RTL_SRC) $(shell cat $(CHECK_F))

# the instrumented run is the test run, so CI runs the suite once
test:
	rm -rf $(BUILD)/coverage/data
	HDFE_COVERAGE=1 python3 -m pytest -q -n auto --dist loadgroup --durations=25 dv/tests

.PHONY: coverage
coverage:
	python3 dv/coverage/report.py

elab:
	mkdir -p $(BUILD)/elab
	HDFE_BUILD=large yosys -q -l $(BUILD)/elab/large.log -c syn/elab.tcl
	HDFE_BUILD=small yosys -q -l $(BUILD)/elab/small.log -c syn/elab.tcl

# synthesis and timing run on a copy of the sources, so edits during a run do not mix in
synth:
	rm -rf $(SYN_DIR)/src $(SYN_WORK)
	mkdir -p $(SYN_DIR)/src
	cp -r rtl syn $(SYN_DIR)/src/
	-$(MAKE) -k -j $(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	set -o pipefail; python3 syn/synth_report.py $(SYN_WORK) $(SYN_UNITS) | tee $(SYN_DIR)/summary.txt

# A unit whose synthesis runs past the limit is stopped and has no reports.
# The flow runs serially because its netlist rule names two targets, and a
# parallel make would start synthesis once for each.
synth-%:
	mkdir -p $(SYN_DIR)/log
	timeout $(if $(filter $*,$(SYN_LONG_UNITS)),$(SYN_LONG_LIMIT),$(SYN_LIMIT)) $(MAKE) -j 1 -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(SYN_DIR)/src/syn/config.mk) \
	  HDFE_UNIT=$* WORK_HOME=$(SYN_WORK) synth > $(SYN_DIR)/log/$*.log 2>&1
	HDFE_DESIGN=$* HDFE_NETLIST=$(SYN_WORK)/results/asap7/$*/base/1_2_yosys.v \
	  HDFE_REPORTS=$(SYN_WORK)/reports/asap7/$*/base HDFE_SDC=$(SYN_DIR)/src/syn/hdfe.sdc \
	  HDFE_MACROS="$(SYN_MACROS)" FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -no_splash -exit $(SYN_DIR)/src/syn/sta.tcl > $(SYN_DIR)/log/$*_sta.log 2>&1

mutants:
	python3 dv/mutants/run_mutants.py

.PHONY: equiv
equiv:
	python3 dv/formal/equiv/run_equiv.py

papr:
	python3 dv/tests/measure_papr.py

aclr:
	python3 dv/model/pa_model.py

.PHONY: aclr-loop
aclr-loop:
	python3 dv/tests/measure_loop.py

regs:
	python3 sw/gen_regs.py

ci: lint test elab coverage mutants equiv

clean:
	rm -rf $(BUILD)
