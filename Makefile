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
# longer. The accumulator took 23 minutes in the last whole make synth, most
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

.PHONY: all lint lint-large lint-small test elab synth sta-top pnr pnr-src mutants papr aclr regs ci clean

all: lint test elab

lint: lint-large lint-small

lint-large lint-small: lint-%:
	verilator --lint-only -Wall -Irtl/include --top-module hdfe_top \
	  $(if $(filter large,$*),$(LARGE),$(SMALL)) $(WAIVERS) $(RTL_SRC)
	slang -q --threads $$(nproc) -Irtl/include --top hdfe_top \
	  $(if $(filter large,$*),$(subst -G,-G ,$(LARGE)),$(subst -G,-G ,$(SMALL))) \
	  $(RTL_SRC) $(shell cat $(CHECK_F))

# The instrumented run is the test run, so CI runs the suite once. The
# benches compile through ccache in $(CCACHE_DIR) where it is installed, and
# its counts of this run are printed at the end.
test: export CCACHE_DIR ?= $(abspath $(BUILD)/ccache)

test:
	rm -rf $(BUILD)/coverage/data
	-ccache --zero-stats > /dev/null 2>&1
	HDFE_COVERAGE=1 python3 -m pytest -q -n auto --dist loadgroup --durations=25 \
	  --junitxml=$(BUILD)/coverage/tests.xml dv/tests
	-ccache --show-stats 2> /dev/null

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

# The paths between units are timed on the netlist of make gate-synth, the
# only one that holds the whole top. The netlist is built again when the RTL
# or its synthesis script is newer.
STA_DIR   ?= $(BUILD)/sta_top
STA_GLUE  := hdfe_top hdfe_tx_path hdfe_adapt_engine hdfe_adapt_regs hdfe_adapt_mat hdfe_adapt_ctrl_mem
STA_UNITS := $(SYN_UNITS) $(STA_GLUE)

sta-top:
	if [ ! -f $(GATE_NETLIST) ] || [ -n "$$(find rtl syn/gate_synth.tcl syn/gate_cells.v \
	  -newer $(GATE_NETLIST) -print -quit)" ]; then $(MAKE) gate-synth; fi
	test -f $(GATE_NETLIST)
	rm -rf $(STA_DIR)
	mkdir -p $(STA_DIR)
	cp syn/hdfe.sdc syn/sta_top.tcl $(STA_DIR)/
	ulimit -v $(GATE_MEMORY) && HDFE_NETLIST=$(abspath $(GATE_NETLIST)) HDFE_REPORTS=$(STA_DIR) \
	  HDFE_SDC=$(STA_DIR)/hdfe.sdc HDFE_MACROS="$(SYN_MACROS)" HDFE_UNITS="$(STA_UNITS)" HDFE_GLUE="$(STA_GLUE)" FLOW_HOME=$(FLOW_HOME) \
	  $(GATE_TIME) -o $(STA_DIR)/time.txt sta -no_init -no_splash -exit $(STA_DIR)/sta_top.tcl > $(STA_DIR)/sta.log 2>&1
	set -o pipefail; python3 syn/sta_top_report.py $(STA_DIR) | tee $(STA_DIR)/summary.txt
	cat $(STA_DIR)/time.txt

