export PLATFORM          = asap7
export DESIGN_NAME       = ctdc_top
export DESIGN_NICKNAME  ?= ctdc_large

export CTDC_ROOT        ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES     = $(addprefix $(CTDC_ROOT)/,$(shell grep -v '^+' $(CTDC_ROOT)/rtl/ctdc.f))
export VERILOG_INCLUDE_DIRS = $(CTDC_ROOT)/rtl/include
export VERILOG_DEFINES   = -D CTDC_ASAP7
export VERILOG_TOP_PARAMS ?= NumCh 8 NumEng 2
export SDC_FILE          = $(CTDC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE   :=

export ADDITIONAL_LEFS   = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS   = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY   = fake.*

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2
