# layout of one unit by the stock flow (make pnr): the settings of config.mk with the layout
# settings below. make synth reads config.mk alone, so a change here leaves its netlists fresh.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# clock pin at the die edge nearest the root of the register tree
export PRE_IO_PLACEMENT_TCL = $(TKD_ROOT)/syn/clock_pin.tcl

# larger sink clusters take one level out of the register tree, which shortens the insertion
# delay that the flip-flops of the late handshake outputs start from
export CTS_CLUSTER_SIZE = 40
export CTS_CLUSTER_DIAMETER = 80

# outputs leave without a port buffer, which would only add a stage after the flip-flop of a
# late handshake output. Inputs keep theirs, where the hold repair puts its delay.
export BUFFER_PORTS_ARGS = -inputs

ifeq ($(TKD_TOP),tkd_reg)
# the lane reset copies to tkd_sch and tkd_dma have 0.15 of the period in this unit
export POST_CTS_TCL = $(TKD_ROOT)/syn/early_clock.tcl
export TKD_EARLY_CLOCK_PORTS = reg_sch_lane_reset* reg_dma_lane_reset*
endif
