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
# Pins also go on M6 and M7, because the sequencer's 12,162 port bits need more
# places than the die edge has on M4 and M5 at this utilization.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
# The clock pin is held to the middle of the left edge. Left to the pin placer
# it went to a corner, which put half a die of wire in front of the clock tree
# root (110 ps to 130 ps at WC) and made every input fail hold.
export IO_CONSTRAINTS = $(PNR_SYN)/pnr_io.tcl

# TIMING REPAIR
# Timing is repaired after global routing, not right after the clock tree is
# built. Until the clock nets are routed the flow prices them at 51 ohm/um,
# while they are routed on M4 to M7 at 12 to 20 ohm/um, so the earlier repair
# sees about twice the real insertion delay and runs out of hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export PRE_GLOBAL_ROUTE_TCL = $(PNR_SYN)/pnr_repair.tcl

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(PNR_SYN)/pnr_report.tcl
