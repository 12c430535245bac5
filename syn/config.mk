# OpenROAD flow set-up for the mem build on ASAP7
export PLATFORM    = asap7
export DESIGN_NAME = mq_decoder_mem

MQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
MQ_LIST := $(shell cat $(MQ_ROOT)/rtl/mq_mem.f)

# Sources
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(addprefix $(MQ_ROOT)/,$(filter-out +%,$(MQ_LIST))) \
                              $(MQ_ROOT)/syn/mq_ram_1r1w_macro.v \
                              $(MQ_ROOT)/syn/mq_ram_sp_macro.v
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(MQ_ROOT)/%,$(filter +incdir+%,$(MQ_LIST)))
export VERILOG_DEFINES      = -D MQ_MACROS
export SDC_FILE             = $(MQ_ROOT)/syn/constraint.sdc

# Synthesis. Both settings keep wide adders as parallel-prefix trees rather
# than ripple chains of full-adder cells.
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros that the RAM wrappers map to
MQ_MACRO_CELLS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_64x256 \
                 fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MQ_MACRO_CELLS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MQ_MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
