export PLATFORM          = asap7

# BUILD AND UNIT
# UNIT names the module to build (ctdc_top or one unit), BUILD_SIZE picks the parameter set.
export UNIT             ?= ctdc_top
export BUILD_SIZE       ?= large
ifeq ($(BUILD_SIZE),large)
  param_NumCh            = NumCh 8
  param_NumEng           = NumEng 2
  trig_NumCh             = NumCh 4
  acq_NumCh              = NumCh 4
  acq_NumTdc             = NumTdc 8
  dec_NumCh              = NumCh 4
  dec_NumTdc             = NumTdc 8
else ifeq ($(BUILD_SIZE),small)
  param_NumCh            = NumCh 2
  param_NumEng           = NumEng 1
  trig_NumCh             = NumCh 2
  acq_NumCh              = NumCh 2
  acq_NumTdc             = NumTdc 2
  dec_NumCh              = NumCh 2
  dec_NumTdc             = NumTdc 2
else
  $(error BUILD_SIZE must be large or small, not '$(BUILD_SIZE)')
endif
acq_params               = $(acq_NumCh) $(acq_NumTdc)
acq_units                = ctdc_acq_trig ctdc_acq_delay ctdc_acq_write ctdc_acq_seg ctdc_acq_mem \
                           ctdc_acq_read ctdc_acq_regs
units                    = ctdc_top ctdc_ingress ctdc_hist ctdc_cdf ctdc_lut ctdc_drift ctdc_merge ctdc_seq \
                           ctdc_trig_top ctdc_acq_top $(acq_units) ctdc_dec_top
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
# The controller and each of its units take the build parameters that they have.
ifneq ($(filter $(UNIT),ctdc_acq_top $(acq_units)),)
  param_names            =
  top_params             = $(acq_params)
endif
ifneq ($(filter $(UNIT),ctdc_acq_delay ctdc_acq_write ctdc_acq_mem ctdc_acq_read),)
  top_params             = $(acq_NumCh)
endif
ifeq ($(UNIT),ctdc_acq_trig)
  top_params             = $(acq_NumTdc)
endif
ifeq ($(UNIT),ctdc_acq_seg)
  top_params             =
endif
ifeq ($(UNIT),ctdc_dec_top)
  param_names            =
  top_params             = $(dec_NumCh) $(dec_NumTdc)
endif

export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)_$(BUILD_SIZE)
export VERILOG_TOP_PARAMS = $(foreach name,$(param_names),$(param_$(name))) $(top_params)

# SOURCES
export CTDC_ROOT        ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
file_list                = $(if $(filter ctdc_trig_top,$(UNIT)),rtl/ctdc_trig.f,$(if $(filter ctdc_acq_top $(acq_units),$(UNIT)),rtl/ctdc_acq.f,$(if $(filter ctdc_dec_top,$(UNIT)),rtl/ctdc_dec.f,rtl/ctdc.f)))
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
ifneq ($(filter $(UNIT),ctdc_acq_top $(acq_units)),)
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
# The small controller and its two memory units have their macros placed by
# syn/ctdc_acq_macros.tcl in columns whose pin edges face the cells, in a die sized around the
# columns so that the detailed router's grid stays small. The outer columns wall off the sides,
# so the pins go on the top and bottom edges.
ctdc_acq_die_ctdc_acq_top   = 224.64 174.96
ctdc_acq_die_ctdc_acq_mem   = 143.64 174.96
ctdc_acq_die_ctdc_acq_delay = 122.04 101.52
ctdc_acq_die                = $(ctdc_acq_die_$(UNIT))
ifneq ($(and $(filter small,$(BUILD_SIZE)),$(ctdc_acq_die)),)
  export DIE_AREA        = 0 0 $(ctdc_acq_die)
  # Core 2.16 um inside the die on every side
  export CORE_AREA      := 2.16 2.16 $(foreach size,$(ctdc_acq_die),$(shell python3 -c 'print(f"{$(size) - 2.16:.2f}")'))
  export MACRO_PLACEMENT_TCL = $(CTDC_ROOT)/syn/ctdc_acq_macros.tcl
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
else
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
# Routing has taken up to 20 ps of hold slack from paths into the register files.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 25

# Every port is timed for hold from a clock-to-Q of 35 ps, so most inputs need hold buffers.
export PRE_CTS_TCL       = $(CTDC_ROOT)/syn/ctdc_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(CTDC_ROOT)/syn/ctdc_hold_buffers.tcl
