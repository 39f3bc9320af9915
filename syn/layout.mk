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

ifeq ($(TKD_TOP),tkd_sch)
# sch_tim_replay and sch_recip_req (output delay 0.85) leave 333 ps and sch_cyc_job_valid (0.75) 555 ps,
# less than or close to the insertion delay of the tree plus a clock-to-output, so their flip-flops take
# the clock near the root after CTS (syn/port_clock.tcl)
export POST_CTS_TCL = $(TKD_ROOT)/syn/port_clock.tcl
export TKD_PORT_CLOCK_PORTS = sch_tim_replay* sch_recip_req sch_cyc_job_valid
export TKD_PORT_CLOCK_LATENCY = 100
# hold repair of the early flip-flops would otherwise spend the slack of the port paths
export SETUP_SLACK_MARGIN = 50
endif

ifeq ($(TKD_TOP),tkd_dma)
# repair beyond zero slack, because the repair steps see estimated parasitics and
# the extracted routing can take a few ps from any path
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN = 20
endif
