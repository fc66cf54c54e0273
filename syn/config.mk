# Layout of one unit of dsn_fec on ASAP7, from a gate netlist given as SYNTH_NETLIST_FILES

export PLATFORM         = asap7
export DESIGN_NAME     ?= dsn_bch_decoder
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# Window memory, client FIFO and lane FIFO macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, both timed and repaired. CORNER picks the libraries of
# the steps that take one corner. The macros have one Liberty view, which both
# corners share.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The arrival unit has 17,595 port bits, which need a die edge of about 420 um for
# their pins, so it is placed at half the usual utilization.
ifeq ($(DESIGN_NAME),dsn_sc_arrival)
export CORE_UTILIZATION = 20
endif

# The scheduler has 26,922 port bits and is placed at 15% for the same reason.
ifeq ($(DESIGN_NAME),dsn_window_scheduler)
export CORE_UTILIZATION = 15
endif

# The store and the scheduler are laid out at the formal size, where they have 1,109
# and 1,398 port bits, so their wrappers take the usual utilization.

# The window memory's 31 macros have their pins on one edge (525 on each wide one).
# With the usual halo, which the macro placer keeps only on the pin side, they were
# packed about 3 um apart with pins facing the next macro's back, and global routing
# did not converge. They get a full 10 um halo on every side, in a die at 25%
# utilization with the cells spread at a lower density.
ifeq ($(DESIGN_NAME),dsn_window_memory)
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.45
export MACRO_PLACE_HALO = 10 10
export RTLMP_ARGS       = -halo_width 10 -halo_height 10 -use_full_halo -target_util 0.45
endif

# Hold repair past the buffer limit of the flow's own repair
export POST_CTS_TCL = $(DESIGN_DIR)/post_cts.tcl
