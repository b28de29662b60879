# Stock-flow settings for one unit of one build on ASAP7

THR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
THR_UNIT ?= control
THR_BUILD ?= small
THR_MACROS := $(basename $(notdir $(wildcard $(THR_ROOT)/syn/macros/*.sv)))

export PLATFORM = asap7
export DESIGN_NAME = thr_$(THR_UNIT)
export DESIGN_NICKNAME = thr_$(THR_BUILD)_$(THR_UNIT)
export THR_PNR = 1

# Sources of the build, with the RAM wrappers mapped to the platform macros. A
# submodule is its own top, and a block of syn/blocks adds its wrapper.
THR_BLOCK := $(wildcard $(THR_ROOT)/syn/blocks/thr_$(THR_UNIT).sv)
export VERILOG_FILES = $(addprefix $(THR_ROOT)/,$(shell grep '\.sv$$' $(THR_ROOT)/rtl/thr_$(THR_BUILD).f)) $(THR_BLOCK)
export VERILOG_INCLUDE_DIRS = $(THR_ROOT)/rtl
export VERILOG_DEFINES = -D THR_ASAP7 $(if $(filter small,$(THR_BUILD)),-D THR_SMALL)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit 1000000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SDC_FILE = $(THR_ROOT)/syn/thr_top.sdc

# Both corners, each with the macros' single-corner models
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach macro,$(THR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(THR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
# Halo around each macro. The egress ties the unused data bits of its RAM tiles low,
# and the flow places one tie cell beside each such pin, so its macros need wider
# channels than the default to leave rows for those cells, and a larger core to hold
# the macros with their halos. The verifier signature store packs 85 macros, and at the
# default halo its global route overflowed in the channels between them.
THR_HALO_egress = 4 4
THR_UTILIZATION_egress = 30
THR_HALO_verifier_store = 4 4
THR_UTILIZATION_verifier_store = 30
export MACRO_PLACE_HALO = $(or $(THR_HALO_$(THR_UNIT)),2 2)

# Floorplan
export CORE_UTILIZATION ?= $(or $(THR_UTILIZATION_$(THR_UNIT)),40)
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1

# Hold repair after global routing
# The RAM macros take 50 ps of hold. On the small egress, paths into them that the
# repair on global-route parasitics had cleared came out of detailed routing at -22 ps
# at the fast corner, so units with macros repair hold to a 30 ps margin. The control
# units have no macros.
export HOLD_SLACK_MARGIN = $(if $(filter control,$(THR_UNIT)),0,30)

# Clock tree
# The stock post-CTS repair is skipped and run by syn/pnr_cts.tcl instead,
# after it has moved each port's delays onto the clock pins of its sinks.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(THR_ROOT)/syn/pnr_cts.tcl

# Clock tree options, the first two of them stock. A buffer every 100 um gives
# a shallower tree with less latency. At most two RAM clock pins of 25 fF share
# a leaf buffer, against the default four, which on the verifier signature store
# more than halves the total hold violation before repair.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -distance_between_buffers 100 \
  -macro_clustering_size 2
