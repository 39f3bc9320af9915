# layout of one unit by the stock flow (make pnr): the settings of config.mk with the layout
# settings below. make synth reads config.mk alone, so a change here leaves its netlists fresh.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
