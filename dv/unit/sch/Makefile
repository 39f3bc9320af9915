include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/sch

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := sch_model sch_lifecycle sch_admission_limit sch_admission_repack sch_retry_weight_share sch_drr_wait sch_retry_backoff \
	sch_stale_result sch_lane_reset_close sch_global_reset sch_auto_claim sch_claim_near sch_retry_period_bits \
	sch_anchor sch_budget_abort sch_retry_reject sch_max_burst sch_max_burst_zero sch_handover sch_retry_share_dcode sch_reclass \
	sch_drain_epoch sch_commit_lock sch_admission_buddy sch_axi_error sch_cum_abort sch_overflow_refused \
	sch_overflow_count sch_overflow_class sch_drain_expire sch_halt_expire sch_ring_expire sch_rate_confirm sch_rate_mismatch sch_rate_certain \
	sch_fixed_floor_late sch_fixed_floor_psd_off sch_merged_carriers sch_confirm_threshold sch_confirm_latch sch_auto_gain sch_retune_run sch_retune_reclass \
	sch_retune_decide sch_retune_acquire sch_cancel_grant sch_ana_restart_cycle sch_overflow_read_boundary sch_overflow_retune \
	sch_retune_axi_error sch_drain_expire_token sch_drain_expire_two_owed sch_retune_anchor sch_error_capture \
	sch_error_admit sch_error_backoff sch_refuse_again sch_drain_restart sch_commit_capture_done \
	sch_error_before_capture sch_retune_anchor_error sch_error_analyse sch_error_refused sch_error_fail_end sch_reclass_max_lead sch_error_ended_epoch sch_error_confirm_end
SOURCES := tb_sch.cpp tb_sch_bench.cpp tb_sch_rate.cpp tb_sch_lane.cpp tb_sch_wait.cpp tb_sch_stop.cpp
# the bit-true tkd_cyc model and the capture generation of the tkd_cyc bench give the rate pairs
CYC_TB := $(TKD_ROOT)/dv/unit/cyc
MODEL_SOURCES := $(MODEL)/tkd_sch_model.cpp $(MODEL)/tkd_cyc_model.cpp $(MODEL)/tkd_cum_model.cpp \
	$(MODEL)/tkd_fft_model.cpp
CHECKERS := $(TKD_CHECKERS)/tkd_sch_chk.sv $(TKD_CHECKERS)/tkd_sch_cover_chk.sv

$(BUILD)/Vtkd_sch: $(wildcard $(TKD_RTL)/sch/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_sch.f $(CHECKERS) $(wildcard *.h) $(SOURCES) $(MODEL_SOURCES) \
		$(MODEL)/tkd_sch_model.h $(MODEL)/tkd_cyc_model.h $(CYC_TB)/tb_cyc_channel.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_sch,-Wno-fatal -F $(TKD_RTL)/tkd_sch.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) -CFLAGS -I$(CYC_TB) \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL_SOURCES)) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build level
build: $(BUILD)/Vtkd_sch

# the confirm level of the rate confirmation on selection and held-out pairs, 8,300 pairs of the bit-true tkd_cyc
# model on two threads, which takes tens of minutes
level: build
	@mkdir -p $(BUILD)
	@$(BUILD)/Vtkd_sch $(TKD_RUN_ARGS) +test=sch_confirm_level +threads=2 | tee $(BUILD)/sch_confirm_level.log
	@grep -q '^PASS sch_confirm_level$$' $(BUILD)/sch_confirm_level.log

# every test runs in its own process, so one crash fails only that test
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			timeout 600 $(BUILD)/Vtkd_sch $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -ne 0 ]; then status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
