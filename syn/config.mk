ydm_syn_dir := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ydm_root := $(patsubst %/,%,$(dir $(ydm_syn_dir)))

# unit under build
# YDM_UNIT picks a row below. A unit without a row is the module ydm_$(YDM_UNIT)
# with its default parameters.
YDM_UNIT ?= large

ydm_top_large := ydm_top
ydm_params_large := NUM_CHANNELS 4 NUM_PORTS 6 RDQ_DEPTH 64 WRQ_DEPTH 48

ydm_top_small := ydm_top
ydm_params_small := NUM_CHANNELS 1 NUM_PORTS 2 RDQ_DEPTH 32 WRQ_DEPTH 24

ydm_params_channel := NUM_PORTS 6 RDQ_DEPTH 64 WRQ_DEPTH 48
ydm_params_port := NUM_CHANNELS 4
ydm_params_port_arb := NUM_PORTS 6
ydm_params_regs := NUM_CHANNELS 4 NUM_PORTS 6 RDQ_DEPTH 64 WRQ_DEPTH 48
ydm_params_opctl := NUM_CHANNELS 4 NUM_PORTS 6

# top-level glue of the large build, with the channels and ports left as black boxes
ydm_top_glue := ydm_top
ydm_params_glue := $(ydm_params_large)
ydm_blackboxes_glue := ydm_channel ydm_port

# queue units at reduced depths, for layout
ydm_top_txq_small := ydm_txq
ydm_params_txq_small := RDQ_DEPTH 32 WRQ_DEPTH 24
ydm_top_txq_reduced := ydm_txq
ydm_params_txq_reduced := RDQ_DEPTH 16 WRQ_DEPTH 12
ydm_top_sched_small := ydm_sched
ydm_params_sched_small := RDQ_DEPTH 32 WRQ_DEPTH 24
ydm_top_sched_reduced := ydm_sched
ydm_params_sched_reduced := RDQ_DEPTH 16 WRQ_DEPTH 12

# check WR unit, past 40,000 cells at 48 write entries
ydm_top_ecc_wcheck_reduced := ydm_ecc_wcheck
ydm_params_ecc_wcheck_reduced := WRQ_DEPTH 12

YDM_TOP ?= $(or $(ydm_top_$(YDM_UNIT)),ydm_$(YDM_UNIT))
YDM_PARAMS ?= $(ydm_params_$(YDM_UNIT))

# sources
ydm_sources := $(filter %.sv,$(shell cd $(ydm_root) && slang -q --parse-only \
  -F syn/ydm_synth.f --Mall /dev/stdout))

export PLATFORM = asap7
export DESIGN_NAME = $(YDM_TOP)
export DESIGN_NICKNAME = ydm_$(YDM_UNIT)
export VERILOG_FILES = $(addprefix $(ydm_root)/,$(ydm_sources))
export VERILOG_INCLUDE_DIRS = $(ydm_root)/rtl/include
export VERILOG_DEFINES = -D YDM_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(YDM_PARAMS)
export SDC_FILE = $(ydm_syn_dir)/constraints.sdc
export SYNTH_BLACKBOXES = $(ydm_blackboxes_$(YDM_UNIT))
export SYNTH_CANONICALIZE_TCL = $(if $(SYNTH_BLACKBOXES),$(ydm_syn_dir)/blackbox_params.tcl)

# synthesis
export SYNTH_HDL_FRONTEND = slang
# The check WR payload FIFO of each channel holds 8 x 576 bits in flops, above the flow's
# default guard of 4,096 bits per inferred memory.
export SYNTH_MEMORY_MAX_BITS = 4608
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export NUM_CORES ?= $(shell nproc)

# The final mapping runs one ABC per module. A flat channel does not finish in
# an hour, so the channel and port units keep their modules.
ydm_hierarchical_channel := 1
ydm_hierarchical_port := 1
ydm_hierarchical_glue := 1
ydm_hierarchical_small := 1

export SYNTH_HIERARCHICAL ?= $(or $(ydm_hierarchical_$(YDM_UNIT)),0)

# The size estimate that picks the kept modules stops at a black box, so the
# glue keeps every module.
ifeq ($(YDM_UNIT),glue)
export SYNTH_MINIMUM_KEEP_SIZE =
endif

# The slang frontend gives every instance a module of its own, so a whole run of
# the large build maps four channels and six ports and did not finish in 90
# minutes. The large build is assembled instead from the glue netlist and one
# netlist each of the channel and the port, which are synthesized at large
# parameters with index 0. Every copy uses that netlist. The copies differ only
# in the constant that a piece's channel or port field is compared with, so the
# assembly is for timing and is not simulated.
ydm_netlists_large := glue channel port

export SYNTH_NETLIST_FILES = $(foreach unit,$(ydm_netlists_$(YDM_UNIT)),\
  $(WORK_HOME)/results/$(PLATFORM)/ydm_$(unit)/base/1_2_yosys.v)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register file macros
ydm_macros := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ydm_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ydm_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan
# Units with wide ports were first sized by their pins at the placer's default of
# one pin every second track on M4 and M5, which made their dies large and their
# clock trees long. The units below place a pin on every track of two layers per
# edge instead, so their dies are sized by their cells.
ydm_pin_bound := phy_if port_rseq rdret regs wrdata txq_reduced sched_reduced