# Layouts run on their own copy of the sources like synthesis. A layout is
# named by its unit, or by unit.size for a reduced parameter set.
PNR_DIR    ?= $(BUILD)/pnr
PNR_WORK   := $(abspath $(PNR_DIR)/work)
PNR_JOBS   ?= 3
PNR_LIMIT  ?= 150m
PNR_CORES  ?= 1
PNR_SRC    ?= $(PNR_DIR)/src
PNR_LAYOUTS ?= hdfe_tx_ingress hdfe_commit_engine hdfe_obs_sched hdfe_adapt_ctrl \
  hdfe_adapt_ctrl_mem hdfe_adapt_regs hdfe_adapt_mat hdfe_axi_window hdfe_apb_regs.small \
  hdfe_lut_builder hdfe_polar_clip hdfe_hb_interp \
  hdfe_out_trim hdfe_out_step hdfe_out_ramp hdfe_out_egress hdfe_out_power hdfe_out_ovp hdfe_out_meter \
  hdfe_cfr_gen hdfe_cfr_detect hdfe_cfr_rsqrt hdfe_cfr_excess hdfe_cfr_pulse_mem hdfe_cfr_delay \
  hdfe_solver_prep hdfe_solver_factor hdfe_solver_subst hdfe_solver_cmac \
  hdfe_dpd_basis.small hdfe_dpd_mag hdfe_dpd_lut_lane hdfe_dpd_lut_port hdfe_dpd_lut_tree \
  hdfe_ne_lane hdfe_ne_front hdfe_ne_fp32 hdfe_ne_mat_word \
  hdfe_align_corr hdfe_align_farrow hdfe_align_peak hdfe_align_slope hdfe_align_solve hdfe_align_square hdfe_align_window \
  hdfe_obs_capbuf

# units whose netlists make gate-units checks
GATE_UNIT_LAYOUTS ?= hdfe_tx_ingress hdfe_commit_engine hdfe_obs_sched hdfe_adapt_ctrl \
  hdfe_axi_window hdfe_dpd_lut_lane hdfe_dpd_mag

pnr_unit = $(word 1,$(subst ., ,$1))
pnr_size = $(or $(word 2,$(subst ., ,$1)),large)

# A finished layout records the digest of its own sources (the RTL of its
# unit and of the modules named there, the includes, the lines of
# syn/config.mk that are not another unit's settings, syn/hdfe.sdc and the
# layout scripts), and make pnr runs again only the layouts whose digest
# differs from that of the sources copied now, so a whole run can span
# several starts. The report fails on a layout of other sources.
PNR_DIGEST = python3 syn/pnr_report.py --digest $(PNR_SRC)

pnr: pnr-src
	todo=; \
	for layout in $(PNR_LAYOUTS); do \
	  digest=$$($(PNR_DIGEST) $$layout) && [ -n "$$digest" ] || exit 1; \
	  [ "$$(cat $(PNR_WORK)/sources/$$layout 2>/dev/null)" = "$$digest" ] || todo="$$todo pnr-$$layout"; \
	done; \
	echo "layouts to run:$${todo:- none}"; \
	[ -z "$$todo" ] || $(MAKE) -k -j $(PNR_JOBS) $$todo || true
	set -o pipefail; python3 syn/pnr_report.py --sources $(PNR_SRC) $(PNR_WORK) $(PNR_LAYOUTS) | tee $(PNR_DIR)/summary.txt

# A layout started on its own takes its sources from PNR_SRC, so a later
# copy does not change the sources of a layout that is still running.
pnr-src:
	rm -rf $(PNR_SRC)
	mkdir -p $(PNR_SRC)
	cp -r rtl syn $(PNR_SRC)/

