# Layout of one block of the reduced bf_bridge (make pnr)

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# make pnr sets DESIGN_NAME to the block, whose RTLIL it cuts from the
# elaborated bridge
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Whole block flattened, one block under 40,000 cells
export SYNTH_HIERARCHICAL = 0

# Floorplan, at the core utilization of syn/config.mk. The buffer readers
# have close to 3,000 port bits, which fit on the die edge only one track
# apart.
export PLACE_DENSITY   = 0.55
export CORE_MARGIN     = 2
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair at both corners. The hold margin covers the difference
# between the estimated and the extracted parasitics after routing.
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

# Port delays against the block's own clock tree, and the resizer's buffer
# limit, before the timing repair of CTS and global route
export PNR_MAX_BUFFER_PERCENT = 60
export PRE_CTS_TCL            = $(BRIDGE_HOME)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(BRIDGE_HOME)/syn/pnr/repair.tcl

# The transmit word of bf_mac_tx_core passes from input to output, and hold
# repair buffers every bit of it, more than 60 % of the block's instances
ifeq ($(DESIGN_NAME),bf_mac_tx_core)
export PNR_MAX_BUFFER_PERCENT = 100
endif

# The transmit word meets the 200 ps PCS hold at the fast corner only with
# more margin than the step to extracted parasitics leaves after repair
ifeq ($(DESIGN_NAME),bf_mac_tx)
export HOLD_SLACK_MARGIN = 40
endif

# The flop arrays of the transmit FIFO and the learning table of bf_fdb
# route their read muxes through few tracks, and at the common utilization
# detailed routing did not converge
ifneq ($(filter bf_mac_tx_fifo bf_fdb_learn,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.45
endif

# Hold repair delays wr_rst of the transmit FIFO for its reset flops, and with
# no setup margin it put those buffers on the trunk that also feeds wr_level
# and wr_ready. Their setup slack of 1.6 ps after global route became -19.5 ps
# with extracted parasitics, so repair keeps 50 ps of setup slack here.
ifeq ($(DESIGN_NAME),bf_mac_tx_fifo)
export SETUP_SLACK_MARGIN = 50
endif
