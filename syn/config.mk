# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================
# synth.sh and pnr.sh set SYN_TOP, SYN_NAME, SYN_FILES, SYN_SETS and SYN_ROOT.
# pnr.sh also sets SYN_PNR=1, for a reduced unit SYN_PARAMS or SYN_DEFINES,
# and for a unit with hard blocks SYN_BLOCKS and SYN_ABSTRACTS. A block's own
# config.mk sets SYN_BLOCK, can set its own CORE_UTILIZATION, and includes
# this file.

export PLATFORM         = asap7
export DESIGN_NAME      = $(if $(SYN_BLOCK),$(SYN_BLOCK),$(SYN_TOP))
export DESIGN_NICKNAME  = $(SYN_NAME)$(if $(SYN_BLOCK),_$(SYN_BLOCK))

# Sources
export VERILOG_FILES        = $(SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl/include
export VERILOG_DEFINES      = -D BLR_SETS=$(SYN_SETS) -D BLR_NO_SVA $(foreach d,$(SYN_DEFINES),-D $(d))
export SDC_FILE             = $(SYN_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
export VERILOG_TOP_PARAMS      = $(SYN_PARAMS)
export ABC_CLOCK_PERIOD_IN_PS  = 2604
export ADDER_MAP_FILE          =

# The hazard CAM's line array is searched every cycle, so it stays in flops,
# and Yosys reports it as a 5,376-bit memory. Every array is listed in the log.
export SYNTH_MEMORY_MAX_BITS   = 8192

# RAM macros behind the wrappers
MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
         fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
         fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(MACRO_LIBS)

# Hard blocks of a unit
# The unit's synthesis keeps each block as a black box, and its layout adds
# the blocks' abstracts (LEF, GDS and a timing model per corner). They are
# added here rather than through the flow's BLOCKS, which also gives the
# block's library to synthesis, where the liberty cell has none of the
# parameters that Yosys writes on the black-box instance and hierarchy stops.
# The blocks are placed on a grid by pnr_blocks.tcl and powered by the M7
# stripes of pnr_pdn.tcl. A block has no blocks of its own.
ifeq ($(SYN_BLOCK),)
export SYNTH_BLACKBOXES = $(SYN_BLOCKS)
ifeq ($(SYN_ABSTRACTS),1)
BLOCK_VIEWS = $(foreach b,$(SYN_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(b)/base/$(b))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(BLOCK_VIEWS))
export ADDITIONAL_GDS  += $(foreach v,$(BLOCK_VIEWS),$(dir $(v))6_final.gds)
export PNR_HARD_BLOCKS      = $(SYN_BLOCKS)
export MACRO_PLACEMENT_TCL  = $(SYN_ROOT)/syn/pnr_blocks.tcl
export PDN_TCL              = $(SYN_ROOT)/syn/pnr_pdn.tcl
endif
else
# A block routes no higher than M6, where its grid has its power pins. A wire
# on M7 would make its abstract block M7 over the whole die, so the unit's M7
# stripes would be cut over the block and never reach its pins (PDN-0233).
export MAX_ROUTING_LAYER = M6
endif

# Slow corner for timing, fast corner for hold
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _WC.lib,$(BLOCK_VIEWS))
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(MACRO_LIBS) $(addsuffix _BC.lib,$(BLOCK_VIEWS))

# Layout settings, unused by the synthesis step
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The macro placer packs the data buffer's 38 register files with channels of
# twice the halo. The platform cuts rows 2 um around a macro, so a 4 um channel
# has no rows, and the write-mask tie cells at a register file's pins inside a
# wall of macros end further from a row than detailed placement searches. A
# 3 um halo leaves rows 2 um wide in every channel.
ifeq ($(DESIGN_NAME),blr_dbuf)
export MACRO_PLACE_HALO = 3 3
endif

# A unit is laid out flat. The utilization leaves room for the hold buffers of
# the fast corner and for the reset and clock-gate trees.
ifeq ($(SYN_PNR),1)
export SYNTH_HIERARCHICAL     = 0
export CORE_UTILIZATION      ?= 40
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT        = 100
export SKIP_LAST_GASP         = 1
export PRE_GLOBAL_ROUTE_TCL   = $(SYN_ROOT)/syn/pnr_grt.tcl
endif
