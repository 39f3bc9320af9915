include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/fft

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common

# name:top:log2n:in_w:out_w:shift_mask:two_per_cycle
CONFIGS := \
	fft_sdf_l12_psd:tkd_fft_sdf:12:16:24:3840:0 \
	fft_sdf_l4:tkd_fft_sdf:4:16:20:0:0 \
	fft_sdf_l5:tkd_fft_sdf:5:12:15:5:0 \
	fft_sdf_l3:tkd_fft_sdf:3:16:18:2:0 \
	fft_sdf_l2:tkd_fft_sdf:2:16:18:0:0 \
	fft_sdf2_l13:tkd_fft_sdf2:13:16:24:7936:1 \
	fft_sdf2_l4:tkd_fft_sdf2:4:16:19:8:1 \
	fft_sdf2_l5:tkd_fft_sdf2:5:14:17:5:1 \
	fft_sdf2_l3:tkd_fft_sdf2:3:10:13:0:1

field = $(word $(2),$(subst :, ,$(1)))

# the bound checkers in dv/checkers join the build where they exist
define fft_rule
$(BUILD)/$(call field,$(1),1)/Vdut: $(wildcard $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh $(TKD_CHECKERS)/*.sv) $(wildcard *.sv) tb_fft.cpp $(MODEL)/tkd_fft_model.cpp $(MODEL)/tkd_fft_model.h
	@mkdir -p $(BUILD)
	@rm -f $$@
	@$(call tkd_verilate,$(BUILD)/$(call field,$(1),1),$(call field,$(1),2),\
		--prefix Vdut -o Vdut -F $(TKD_RTL)/common.f -F $(TKD_RTL)/fft.f \
		$(wildcard $(TKD_CHECKERS)/tkd_fft_frame_chk.sv $(TKD_CHECKERS)/tkd_fft_sdf_chk.sv $(TKD_CHECKERS)/tkd_ram_1r1w_chk.sv $(TKD_CHECKERS)/tkd_fft_cover_chk.sv) \
		$(if $(filter 1,$(call field,$(1),7)),$(wildcard $(TKD_CHECKERS)/tkd_fft_sdf2_chk.sv)) \
		-GLOG2N=$(call field,$(1),3) -GIN_W=$(call field,$(1),4) -GOUT_W=$(call field,$(1),5) \
		-GTW_W=16 -GSHIFT_MASK=$(call field,$(1),6) \
		-CFLAGS -DLOG2N=$(call field,$(1),3) -CFLAGS -DIN_W=$(call field,$(1),4) \
		-CFLAGS -DOUT_W=$(call field,$(1),5) -CFLAGS -DSHIFT_MASK=$(call field,$(1),6) \
		-CFLAGS -DTWO_PER_CYCLE=$(call field,$(1),7) -CFLAGS -DVDUT=Vdut -CFLAGS -DVDUT_HEADER='\"Vdut.h\"' \
		-CFLAGS -DTEST_PREFIX='\"$(call field,$(1),1)\"' \
		-CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) \
		$(CURDIR)/tb_fft_out_chk.sv $(CURDIR)/tb_fft_bind_sdf.sv \
		$(if $(filter 1,$(call field,$(1),7)),$(CURDIR)/tb_fft_bind_sdf2.sv) \
		$(CURDIR)/tb_fft.cpp $(MODEL)/tkd_fft_model.cpp) > $(BUILD)/$(call field,$(1),1).build.log 2>&1 \
		|| (tail -30 $(BUILD)/$(call field,$(1),1).build.log; echo "build of $(call field,$(1),1) failed"; exit 1)
endef

$(foreach config,$(CONFIGS),$(eval $(call fft_rule,$(config))))

BINS := $(foreach config,$(CONFIGS),$(BUILD)/$(call field,$(config),1)/Vdut)

.PHONY: run build
build: $(BINS)

# a configuration that does not build fails every one of its tests
run:
	@mkdir -p $(BUILD)
	@status=0; $(MAKE) --no-print-directory -k build || status=1; \
	for config in $(foreach config,$(CONFIGS),$(call field,$(config),1)); do \
		bin=$(BUILD)/$$config/Vdut; \
		if [ -x $$bin ]; then $$bin $(TKD_RUN_ARGS) || status=1; \
		else for test in random dft impulse tone full_scale resync reset; do echo "FAIL $${config}_$$test"; done; status=1; fi; \
	done; exit $$status
