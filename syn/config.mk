export PLATFORM    = asap7
export DESIGN_NAME ?= bgm_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(BGM_ROOT)/,$(shell cat $(BGM_ROOT)/rtl/bgm_top.f))
export VERILOG_DEFINES = -D SYNTHESIS -D BGM_ASAP7
export SDC_FILE = $(BGM_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL ?= 1

export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef)
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib)
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
