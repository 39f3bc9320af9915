include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/common

COMMON_F := -F $(TKD_RTL)/common.f
MACRO_FLAGS := +define+TKD_ASAP7_MACROS -F $(TKD_MACROS_F)

# name:top module:testbench:parameters:ram build:extra sources under dv
TESTS := \
	ram_sp_array:tb_ram_top:ram:ONE_R_ONE_W=0:array:unit/common/tb_ram_top.sv,checkers/tkd_ram_sp_chk.sv \
	ram_sp_macro:tb_ram_top:ram:ONE_R_ONE_W=0:macro:unit/common/tb_ram_top.sv,checkers/tkd_ram_sp_chk.sv,checkers/tkd_ram_cover_chk.sv \
	ram_1r1w_array:tb_ram_top:ram:ONE_R_ONE_W=1:array:unit/common/tb_ram_top.sv,checkers/tkd_ram_1r1w_chk.sv \
	ram_1r1w_macro:tb_ram_top:ram:ONE_R_ONE_W=1:macro:unit/common/tb_ram_top.sv,checkers/tkd_ram_1r1w_chk.sv,checkers/tkd_ram_cover_chk.sv \
	fifo_4x16:tkd_fifo:fifo:WIDTH=16,DEPTH_LOG2=2:array:checkers/tkd_fifo_chk.sv,checkers/tkd_fifo_order_chk.sv,checkers/tkd_fifo_cover_chk.sv \
	fifo_32x70:tkd_fifo:fifo:WIDTH=70,DEPTH_LOG2=5:array:checkers/tkd_fifo_chk.sv,checkers/tkd_fifo_order_chk.sv,checkers/tkd_fifo_cover_chk.sv \
	rst_sync:tkd_rst_sync:rst_sync::array: \
	recip_24:tkd_recip:recip:IN_W=24,TAG_W=8:array: \
	recip_12:tkd_recip:recip:IN_W=12,TAG_W=3:array: \
	recip_share_3:tkd_recip_share:recip_share:PORTS=3,IN_W=24,TAG_W=8:array: \
	drr_8:tkd_drr:drr:LANES=8,COST_W=16,WEIGHT_W=4,BASE_W=24:array:checkers/tkd_drr_chk.sv \
	drr_5:tkd_drr:drr:LANES=5,COST_W=8,WEIGHT_W=3,BASE_W=10:array:checkers/tkd_drr_chk.sv

field = $(word $(2),$(subst :, ,$(subst ::,: - :,$(subst ::,: - :,$(1)))) -)
params = $(filter-out -,$(subst $(comma), ,$(call field,$(1),4)))
sources = $(addprefix $(TKD_ROOT)/dv/,$(filter-out -,$(subst $(comma), ,$(call field,$(1),6))))
comma := ,

define test_rule
$(BUILD)/$(call field,$(1),1)/Vdut: $(wildcard $(TKD_RTL)/common/*.v) $(call sources,$(1)) $(wildcard tb_*.h) tb_$(call field,$(1),3).cpp
	@mkdir -p $(BUILD)
	@rm -f $$@
	@echo "build $(call field,$(1),1)"
	@$(call tkd_verilate,$(BUILD)/$(call field,$(1),1),$(call field,$(1),2),\
		--prefix Vdut -o Vdut $(COMMON_F) $(if $(filter macro,$(call field,$(1),5)),$(MACRO_FLAGS)) \
		$(foreach param,$(call params,$(1)),-G$(param) -CFLAGS -D$(param)) \
		-CFLAGS -DTEST_NAME='\"$(call field,$(1),1)\"' -CFLAGS -DBUILD_KIND='\"$(call field,$(1),5)\"' \
		-CFLAGS -I$(CURDIR) $(call sources,$(1)) $(CURDIR)/tb_$(call field,$(1),3).cpp) \
		> $(BUILD)/$(call field,$(1),1).build.log 2>&1 \
		|| { cat $(BUILD)/$(call field,$(1),1).build.log; echo "FAIL $(call field,$(1),1)"; exit 1; }
endef

$(foreach test,$(TESTS),$(eval $(call test_rule,$(test))))

BINS := $(foreach test,$(TESTS),$(BUILD)/$(call field,$(test),1)/Vdut)

.PHONY: run build clean
build: $(BINS)

run:
	@mkdir -p $(BUILD)
	@status=0; $(MAKE) --no-print-directory -j 2 -k build || status=1; \
	for bin in $(BINS); do \
		if [ -x $$bin ]; then $$bin $(TKD_RUN_ARGS) || status=1; fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
