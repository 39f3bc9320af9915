include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/car

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := car_lock_bpsk car_lock_qpsk car_lock_8psk car_lock_16apsk car_lock_32apsk car_lock_16qam car_lock_64qam \
	car_apsk_offset car_apsk_start_phase car_apsk_start_centroid car_apsk_step_request car_apsk_steady_request car_block_cut car_frequency_10db car_frequency_20db car_frequency_centroid_10db car_frequency_centroid_20db car_lock_centroid car_start_phase_long car_start_phase_far car_cma_to_dd car_hold car_noise_gain car_back_to_back car_epoch_change car_epoch_back_to_back car_reset_mid_traffic \
	car_commit_boundary car_settings_scrambled car_flag_corners car_random
SOURCES := tb_car.cpp tb_car_bench.cpp
TIM_TB := $(TKD_ROOT)/dv/unit/tim
CHECKERS := $(wildcard $(TKD_CHECKERS)/tkd_car_chk.sv $(TKD_CHECKERS)/tkd_car_cover_chk.sv)

$(BUILD)/Vtkd_car: $(wildcard $(TKD_RTL)/car/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_car.f $(CHECKERS) $(wildcard *.h) $(SOURCES) \
		$(MODEL)/tkd_car_model.cpp $(MODEL)/tkd_car_model.h \
		$(MODEL)/tkd_tim_model.cpp $(MODEL)/tkd_tim_model.h $(TIM_TB)/tb_channel.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_car,-Wno-fatal -F $(TKD_RTL)/tkd_car.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) -CFLAGS -I$(TIM_TB) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_car_model.cpp $(MODEL)/tkd_tim_model.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtkd_car

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 300 $(BUILD)/Vtkd_car $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -eq 0 ]; then grep -E '^  .*(mer|estimate)' $(BUILD)/$$test.log || true; \
			else status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