# The reduced scheduler's address and owner inputs gather on its right edge,
# where a pin on every track of M4 and M6 (21 per 0.57 um gcell) matched the
# edge gcells' whole horizontal capacity after derating, so global routing
# overflowed there. Its pins take every second track, as do those of the write
# data path, whose 3,456 write line inputs gather on its left edge.
ydm_pin_tracks_sched_reduced := 2
ydm_pin_tracks_wrdata := 2

# The reduced queues' router stalled 30% into its first pass with 1,202
# violations and pins on every track, so their pins take every second track too.
ydm_pin_tracks_txq_reduced := 2

# The registers' router fell from 8,499 to 1,312 violations in two passes and
# then stalled with pins on every track on edges of up to 1,736 pins.
ydm_pin_tracks_regs := 2

ifneq ($(filter $(YDM_UNIT),$(ydm_pin_bound)),)
export PLACE_PINS_ARGS = -min_distance $(or $(ydm_pin_tracks_$(YDM_UNIT)),1) -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

ydm_utilization_port_arb := 30
ydm_utilization_refresh := 15
ydm_utilization_seq := 8

# 4,550 pins, about half the slots of four layers
ydm_utilization_port_rseq := 35

# 2,308 pins beside eight register file macros, which with their halos take
# about 5,500 um2 of the core
ydm_utilization_rdret := 25

# 5,302 pins, mostly the sequence tables, configuration and counters
ydm_utilization_regs := 35

# 7,452 pins beside 22 register file macros with their halos. At 25% the core
# was eight times the cell area, and hold repair after clock tree synthesis
# added 6,645 buffers. At 40% global routing overflowed 3,821 times, mostly
# horizontally along the right edge and the bottom middle, where the macro
# placer had set a column and a row of macros against the core edge: their M1
# to M4 blockage lay across the escape routes of about 2,300 pins on the right
# edge, which then all had to climb to M6. The macros are therefore placed by
# hand in the middle (syn/wrdata_macros.tcl). At 30% with that placement the
# longer clock tree left 2,213 hold violations of up to 203 ps, and
# hold repair stopped at its buffer limit, so the core stays at 40%.
ydm_utilization_wrdata := 40
ifeq ($(YDM_UNIT),wrdata)
export MACRO_PLACEMENT_TCL = $(ydm_syn_dir)/wrdata_macros.tcl

# The pin placer set the clock pin of the write data path in the top right
# corner, about 130 um of wire from the root of its clock tree, and the clock
# reached the flops 375 to 407 ps after the edge at the slow corner. Every hold
# violation then ran from an input port, whose minimum delay is 208 ps, and
# hold repair stopped at its limit of 8,099 buffers. The clock pin is therefore
# kept to the middle of the top edge, which takes about 70 ps off the latency.
export IO_CONSTRAINTS = $(ydm_syn_dir)/wrdata_pins.tcl

# About 1,400 input paths still need hold buffers, and with repair aimed 10 ps
# above zero four of them ended 1.8 ps short at the fast corner after routing,
# so hold repair aims 20 ps above zero.
export HOLD_SLACK_MARGIN = 20
endif

# 2,628 pins on the reduced queues
ydm_utilization_txq_reduced := 35

# At 40% global routing left M2 and M3 of the reduced scheduler 49% and 47%
# used, where the port arbiter passed with 42% and 36%.
ydm_utilization_sched_reduced := 35

# 64-entry tag table, whose id compare and pick fan in across every row
ydm_utilization_port_tags := 35

export CORE_UTILIZATION ?= $(or $(ydm_utilization_$(YDM_UNIT)),40)

# The macro placer puts macros against the core edge, so units with macros get a
# wider margin for the routes from their pins to pass the macros.
ydm_margin_rdret := 4
ydm_margin_wrdata := 4

export CORE_MARGIN ?= $(or $(ydm_margin_$(YDM_UNIT)),1)

# The register file pins sit in one column on one side of the macro, so the
# macros get a wide side halo for those pins to fan out to the cells. An 8 x 4
# halo left the macro placer no room for the cells at 30%.
ydm_halo_rdret := 6 3

# A 4 x 2 halo still leaves 8 um between two facing pin columns, and lets the
# write data path's 22 macros fit a core at 40%.
ydm_halo_wrdata := 4 2

export MACRO_PLACE_HALO = $(or $(ydm_halo_$(YDM_UNIT)),2 2)

# The placer's target density is 0.2 above the cell density, so a larger core
# gave the tag table's compare and pick logic no more room, and its router
# stalled at 25% and 40%. Its cells are spread over the whole core instead of
# padded, because the padding raised the router's memory.
ydm_density_addon_port_tags := 0.05

export PLACE_DENSITY_LB_ADDON ?= $(or $(ydm_density_addon_$(YDM_UNIT)),0.2)

# The tag table's cut-through path had 5 ps of setup slack after global routing
# and lost 14 ps in detailed routing, because timing repair stops at zero slack.
# Its repair aims 50 ps above zero instead.
ydm_setup_margin_port_tags := 50

export SETUP_SLACK_MARGIN ?= $(or $(ydm_setup_margin_$(YDM_UNIT)),0)

# With its pins on every second track the reduced scheduler's router still
# stalled, at 2,964 violations in its third pass, 63% of them end-of-line
# rules on M2 in a dense block of cells left of the centre. Its cells are
# padded so that their pins are reached on M2 with room to spare.
ifeq ($(YDM_UNIT),sched_reduced)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
export TNS_END_PERCENT = 100

# Resets fan out unbuffered until placement, so the floorplan repair sees data
# pins only.
export PRE_FLOORPLAN_TCL = $(ydm_syn_dir)/data_pins_only.tcl
