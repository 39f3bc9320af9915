# layout of one unit by the stock flow (make pnr): the settings of config.mk with the layout
# settings below. make synth reads config.mk alone, so a change here leaves its netlists fresh.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

ifeq ($(TKD_TOP),tkd_reg)
# the lane reset copies to tkd_sch and tkd_dma have 0.15 of the period in this unit
export POST_CTS_TCL = $(TKD_ROOT)/syn/early_clock.tcl
export TKD_EARLY_CLOCK_PORTS = reg_sch_lane_reset* reg_dma_lane_reset*
endif
