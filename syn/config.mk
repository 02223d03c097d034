# OpenROAD flow configuration, large build on ASAP7

HDFE_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)

# design, hdfe_top or one unit
HDFE_UNIT ?= hdfe_top

# build sizes, each passed to the units that take it
HDFE_SIZE ?= large
HDFE_SIZES_large := NUM_ANT=4 NUM_LUT=12 NUM_COEF=40 NUM_LANES=64
HDFE_SIZES_small := NUM_ANT=2 NUM_LUT=8 NUM_COEF=24 NUM_LANES=32
# smallest set the RTL accepts with every unit present, for the gate-level test
HDFE_SIZES_gate  := NUM_ANT=1 NUM_LUT=8 NUM_COEF=24 NUM_LANES=4
HDFE_SIZES := $(HDFE_SIZES_$(HDFE_SIZE))
HDFE_UNIT_SIZES := $(foreach size,$(HDFE_SIZES),$(if $(shell grep -lE \
  'parameter +(integer +)?$(word 1,$(subst =, ,$(size)))\b' $(HDFE_ROOT)/rtl/$(HDFE_UNIT).v),$(subst =, ,$(size))))

# parameters set by the instance in hdfe_top or in the parent unit
HDFE_PARAMS_hdfe_axi_window := ID_W 4 MAT_TARGET 1
HDFE_PARAMS_hdfe_cfr_rsqrt  := SIDE_W 57

# the correlator is laid out with 2 of its 16 lanes, and the capture buffer
# with 2 of the 8 macros of each signal
HDFE_PARAMS_hdfe_align_corr := LANES 2
HDFE_PARAMS_hdfe_obs_capbuf := MACROS 2

export PLATFORM         = asap7
export DESIGN_NAME      = $(HDFE_UNIT)
export DESIGN_NICKNAME  = $(HDFE_UNIT)

export VERILOG_FILES        = $(addprefix $(HDFE_ROOT)/,$(shell grep -v '^+' $(HDFE_ROOT)/rtl/hdfe.f))
export VERILOG_INCLUDE_DIRS = $(HDFE_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = $(HDFE_UNIT_SIZES) $(HDFE_PARAMS_$(HDFE_UNIT))
export SDC_FILE             = $(HDFE_ROOT)/syn/hdfe.sdc

# A unit is flattened before mapping, so ABC runs once per unit instead of
# once per uniquified module. The units below keep their hierarchy, because
# ABC on the whole flattened unit does not finish within the time limit.
HDFE_HIER_UNITS := hdfe_top hdfe_ne_accum hdfe_align hdfe_dpd_actuator
HDFE_HIER := $(filter $(HDFE_HIER_UNITS),$(HDFE_UNIT))

export SYNTH_HIERARCHICAL = $(if $(HDFE_HIER),1,0)

# The frontend builds one module per distinct instance body, so ABC maps the
# accumulator's 68 lanes and 80 basis multipliers once each, and the top's
# repeated units likewise.
HDFE_SHARED_UNITS := hdfe_ne_accum hdfe_top

export SYNTH_SLANG_ARGS = $(if $(filter $(HDFE_SHARED_UNITS),$(HDFE_UNIT)),--disable-instance-caching=false)

# A hierarchical run skips FSM extraction in its second coarse pass. The
# first pass has already extracted the FSMs, and a second extraction leaves
# adders unconnected (hdfe_align peak_len_reg), so that Yosys crashes.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc $(if $(HDFE_HIER),-nofsm)
export ADDER_MAP_FILE     =

# The actuator and the top are mapped with ABC's area script, which needs
# 2.3 times less time per lane than the speed script. A lane keeps 1.3 ns of slack either
# way, but comes out about 1.4 times larger.
HDFE_ABC_AREA_UNITS := hdfe_dpd_actuator hdfe_top
export ABC_AREA = $(if $(filter $(HDFE_ABC_AREA_UNITS),$(HDFE_UNIT)),1,0)

# The clip's square-root table is a 512 x 29 case statement, which Yosys
# counts as a memory before mapping it to logic. The RAM wrappers keep every
# writable array at 4,096 bits or less, and syn/synth_report.py checks that
# only constant tables pass this limit.
export SYNTH_MEMORY_MAX_BITS = 16384

# macros instantiated by the RAM wrappers
HDFE_MACROS := $(sort $(shell grep -ho 'fake\(ram7\|regfile\)_[0-9]*x[0-9]*' $(HDFE_ROOT)/rtl/hdfe_ram_sp.v $(HDFE_ROOT)/rtl/hdfe_ram_1r1w.v))

export ADDITIONAL_LEFS = $(foreach macro,$(HDFE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HDFE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The AXI window's memory ports give it 3,170 pins, the engine registers
# 2,930 and the register file's setting outputs 7,390 (4,274 in the small
# build), more than the edge of a core at 40% holds, so their cores are made
# larger. A setting for one build size names the size after the unit.
HDFE_CORE_UTIL_hdfe_axi_window      := 25
HDFE_CORE_UTIL_hdfe_apb_regs        := 11
HDFE_CORE_UTIL_hdfe_apb_regs_small  := 15
HDFE_CORE_UTIL_hdfe_adapt_regs      := 30

export CORE_UTILIZATION = $(or $(HDFE_CORE_UTIL_$(HDFE_UNIT)_$(HDFE_SIZE)),$(HDFE_CORE_UTIL_$(HDFE_UNIT)),40)
export PLACE_DENSITY    = 0.5
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The capture buffer's macros are placed by hand, each with its pin edge
# facing a channel of standard cells. The macro placer left two pin edges
# 4 um from the back of the next macro, where no cell fits, and their write
# data and hold buffers, placed 80 um away, failed the slew limit.
HDFE_MACRO_PLACEMENT_hdfe_obs_capbuf := $(HDFE_ROOT)/syn/capbuf_macros.tcl

export MACRO_PLACEMENT_TCL = $(HDFE_MACRO_PLACEMENT_$(HDFE_UNIT))

# The LUT builder's accumulator macro is clocked 24 ps after the registers
# that drive its write address, and with the default margin the hold repair
# on global-route parasitics left those paths 11.7 ps short at the BC corner
# after the detailed route. Its hold repair is therefore run to 25 ps.
HDFE_HOLD_MARGIN_hdfe_lut_builder := 25

# The capture buffer's write data and address inputs kept 0.7 ps of hold
# slack at the WC corner after global route with the default margin, so its
# hold repair is run to 20 ps to leave room for the detailed route.
HDFE_HOLD_MARGIN_hdfe_obs_capbuf := 20
# The solver's preparation unit kept -2.1 ps at the WC corner after the
# route on its path from word_reg to the load_data port, and still -2.4 ps
# with its setup repair run to 30 ps. The setting exports itself for that
# unit alone, so that the other layouts keep their sources.
HDFE_SETUP_MARGIN_hdfe_solver_prep := $(if $(filter hdfe_solver_prep,$(HDFE_UNIT)),$(eval export SETUP_SLACK_MARGIN := 30))

export HOLD_SLACK_MARGIN = $(or $(HDFE_HOLD_MARGIN_$(HDFE_UNIT)),0)

# After the detailed route the capture buffer's placement buffers on its
# long write-data nets passed the 320 ps slew limit by up to 80 ps at the
# WC corner, and the resizer does not run after that route, so its design
# repair aims 30% below the limit.
HDFE_SLEW_MARGIN_hdfe_obs_capbuf := 30

export SLEW_MARGIN = $(HDFE_SLEW_MARGIN_$(HDFE_UNIT))
