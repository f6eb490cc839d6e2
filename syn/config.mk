# Anoa-IFU layout settings for asap7

# Design or unit to lay out
UNIT ?= af_ifu

export DESIGN_NAME     = $(UNIT)
export PLATFORM        = asap7

# Design sources
export VERILOG_FILES        = $(addprefix $(DESIGN_DIR)/../,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(DESIGN_DIR)/../rtl/af_ifu.f))
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl/include
export VERILOG_DEFINES      = -D AF_ASAP7_MACROS
export SDC_FILE             = $(DESIGN_DIR)/constraints.sdc

# RAM macros of the instruction cache, the micro-op cache and the main
# prediction tables
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# Let the final GDS merge leave the macros empty
# The PDK's RAMs are abstracts with a LEF and a timing model but no layout.
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macro libraries have one corner, so both corners read the same ones.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# Place the micro-op cache RAMs by hand
# The macro placer leaves pin edges of these RAMs facing each other across
# narrow gaps that the router cannot clear, so they stand in columns with a
# channel of cells in front of every pin edge.
ifeq ($(UNIT),af_uop_cache)
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/uc_macro_place.tcl
endif

# Keep 2 um clear around every macro
# Without the halo, standard cells are placed against the macro pins and the
# router cannot reach them.
export MACRO_PLACE_HALO = 2 2

# Time the reset from the clock tree on
export PRE_CTS_TCL = $(DESIGN_DIR)/time_reset.tcl

# Report timing at each corner after the final report
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corner_report.tcl