pnr-%:
	mkdir -p $(PNR_DIR)/log $(PNR_WORK)/sources
	rm -rf $(PNR_WORK)/*/asap7/$(call pnr_unit,$*)/$(call pnr_size,$*) $(PNR_WORK)/sources/$*
	digest=$$($(PNR_DIGEST) $*) && \
	timeout $(PNR_LIMIT) $(MAKE) -j 1 -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_SRC)/syn/config.mk) \
	  HDFE_UNIT=$(call pnr_unit,$*) HDFE_SIZE=$(call pnr_size,$*) FLOW_VARIANT=$(call pnr_size,$*) \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_WORK) > $(PNR_DIR)/log/$*.log 2>&1 && \
	HDFE_RESULTS=$(PNR_WORK)/results/asap7/$(call pnr_unit,$*)/$(call pnr_size,$*) \
	  HDFE_REPORTS=$(PNR_WORK)/reports/asap7/$(call pnr_unit,$*)/$(call pnr_size,$*) \
	  HDFE_MACROS="$(SYN_MACROS)" FLOW_HOME=$(FLOW_HOME) \
	  openroad -no_init -no_splash -exit $(PNR_SRC)/syn/pnr_sta.tcl > $(PNR_DIR)/log/$*_sta.log 2>&1 && \
	echo $$digest > $(PNR_WORK)/sources/$*

# gate-level test of the top at the smallest parameter set
GATE_DIR     ?= $(BUILD)/gate
GATE_PARAMS  := NUM_ANT=1 NUM_LUT=8 NUM_COEF=24 NUM_LANES=4
GATE_SIZES   := $(addprefix -Phdfe_gate_tb.,$(GATE_PARAMS))
GATE_NETLIST  = $(GATE_DIR)/hdfe_top.v
GATE_LIMIT   ?= 45m
GATE_MEMORY  ?= 8388608
CELL_MODELS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TIME     = /usr/bin/time -f '%e s wall, %M KB peak'
GATE_PASSED   = ! grep -q '^FAIL' $(1) && grep -q '^PASS' $(1)

# Synthesis runs Yosys on its own script rather than the flow, because the
# flow's ABC mapping of the accumulator's basis runs out of memory. The netlist is
# moved into place only after it has passed the cell check.
gate-synth:
	rm -rf $(GATE_DIR)/src $(GATE_DIR)/synth $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)/src $(GATE_DIR)/synth
	cp -r rtl syn $(GATE_DIR)/src/
	ulimit -v $(GATE_MEMORY) && cd $(GATE_DIR)/src && HDFE_GATE_PARAMS="$(GATE_PARAMS)" \
	  HDFE_GATE_NETLIST=$(abspath $(GATE_DIR)/synth/hdfe_top.v) FLOW_HOME=$(FLOW_HOME) \
	  $(GATE_TIME) -o $(abspath $(GATE_DIR)/synth/time.txt) \
	  timeout $(GATE_LIMIT) yosys -q -l $(abspath $(GATE_DIR)/synth/yosys.log) -c syn/gate_synth.tcl
	set -o pipefail; python3 syn/gate_check.py $(GATE_DIR)/synth/hdfe_top.v --top hdfe_top --cells $(CELL_MODELS) \
	  --macros $(SYN_MACROS) | tee $(GATE_DIR)/synth/check.txt
	mv $(GATE_DIR)/synth/hdfe_top.v $(GATE_NETLIST)
	awk '/Count including submodules/ { top = 1 } top && / cells$$/ { print; exit }' $(GATE_DIR)/synth/hdfe_top.stat
	cat $(GATE_DIR)/synth/time.txt

# The same testbench runs on the RTL and on the netlist, and both traces of
# every output must match. The netlist is simulated as a copy in which every
# combinational cell is written as assignments (dv/gate/inline_cells.py),
# because Icarus runs out of GATE_MEMORY on the cell instances. Each inlined
# cell type must first match its vendor model on every input of 0, 1 and X.
# The netlist compile and run are held to GATE_MEMORY like synthesis.
gate: gate-rtl
	test -f $(GATE_NETLIST)
	rm -rf $(GATE_DIR)/net
	mkdir -p $(GATE_DIR)/net
	set -o pipefail; python3 dv/gate/inline_cells.py $(GATE_NETLIST) $(GATE_DIR)/net/netlist.v \
	  --cells $(CELL_MODELS) --macros $(SYN_MACROS) --check $(GATE_DIR)/net/cell_check.v \
	  | tee $(GATE_DIR)/net/cells.txt
	iverilog -g2005 -s hdfe_cell_check -o $(GATE_DIR)/net/cell_check.vvp $(GATE_DIR)/net/cell_check.v \
	  $(CELL_MODELS)
	vvp -n $(GATE_DIR)/net/cell_check.vvp > $(GATE_DIR)/net/cell_check.log
	grep -E '^(PASS|FAIL)' $(GATE_DIR)/net/cell_check.log | head -n 20
	$(call GATE_PASSED,$(GATE_DIR)/net/cell_check.log)
	ulimit -v $(GATE_MEMORY) && $(GATE_TIME) -o $(GATE_DIR)/net/compile_time.txt \
	  iverilog -g2005 -Irtl/include -s hdfe_gate_tb $(GATE_SIZES) -o $(GATE_DIR)/net/sim.vvp \
	  dv/gate/hdfe_gate_tb.v dv/gate/hdfe_gate_macros.v $(GATE_DIR)/net/netlist.v $(CELL_MODELS)
	ulimit -v $(GATE_MEMORY) && cd $(GATE_DIR)/net && $(GATE_TIME) -o run_time.txt vvp -n sim.vvp > sim.log
	grep -E '^(PASS|FAIL)' $(GATE_DIR)/net/sim.log | head -n 20
	$(call GATE_PASSED,$(GATE_DIR)/net/sim.log)
	python3 dv/gate/trace_compare.py $(GATE_DIR)/rtl/trace.txt $(GATE_DIR)/net/trace.txt
	cat $(GATE_DIR)/rtl/run_time.txt $(GATE_DIR)/net/compile_time.txt $(GATE_DIR)/net/run_time.txt

# The RTL runs twice. The first run writes the trace that the netlist runs
# are compared with. The second gives the excess registers of the CFR
# generators a known power-up value and fails on any unknown DAC sample
# while tvalid is high, and its trace must match the first wherever the
# first is known.
gate-rtl:
	rm -rf $(GATE_DIR)/rtl $(GATE_DIR)/xcheck
	mkdir -p $(GATE_DIR)/rtl $(GATE_DIR)/xcheck
	iverilog -g2005 -DSYNTHESIS -DHDFE_GATE_RTL -Irtl/include -s hdfe_gate_tb $(GATE_SIZES) \
	  -o $(GATE_DIR)/rtl/sim.vvp dv/gate/hdfe_gate_tb.v dv/gate/hdfe_gate_macros.v $(RTL_SRC)
	cd $(GATE_DIR)/rtl && $(GATE_TIME) -o run_time.txt vvp -n sim.vvp > sim.log
	grep -E '^(PASS|FAIL)' $(GATE_DIR)/rtl/sim.log | head -n 20
	$(call GATE_PASSED,$(GATE_DIR)/rtl/sim.log)
	iverilog -g2005 -DSYNTHESIS -DHDFE_GATE_RTL -DHDFE_GATE_XCHECK -Irtl/include -s hdfe_gate_tb \
	  $(GATE_SIZES) -o $(GATE_DIR)/xcheck/sim.vvp dv/gate/hdfe_gate_tb.v dv/gate/hdfe_gate_macros.v \
	  $(RTL_SRC)
	cd $(GATE_DIR)/xcheck && $(GATE_TIME) -o run_time.txt vvp -n sim.vvp > sim.log
	grep -E '^(PASS|FAIL)' $(GATE_DIR)/xcheck/sim.log | head -n 20
	$(call GATE_PASSED,$(GATE_DIR)/xcheck/sim.log)
	python3 dv/gate/trace_compare.py $(GATE_DIR)/rtl/trace.txt $(GATE_DIR)/xcheck/trace.txt \
	  --name "known power-up run"

# The netlist of the top with the adaptation engine replaced by its RTL,
# which fits the memory limit with the vendor model of every other cell. It
# needs the RTL trace of make gate-rtl.
GATE_ENGINE := hdfe_adapt_engine$$hdfe_top.u_engine

gate-engine-rtl:
	test -f $(GATE_NETLIST)
	test -f $(GATE_DIR)/rtl/trace.txt
	rm -rf $(GATE_DIR)/engine_rtl
	mkdir -p $(GATE_DIR)/engine_rtl
	python3 dv/gate/rtl_island.py $(GATE_NETLIST) '$(GATE_ENGINE)' hdfe_adapt_engine \
	  $(GATE_DIR)/engine_rtl/netlist.v --params $(GATE_PARAMS)
	ulimit -v $(GATE_MEMORY) && $(GATE_TIME) -o $(GATE_DIR)/engine_rtl/compile_time.txt \
	  iverilog -g2005 -DSYNTHESIS -Irtl/include -s hdfe_gate_tb $(GATE_SIZES) -o $(GATE_DIR)/engine_rtl/sim.vvp \
	  dv/gate/hdfe_gate_tb.v dv/gate/hdfe_gate_macros.v $(GATE_DIR)/engine_rtl/netlist.v \
	  $(filter-out rtl/hdfe_top.v,$(RTL_SRC)) $(CELL_MODELS)
	ulimit -v $(GATE_MEMORY) && cd $(GATE_DIR)/engine_rtl && $(GATE_TIME) -o run_time.txt vvp -n sim.vvp > sim.log
	grep -E '^(PASS|FAIL)' $(GATE_DIR)/engine_rtl/sim.log | head -n 20
	$(call GATE_PASSED,$(GATE_DIR)/engine_rtl/sim.log)
	python3 dv/gate/trace_compare.py $(GATE_DIR)/rtl/trace.txt $(GATE_DIR)/engine_rtl/trace.txt
	cat $(GATE_DIR)/engine_rtl/compile_time.txt $(GATE_DIR)/engine_rtl/run_time.txt

# reset from X of the unit netlists that make pnr synthesized
gate-units: $(addprefix gate-unit-,$(GATE_UNIT_LAYOUTS))

# Payloads are not reset, because a reset valid, start or request output
# qualifies each of them, so they may stay unknown after reset.
GATE_DATA_hdfe_tx_ingress    := m_data m_sb
GATE_DATA_hdfe_adapt_ctrl    := build_bank build_epoch eng_flip_bank eng_flip_epoch mat_cycles
GATE_DATA_hdfe_axi_window    := m_tgt_req_addr m_tgt_req_wdata s_axi_bid s_axi_rdata s_axi_rid
GATE_DATA_hdfe_dpd_lut_lane  := m_real m_imag

gate-unit-%:
	mkdir -p $(GATE_DIR)/unit
	python3 dv/gate/unit_reset_tb.py $(PNR_WORK)/results/asap7/$(call pnr_unit,$*)/$(call pnr_size,$*)/1_2_yosys.v \
	  $(call pnr_unit,$*) $(GATE_DIR)/unit/$*_tb.v --data $(GATE_DATA_$(call pnr_unit,$*))
	iverilog -g2005 -s hdfe_unit_reset_tb -o $(GATE_DIR)/unit/$*.vvp $(GATE_DIR)/unit/$*_tb.v \
	  $(PNR_WORK)/results/asap7/$(call pnr_unit,$*)/$(call pnr_size,$*)/1_2_yosys.v $(CELL_MODELS) \
	  dv/gate/hdfe_gate_macros.v
	vvp -n $(GATE_DIR)/unit/$*.vvp | tee $(GATE_DIR)/unit/$*.log | grep '^PASS'

mutants:
	python3 dv/mutants/run_mutants.py

.PHONY: equiv formal gate gate-engine-rtl gate-rtl gate-synth gate-units
equiv:
	python3 dv/formal/equiv/run_equiv.py

formal:
	python3 dv/formal/run_formal.py

papr:
	python3 dv/tests/measure_papr.py

aclr:
	python3 dv/model/pa_model.py

.PHONY: aclr-loop
aclr-loop:
	python3 dv/tests/measure_loop.py

regs:
	python3 sw/gen_regs.py

ci: lint test elab coverage formal mutants equiv

clean:
	rm -rf $(BUILD)
