# The driver sets PNR_DESIGN, PNR_CELL, PNR_FILES, PNR_PARAMS, PNR_MACROS,
# PNR_BLACKBOXES, PNR_BLOCKS, PNR_BLOCK_DIR, PNR_CELL_TYPES and PNR_SYN
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_DESIGN)
export DESIGN_NICKNAME = $(PNR_CELL)
export VERILOG_FILES = $(PNR_FILES)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE = $(PNR_SYN)/pnr.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The platform's adder map is left out, as in the project's own synthesis,
# so adders map through the Kogge-Stone carry chains.
export ADDER_MAP_FILE =

# UNITS BELOW
# Every other unit stays a black box, and those the design instantiates are
# blocks with the timing models of make synth and the driver's LEF views. A
# unit used with several parameter sets gets the cell type of each set. The
# models are left out of the synthesis libraries, because the frontend's black
# boxes carry parameters that a model's cell does not have, and the driver's
# script reads them once the parameters are gone.
export SYNTH_BLACKBOXES = $(PNR_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(PNR_CELL_TYPES)
BLOCK_LEFS = $(foreach block,$(PNR_BLOCKS),$(PNR_BLOCK_DIR)/$(block).lef)
BLOCK_LIBS = $(foreach block,$(PNR_BLOCKS),$(PNR_BLOCK_DIR)/$(block).lib)

# MACROS
# Every macro with a model in the RAM wrapper is listed, and the ones a unit
# does not instantiate are not placed.
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(BLOCK_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
# Blocks have no layout of their own in the stream
empty :=
export GDS_ALLOW_EMPTY = $(subst $(empty) ,|,fake.* $(PNR_BLOCKS))

# CORNERS
export CORNER = WC
export CORNERS = WC BC
# Blocks have their slow corner models at both corners, the only ones make synth writes
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
# Pins go one track apart instead of two, because the units have thousands of
# port bits and would otherwise set the die size (rh_irq_ctrl has 2,248).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(PNR_SYN)/pnr_report.tcl
