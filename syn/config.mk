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
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

SLEC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach macro,$(SLEC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SLEC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# The larger logic tops are placed at 30 % utilization, because at 40 % the
# first layouts of slec_sched and slec_xfer left thousands of violations to
# the detailed router and outgrew the memory.
SLEC_SPARSE_TOPS := slec_xfer slec_sched slec_nlp slec_ingress_rx slec_fg_mac \
                    slec_bg_step slec_csr_cfg slec_csr_stats

export CORE_UTILIZATION = $(if $(filter $(SLEC_TOP),$(SLEC_SPARSE_TOPS)),30,40)
export PLACE_DENSITY    = $(if $(filter $(SLEC_TOP),$(SLEC_SPARSE_TOPS)),0.45,0.55)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The fakeram clock pins are clustered with the flops on one tree. By default
# the flow builds the macros a tree of their own, which reached them about
# 250 ps after the flops in slec_mem, more hold than the repair could buffer.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay
