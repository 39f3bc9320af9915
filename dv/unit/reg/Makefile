include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/reg

MODEL := $(TKD_ROOT)/dv/model/cpp
COMMON_TB := $(TKD_ROOT)/dv/unit/common
TESTS := reg_reset_values reg_rw_fields reg_axi_ordering reg_w1c_race reg_commit_boundary \
	reg_commit_refuse reg_ring_race reg_irq reg_global_reset reg_lane_reset reg_inputs reg_random
SOURCES := tb_reg.cpp tb_reg_bench.cpp $(MODEL)/tkd_reg_model.cpp

$(BUILD)/Vtkd_reg: $(wildcard $(TKD_RTL)/reg/*.v $(TKD_RTL)/include/*.vh) $(TKD_CHECKERS)/tkd_reg_chk.sv $(TKD_CHECKERS)/tkd_reg_cover_chk.sv \
		tb_reg_chk.sv tb_reg_bench.h $(SOURCES) $(MODEL)/tkd_reg_model.h $(TKD_ROOT)/sw/tkd_regs.h
	@mkdir -p $(BUILD)
	@rm -f $@
	@$(call tkd_verilate,$(BUILD),tkd_reg,-F $(TKD_RTL)/tkd_reg.f \
		$(TKD_CHECKERS)/tkd_reg_chk.sv $(TKD_CHECKERS)/tkd_reg_cover_chk.sv $(CURDIR)/tb_reg_chk.sv \
		-CFLAGS -std=c++17 -CFLAGS -I$(MODEL) -CFLAGS -I$(COMMON_TB) -CFLAGS -I$(TKD_ROOT)/sw \
		-CFLAGS -I$(CURDIR) $(addprefix $(CURDIR)/,tb_reg.cpp tb_reg_bench.cpp) $(MODEL)/tkd_reg_model.cpp) \
		> $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

.PHONY: run build
build: $(BUILD)/Vtkd_reg

# every test runs in its own process, so one crash fails only that test. A checker that fires every
# cycle would fill the disk, so only its first 50 messages are kept.
run:
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory build; then \
		status=0; \
		for test in $(TESTS); do \
			{ $(BUILD)/Vtkd_reg $(TKD_RUN_ARGS) +test=$$test 2>&1; echo "exit $$?"; } \
				| awk '/Assertion failed/ { if (++count > 50) next } { print }' > $(BUILD)/$$test.log; \
			code=$$(sed -n 's/^exit //p' $(BUILD)/$$test.log); \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log | grep -q " $$test$$" || echo "FAIL $$test"; \
			grep -E '^(PASS|FAIL) ' $(BUILD)/$$test.log; \
			[ "$$code" = 0 ] || { status=1; grep -v -E '^(PASS|FAIL|exit) ' $(BUILD)/$$test.log | head -12; }; \
		done; \
		exit $$status; \
	else for test in $(TESTS); do echo "FAIL $$test"; done; exit 1; fi
