export PLATFORM               = asap7
export DESIGN_NAME            = gyb_l2_top
export DESIGN_NICKNAME        = gybe_l2

export GYB_ROOT              ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES          = $(addprefix $(GYB_ROOT)/,$(shell grep -v '^\s*\#' $(GYB_ROOT)/rtl/gyb_l2.f))
export SDC_FILE               = $(GYB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
export SYNTH_HIERARCHICAL     = 1

export ADDITIONAL_LEFS        = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                                $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS        = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                                $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*
export CORE_UTILIZATION       = 50
export PLACE_DENSITY          = 0.6

# The maintenance engine's port count (about 3,600 pins) needs a longer die edge than its cell
# area gives at 50%
ifeq ($(DESIGN_NAME),gyb_maint)
export CORE_UTILIZATION       = 35
endif

# The AXI master has about 1,700 pins for about 4,000 cells
ifeq ($(DESIGN_NAME),gyb_axi_master)
export CORE_UTILIZATION       = 35
endif
