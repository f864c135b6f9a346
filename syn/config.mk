export PLATFORM = asap7
export DESIGN_NAME ?= umt_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(UMT_BUILD)

# a unit placed as a macro is known by its abstract alone, because from its source slang
# would give the black box the module's parameters, which the timing model does not have
export VERILOG_FILES = $(filter-out $(foreach a,$(UMT_ABSTRACTS),%/$(notdir $(a)).sv),$(UMT_VERILOG_FILES))
export VERILOG_INCLUDE_DIRS = $(UMT_ROOT)/rtl
export VERILOG_DEFINES = $(UMT_DEFINES)
export VERILOG_TOP_PARAMS = $(UMT_TOP_PARAMS)
export SDC_FILE = $(UMT_ROOT)/syn/constraint.sdc
# depth of a layout run in the block's hierarchy, which sets the arrival of rst_ni
export UMT_RESET_LEVEL

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# the list decoder arrays unroll past slang's default limit of 4,000 iterations
export SYNTH_SLANG_ARGS = --unroll-limit 1000000
export ADDER_MAP_FILE :=

# ram wrapper macros
UMT_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeram_512x8 \
  fakeram_256x64 fakeram_256x128 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
UMT_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
UMT_RAM_LIBS = $(foreach m,$(UMT_MACROS),$(UMT_PLATFORM_DIR)/lib/NLDM/$(m).lib)

# units of a parent laid out as hard macros, each named by the stem of its abstract in the
# results of its own run
export ADDITIONAL_LEFS = $(foreach m,$(UMT_MACROS),$(UMT_PLATFORM_DIR)/lef/$(m).lef) \
  $(addsuffix .lef,$(UMT_ABSTRACTS))
export ADDITIONAL_LIBS = $(UMT_RAM_LIBS) $(addsuffix _WC.lib,$(UMT_ABSTRACTS))
export ADDITIONAL_GDS = $(foreach a,$(UMT_ABSTRACTS),$(dir $(a))6_final.gds)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(UMT_RAM_LIBS) $(addsuffix _WC.lib,$(UMT_ABSTRACTS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(UMT_RAM_LIBS) $(addsuffix _BC.lib,$(UMT_ABSTRACTS))

# the kept hierarchy gives the cells of every unit in the statistics report
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

# layout of a parent alone: its units are black boxes, cut out after reading, and their
# pins become ports of the parent
ifneq ($(strip $(UMT_BLACKBOXES)),)
export SYNTH_BLACKBOXES = $(UMT_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(UMT_ROOT)/syn/pnr_glue.tcl
endif
