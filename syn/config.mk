export PLATFORM          = asap7

# BUILD AND UNIT
# UNIT names the module to build (ctdc_top or one unit), BUILD_SIZE picks the parameter set.
export UNIT             ?= ctdc_top
export BUILD_SIZE       ?= large
ifeq ($(BUILD_SIZE),large)
  param_NumCh            = NumCh 8
  param_NumEng           = NumEng 2
  trig_NumCh             = NumCh 4
  acq_params             = NumCh 4 NumTdc 8
else ifeq ($(BUILD_SIZE),small)
  param_NumCh            = NumCh 2
  param_NumEng           = NumEng 1
  trig_NumCh             = NumCh 2
  acq_params             = NumCh 2 NumTdc 2
else
  $(error BUILD_SIZE must be large or small, not '$(BUILD_SIZE)')
endif
units                    = ctdc_top ctdc_ingress ctdc_hist ctdc_cdf ctdc_lut ctdc_drift ctdc_merge ctdc_seq \
                           ctdc_trig_top ctdc_acq_top
ifeq ($(filter $(UNIT),$(units)),)
  $(error UNIT must be one of $(units), not '$(UNIT)')
endif

# The histogram and scan units take no parameters and the merge unit only NumCh.
param_names              = NumCh NumEng
ifneq ($(filter ctdc_hist ctdc_cdf,$(UNIT)),)
  param_names            =
endif
ifeq ($(UNIT),ctdc_merge)
  param_names            = NumCh
endif
ifeq ($(UNIT),ctdc_trig_top)
  param_names            =
  top_params             = $(trig_NumCh)
  # Yosys turns the 256 x 28 reciprocal table into a read-only memory and maps it to gates.
  # It holds constants, not state, so the RAM size limit does not apply to it.
  export SYNTH_MEMORY_MAX_BITS = 8192
endif
ifeq ($(UNIT),ctdc_acq_top)
  param_names            =
  top_params             = $(acq_params)
endif

export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)_$(BUILD_SIZE)
export VERILOG_TOP_PARAMS = $(foreach name,$(param_names),$(param_$(name))) $(top_params)

# SOURCES
export CTDC_ROOT        ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
file_list                = $(if $(filter ctdc_trig_top,$(UNIT)),rtl/ctdc_trig.f,$(if $(filter ctdc_acq_top,$(UNIT)),rtl/ctdc_acq.f,rtl/ctdc.f))
export VERILOG_FILES     = $(addprefix $(CTDC_ROOT)/,$(shell grep -v '^+' $(CTDC_ROOT)/$(file_list)))
export VERILOG_INCLUDE_DIRS = $(CTDC_ROOT)/rtl/include
export VERILOG_DEFINES   = -D CTDC_ASAP7
export SDC_FILE          = $(CTDC_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE   :=

# MACROS AND CORNERS
# The acquisition controller uses its own macro shapes and none of the TDC's SRAM.
ifeq ($(UNIT),ctdc_acq_top)
  ctdc_macros            = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
else
  ctdc_macros            = fakeram7_2048x39 fakeregfile_64x64
endif
export ADDITIONAL_LEFS   = $(foreach macro,$(ctdc_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(ctdc_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY   = fake.*

# FLOORPLAN AND PLACEMENT
# A unit with SRAM macros needs a core taller than the 167 um macro, so its utilization is low.
# The whole block's six SRAMs are most of its area.
ifeq ($(UNIT),ctdc_hist)
  export CORE_UTILIZATION ?= 15
else ifeq ($(UNIT),ctdc_top)
  export CORE_UTILIZATION ?= 25
else ifeq ($(UNIT),ctdc_lut)
  export CORE_UTILIZATION ?= 20
else ifeq ($(UNIT),ctdc_acq_top)
  # Nineteen macros take 35,500 um2 of the controller's 40,300; the cells need room at their pins.
  export CORE_UTILIZATION ?= 30
else
  export CORE_UTILIZATION ?= 45
endif
export PLACE_DENSITY    ?= 0.55
# The controller's sixteen SRAMs have their pins (525 on the larger) on one edge. With a 2 um halo the macro
# placer packed them side by side, and the buffers that repair put at their pins found no free
# site within reach, so the controller's macros keep channels of 20 um.
ifeq ($(UNIT),ctdc_acq_top)
  export MACRO_PLACE_HALO = 10 10
else
  export MACRO_PLACE_HALO = 2 2
endif

# TIMING REPAIR
# Repair works on estimated parasitics, so it overfixes a little to stay clean after extraction.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 15
