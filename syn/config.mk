# Layout of one unit under the ASAP7 flow

export PLATFORM = asap7
export DESIGN_NAME ?= lgz_csr
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SDC_FILE := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))lgz_fec.sdc

# Slow and fast corners, each with the RAM macros
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and macro spacing
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.20
# Spread the encoder's input stage over a core four times the usual size,
# alone and inside the whole encoder, because the XOR cells of its CRC word
# share drew more current through the M1 and M2 rails between two M5 straps
# than the IR drop limit allows. The placer cannot spread cells thinner than
# the utilization, so the utilization is lowered with the density. The drop
# of the input stage comes down by two thirds but stays above the limit
# (timing document, Power grid).
ifneq ($(filter $(DESIGN_NAME),lgz_enc_in lgz_enc),)
export CORE_UTILIZATION = 10
export PLACE_DENSITY_LB_ADDON = 0.0
endif
# Give lgz_dma a larger core. With the reset timed, its hold buffers filled
# most of the rows between its 134 macros at 40%, and detailed routing left
# 1,743 violations near the core's edges (timing document, Large units).
ifneq ($(filter $(DESIGN_NAME),lgz_dma),)
export CORE_UTILIZATION = 30
endif
# Keep 10 um around each RAM macro to give the router room at the edge
# where the macro's M4 pins crowd
export MACRO_PLACE_HALO = 10 10
export TNS_END_PERCENT = 100

# Repair hold with room to spare, because detailed routing moves the fast
# corner's hold slack by a few picoseconds after the last repair
export HOLD_SLACK_MARGIN = 20
# Give lgz_sfq twice that, because detailed routing took more than 20 ps
# of hold slack at its descriptor store's write pins
ifneq ($(filter $(DESIGN_NAME),lgz_sfq),)
export HOLD_SLACK_MARGIN = 40
endif
# Give the whole lgz_qpp 100 ps. After global routing the wire estimate to
# a write data pin of its extrinsic store was 73 ps slower than the routed
# wire, so a repair with 40 ps left -11 ps of hold there.
ifneq ($(filter $(DESIGN_NAME),lgz_qpp),)
export HOLD_SLACK_MARGIN = 100
endif

# Free the clock-gate cells that the netlist uses, and keep the platform's
# other barred cells. The platform's configuration is read after this file
# and sets the list, so the setting overrides it. The clock gates of the DC
# kind stay barred, because the router closed a ring of M1 on the clock pin
# of 1,024 of them when repair sized gates up to that kind.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICGx*DC_*

# Repair hold again after the clock tree
export POST_CTS_TCL = $(dir $(SDC_FILE))pnr_hold.tcl

# Put the macros' edge pins onto the routing tracks
export POST_MACRO_PLACE_TCL = $(dir $(SDC_FILE))pnr_macro_tracks.tcl

# Build the power grid with a ring around the core, outside the core, so
# that the die keeps 3 um beside the core for it
export PDN_TCL = $(dir $(SDC_FILE))pnr_pdn.tcl
export CORE_MARGIN = 3

# Keep the horizontal straps off the macros
export PRE_PDN_TCL = $(dir $(SDC_FILE))pnr_strap_block.tcl
export POST_PDN_TCL = $(dir $(SDC_FILE))pnr_strap_release.tcl

# Keep vias off the gap between each macro's pin edge and its obstruction
export PRE_GLOBAL_ROUTE_TCL = $(dir $(SDC_FILE))pnr_pin_edge.tcl
