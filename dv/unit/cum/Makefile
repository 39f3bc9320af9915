include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/cum

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := cum_bitexact cum_moments_exact cum_noise_path cum_features_exact cum_tree_banks cum_short_block \
	cum_abort cum_stale_epoch cum_stale_block_token cum_lane_isolation cum_block_shift cum_classify cum_split_margin cum_split_margin_ncode3 cum_split_band_edges cum_classify_cyc_offset cum_class_margin cum_classify_low_level cum_noise_step_reclass \
	cum_acq_no_hint
SOURCES := tb_cum.cpp
# acquisition blocks come from the bit-true tkd_tim and tkd_car models
ACQ_MODELS := $(addprefix $(MODEL)/,tkd_tim_model.cpp tkd_car_model.cpp tkd_sch_model.cpp)
CHECKERS := $(wildcard $(TKD_CHECKERS)/tkd_cum_chk.sv $(TKD_CHECKERS)/tkd_cum_cover_chk.sv) $(CURDIR)/tb_cum_top.sv

$(BUILD)/Vtb_cum_top: $(wildcard $(TKD_RTL)/cum/*.v $(TKD_RTL)/common/*.v $(TKD_RTL)/include/*.vh) \
		$(TKD_RTL)/tkd_cum.f $(CHECKERS) $(wildcard *.h) $(SOURCES) \
		$(MODEL)/tkd_cum_model.cpp $(MODEL)/tkd_cum_model.h $(ACQ_MODELS) $(TKD_ROOT)/dv/unit/tim/tb_channel.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tb_cum_top,-Wno-fatal -F $(TKD_RTL)/tkd_cum.f $(CHECKERS) \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(CURDIR) \
		-CFLAGS -I$(TKD_ROOT)/dv/unit/tim \
		$(addprefix $(CURDIR)/,$(SOURCES)) $(MODEL)/tkd_cum_model.cpp $(ACQ_MODELS)) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build split
build: $(BUILD)/Vtb_cum_top

# separation of 16QAM and 64QAM on each candidate feature and every feature of every class, from the model
# alone. The default seeds are those of cum_classify, and SPLIT_ARGS="+burst_seed=7331 +acq_seed=5001" draws
# the selection set of the tkd_cum page. +residual=1.2e-2 draws the acquisition blocks with the centroid
# error of tkd_cyc in place of the line error.
SPLIT_ARGS ?=
$(BUILD)/cum_split: cum_split.cpp $(wildcard *.h) $(MODEL)/tkd_cum_model.cpp $(MODEL)/tkd_cum_model.h $(ACQ_MODELS)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -pthread -I$(MODEL) -I$(CURDIR) -I$(TKD_ROOT)/dv/unit/tim -o $@ \
		cum_split.cpp $(MODEL)/tkd_cum_model.cpp $(ACQ_MODELS)

split: $(BUILD)/cum_split
	@$(BUILD)/cum_split +threads=2 $(SPLIT_ARGS) | tee $(BUILD)/cum_split.log

# acquisition blocks of a top-level scenario through the bit-true block model at 48 anchors, with one setting
# changed at a time, from the model alone. TOP_ACQ_ARGS=+t0=<beat> starts the lane at the T0 of a top-level log,
# and +lanes=3 +lane=2 probes lane 2 of three lanes claiming together
TOP_ACQ_CASE ?= top_blind_lock_64qam
TOP_ACQ_ARGS ?=
BLOCK_MODELS := $(addprefix $(MODEL)/,tkd_block_model.cpp tkd_demod_model.cpp tkd_psd_model.cpp tkd_fft_model.cpp \
	tkd_ddc_model.cpp tkd_cyc_model.cpp tkd_sch_model.cpp tkd_tim_model.cpp tkd_car_model.cpp tkd_cum_model.cpp \
	tkd_llr_model.cpp)
$(BUILD)/cum_top_acq: cum_top_acq.cpp $(BLOCK_MODELS) $(wildcard $(MODEL)/*.h)
	@mkdir -p $(BUILD)
	$(CXX) -std=c++17 -O2 -pthread -I$(MODEL) -o $@ cum_top_acq.cpp $(BLOCK_MODELS)

$(BUILD)/cases/%.bin: $(TKD_ROOT)/dv/tests/cases/%.json $(TKD_ROOT)/dv/model/py/tkd_channel.py
	@mkdir -p $(BUILD)/cases
	@python3 $(TKD_ROOT)/dv/model/py/tkd_channel.py $< $@ --truth-text $(BUILD)/cases/$*.txt

.PHONY: top-acq
top-acq: $(BUILD)/cum_top_acq $(BUILD)/cases/$(TOP_ACQ_CASE).bin
	@$(BUILD)/cum_top_acq +scenario=$(BUILD)/cases/$(TOP_ACQ_CASE).bin +threads=2 $(TOP_ACQ_ARGS) \
		> $(BUILD)/top_acq_$(TOP_ACQ_CASE).log; status=$$?; cat $(BUILD)/top_acq_$(TOP_ACQ_CASE).log; exit $$status

# every test runs in its own process, so one crash fails only that test. cum_classify and cum_split_margin
# generate their acquisition blocks through the tkd_tim and tkd_car models and get a longer limit
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			case $$test in cum_classify|cum_split_margin|cum_split_margin_ncode3|cum_split_band_edges|cum_classify_cyc_offset|cum_class_margin|cum_classify_low_level|cum_acq_no_hint) limit=900;; *) limit=300;; esac; \
			timeout $$limit $(BUILD)/Vtb_cum_top $(TKD_RUN_ARGS) +test=$$test > $(BUILD)/$$test.log 2>&1; code=$$?; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || { echo "FAIL $$test"; code=1; }; \
			case $$test in cum_block_shift|cum_classify|cum_split_margin|cum_split_margin_ncode3|cum_split_band_edges|cum_classify_cyc_offset|cum_class_margin|cum_classify_low_level|cum_noise_step_reclass|cum_acq_no_hint) grep -v -E '^(PASS|FAIL) |^    ' $(BUILD)/$$test.log;; esac; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			if [ $$code -ne 0 ]; then status=1; grep -v -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | head -20; fi; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
