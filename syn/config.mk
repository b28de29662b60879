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

# Largest array inferred as a memory, against the flow's limit of 4,096 bits
# Yosys maps these arrays to flops, as the RTL intends. The classifier compares
# every entry of its table banks each cycle (at most 2 x 3,328 bits in the small
# build and 2 x 15,360 in the large one), and the small matcher's tail FIFO
# (16 x 504) and tail slots (8 x 550) are too shallow for a RAM macro.
THR_MEMORY_BITS_classifier = $(if $(filter small,$(THR_BUILD)),6656,30720)
THR_MEMORY_BITS_matcher = $(if $(filter small,$(THR_BUILD)),8064)
export SYNTH_MEMORY_MAX_BITS = $(or $(THR_MEMORY_BITS_$(THR_UNIT)),4096)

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
# default halo its global route overflowed in the channels between them. In the small
# correlator rule group, with 24 macros at the default halo and 40%, clock tree
# synthesis found no site for a leaf buffer among the macros.
THR_HALO_egress = 4 4
THR_UTILIZATION_egress = 30
THR_HALO_verifier_store = 4 4
THR_UTILIZATION_verifier_store = 30
THR_HALO_correlator_rules_block = 4 4
THR_UTILIZATION_correlator_rules_block = 30
export MACRO_PLACE_HALO = $(or $(THR_HALO_$(THR_UNIT)),2 2)

# Floorplan
export CORE_UTILIZATION ?= $(or $(THR_UTILIZATION_$(THR_UNIT)),40)
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1

# Hold repair after global routing
# The RAM macros take 50 ps of hold. Routed wires come out faster than their
# global-route estimate, so paths into the RAMs that the repair has just cleared
# lose hold slack in detailed routing. On the small egress the worst of them ended
# at -22 ps with no margin and at -4.4 ps with a 30 ps margin. In a run repaired to
# 70 ps it ended at +22 ps, having lost 55 ps, 44 ps of it in its data path and
# 11 ps in clock skew. Units with macros repair hold to a 30 ps margin, and
# syn/pnr_grt.tcl then repairs the RAM input pins to 70 ps. That took 671 and 1,127
# hold buffers on the small egress and parser, where 70 ps on every endpoint took
# 2,005 and over 11,000. The control units have no macros.
export HOLD_SLACK_MARGIN = $(if $(filter control,$(THR_UNIT)),0,30)
export THR_MACRO_HOLD_MARGIN = 70
export PRE_GLOBAL_ROUTE_TCL = $(THR_ROOT)/syn/pnr_grt.tcl

# Hold buffer budget of that repair, in percent of the instances
# The stock flow caps hold buffers at 20% of the instances and has no variable for
# it. The verifier signature store needed over 13,000 hold buffers on a block of
# about 16,500 cells.
export THR_HOLD_BUFFER_PERCENT = $(if $(filter control,$(THR_UNIT)),20,60)

# Clock tree
# The stock post-CTS repair is skipped and run by syn/pnr_cts.tcl instead,
# after it has moved each port's delays onto the clock pins of its sinks.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(THR_ROOT)/syn/pnr_cts.tcl

# Clock tree options, the first two of them stock. A buffer every 100 um gives
# a shallower tree with less latency. The write and read clock pins of a RAM macro
# lie 0.14 um apart, so clusters of two give most RAMs a leaf buffer of their own
# (24 of 28 on the small egress), against the default four. On the verifier
# signature store that more than halves the total hold violation before repair.
# Clusters of one leave the macro tree without sinks in this OpenROAD version.
# The macro and register trees are built apart and balanced on their mean latency.
# With -no_insertion_delay the tool builds one tree instead, and on the small egress
# the worst hold slack before repair fell from -14 ps to -99 ps.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -distance_between_buffers 100 \
  -macro_clustering_size 2
