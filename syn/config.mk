export PLATFORM = asap7

# one configuration for every build, the detector's small build unless NKS_BUILD names another
# (small, large, qrd-small, qrd-large, dmrs-small or dmrs-large)
NKS_BUILD ?= small
NKS_DESIGN ?= $(if $(filter qrd-%,$(NKS_BUILD)),nks_qrd_top,$(if $(filter dmrs-%,$(NKS_BUILD)),nks_dmrs_top,nks_top))
NKS_FILE_LIST ?= rtl/$(subst -,_,nks_$(NKS_BUILD)).f
export DESIGN_NAME = $(NKS_DESIGN)
export DESIGN_NICKNAME = nks_$(NKS_BUILD)

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NKS_SOURCES := $(file < $(PROJECT_DIR)/$(NKS_FILE_LIST))

# sources in file list order, without the macro models
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(filter-out rtl/models/%,$(filter %.sv,$(NKS_SOURCES))))
export VERILOG_DEFINES = $(if $(filter +define+NKS_BUILD_SMALL,$(NKS_SOURCES)),-DNKS_BUILD_SMALL)
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

# macros that the RAM wrapper maps
# The small builds of the engine and the estimator keep their arrays in flip-flops, so they have none.
NKS_MACROS ?= $(if $(filter qrd-small dmrs-small,$(NKS_BUILD)),,fakeregfile_64x64)
export ADDITIONAL_LEFS = $(foreach macro,$(NKS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NKS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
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
