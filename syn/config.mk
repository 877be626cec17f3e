# =============================================================================
# config.mk
# OpenROAD flow configuration for the block and its units
# =============================================================================

SLEC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design and size
# -----------------------------------------------------------------------------
SLEC_TOP  ?= slec_top
SLEC_SIZE ?= full

ifeq ($(SLEC_SIZE),full)
SLEC_CHANNELS := 512
SLEC_TAPS     := 1024
else ifeq ($(SLEC_SIZE),reduced)
SLEC_CHANNELS := 16
SLEC_TAPS     := 256
else
$(error SLEC_SIZE must be full or reduced)
endif

SLEC_SLOTS := $(shell echo $$(($(SLEC_CHANNELS) / 2)))

# A run assembled from part netlists first synthesizes its shell, with the
# parts left as black boxes.
SLEC_PARTS ?=

export PLATFORM           = asap7
export DESIGN_NAME        = $(SLEC_TOP)
export DESIGN_NICKNAME    = $(SLEC_TOP)
export FLOW_VARIANT       = $(SLEC_SIZE)$(if $(SLEC_PARTS),_shell)
export SYNTH_BLACKBOXES   = $(SLEC_PARTS)
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(SLEC_CHANNELS) NUM_TAPS $(SLEC_TAPS) NUM_SLOTS $(SLEC_SLOTS)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# A top takes the file list of its own name in its unit folder, or else the
# list of the unit. The block takes rtl/slec.f.
slec_expand = $(if $(1),$(foreach item,$(filter-out -f,$(file < $(SLEC_ROOT)/$(1))),$(if $(filter %.f,$(item)),$(call slec_expand,$(item)),$(SLEC_ROOT)/$(item))))

SLEC_UNIT   = $(subst $(eval) ,_,$(wordlist 1,2,$(subst _, ,$(SLEC_TOP))))
SLEC_OWN    = rtl/$(SLEC_UNIT)/$(SLEC_TOP).f
SLEC_LIST   = $(if $(filter slec_top,$(SLEC_TOP)),rtl/slec.f,$(if $(wildcard $(SLEC_ROOT)/$(SLEC_OWN)),$(SLEC_OWN),rtl/$(SLEC_UNIT)/$(SLEC_UNIT).f))
SLEC_COMMON = $(if $(filter slec_top,$(SLEC_TOP)),,rtl/common/common.f)

export VERILOG_FILES        = $(sort $(foreach list,$(SLEC_COMMON) $(SLEC_LIST),$(call slec_expand,$(list))))
export VERILOG_INCLUDE_DIRS = $(SLEC_ROOT)/rtl/include
export SDC_FILE             = $(SLEC_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The RTL is read by slang, as in lint and make elab. The generic ABC pass of
# synth is skipped, because the flow maps the logic with its own liberty ABC
# call afterwards. The adder map is left empty, because the platform's map
# places HAxp5 half adders, which the platform's DONT_USE_CELLS exclude.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# RAM macros
SLEC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach macro,$(SLEC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SLEC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Synthesis maps to the slow libraries, and every later step times and repairs
# at both corners. Each corner takes the macro libraries as well.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# Utilization and density are set per top where 40 % and 0.55 do not suit.
# slec_sched and slec_csr_cfg keep the 30 % at which they were routed, taken
# because at 40 % the first layouts of slec_sched and slec_xfer left thousands
# of violations to the detailed router. That router keeps every routed clip of
# a quarter of the die until the quarter is done, so its memory grows with the
# die area as well as with the cells. At 30 % slec_sched took about 10 GB for a
# die of 117 um, so the tops routed after it are placed at 50 %, or at 45 %
# where the pin count sets the perimeter.
SLEC_UTILIZATION_slec_sched      := 30
SLEC_UTILIZATION_slec_csr_cfg    := 30
SLEC_UTILIZATION_slec_xfer       := 50
SLEC_UTILIZATION_slec_bg_step    := 50
SLEC_UTILIZATION_slec_csr_stats  := 50
SLEC_UTILIZATION_slec_nlp        := 45
SLEC_UTILIZATION_slec_fg_mac     := 45

SLEC_DENSITY_slec_sched      := 0.45
SLEC_DENSITY_slec_csr_cfg    := 0.45
SLEC_DENSITY_slec_xfer       := 0.65
SLEC_DENSITY_slec_bg_step    := 0.65
SLEC_DENSITY_slec_csr_stats  := 0.65
SLEC_DENSITY_slec_nlp        := 0.60
SLEC_DENSITY_slec_fg_mac     := 0.60

# Density, halo and macros without GDS
export PLACE_DENSITY    = $(or $(SLEC_DENSITY_$(SLEC_TOP)),0.55)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The macro tops have their die and macro rows set by hand. The macro placer
# left five of the nine pin edges of slec_mem facing another macro across the
# 4 um of two halos, and 90 % of its die outside the macros was empty, which
# the detailed router paid for in memory. Each macro now faces a channel of
# its own logic, and the die holds little more than the macros and channels.
# The channels of slec_mem are 16 um wide, because its decoders and encoders
# take about 8,300 um2 of cells, 57 % of the rows that 10 um channels leave.
SLEC_DIE_slec_mem         := 0 0 201 251
SLEC_CORE_slec_mem        := 1.026 1.08 199.908 249.75
SLEC_DIE_slec_ingress_rx  := 0 0 140 122
SLEC_CORE_slec_ingress_rx := 1.026 1.08 138.996 120.96

ifneq ($(SLEC_DIE_$(SLEC_TOP)),)
export DIE_AREA            = $(SLEC_DIE_$(SLEC_TOP))
export CORE_AREA           = $(SLEC_CORE_$(SLEC_TOP))
export MACRO_PLACEMENT_TCL = $(SLEC_ROOT)/syn/$(SLEC_TOP)_macros.tcl
else
export CORE_UTILIZATION = $(or $(SLEC_UTILIZATION_$(SLEC_TOP)),40)
endif

# The I/O pins of the tops routed after this rule are kept 0.5 um apart (about
# ten M4 or M5 tracks), and 0.4 um on the two tops whose pin count sets the
# perimeter. With the flow's two-track default the pin placer packed 328 of
# the 442 pins of slec_sched at minimum pitch along one edge. Spreading them
# did not change the router's memory, and it is kept so that the smaller dies
# above do not crowd their edges. The tops routed before keep the default.
SLEC_PIN_SPREAD_TOPS := slec_mem slec_xfer slec_sched slec_nlp slec_ingress_rx \
                        slec_fg_mac slec_bg_step slec_csr_stats

SLEC_PIN_DISTANCE_slec_nlp    := 0.4
SLEC_PIN_DISTANCE_slec_fg_mac := 0.4

# slec_mem has 2,116 pins on a perimeter of 904 um, so they take M6 and M7 as
# well as the flow's M4 and M5. Its routing capacity is set just before global
# routing rather than at the floorplan, so that a layout can resume from its
# clock tree.
ifeq ($(SLEC_TOP),slec_mem)
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
export PRE_GLOBAL_ROUTE_TCL = $(SLEC_ROOT)/syn/slec_mem_route.tcl
endif

export PLACE_PINS_ARGS = $(if $(filter $(SLEC_TOP),$(SLEC_PIN_SPREAD_TOPS)),-min_distance $(or $(SLEC_PIN_DISTANCE_$(SLEC_TOP)),0.5))

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The first two arguments are the flow's default. -no_insertion_delay makes
# clock tree synthesis ignore sink insertion delay when it builds and balances
# the tree. Without it the fakeram clock pins of slec_mem were reached about
# 250 ps after the flops, more hold than the repair could buffer.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
