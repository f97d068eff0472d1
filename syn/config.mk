export PLATFORM = asap7
export DESIGN_NAME = nks_top

# one configuration for both builds, small unless NKS_BUILD names another
NKS_BUILD ?= small
export DESIGN_NICKNAME = nks_$(NKS_BUILD)

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# sources in file list order, without the macro models
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(filter-out rtl/models/%,$(filter %.sv,$(file < $(PROJECT_DIR)/rtl/nks_$(NKS_BUILD).f))))
export VERILOG_DEFINES = $(if $(filter small,$(NKS_BUILD)),-DNKS_BUILD_SMALL)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

# output buffer behind the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6

# the reset is timed once placement has buffered it
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/reset_timing.tcl

# timing per corner after the clock tree and after routing
export POST_CTS_TCL = $(PROJECT_DIR)/syn/timing_cts.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/timing_final.tcl
