# layout of one unit by the stock flow (make pnr): the settings of config.mk with the layout
# settings below. make synth reads config.mk alone, so a change here leaves its netlists fresh.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

ifeq ($(TKD_TOP),tkd_dma)
# repair beyond zero slack, because the repair steps see estimated parasitics and
# the extracted routing can take a few ps from any path
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN = 20
endif
