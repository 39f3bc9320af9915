include ../../verilator.mk

BUILD ?= $(TKD_ROOT)/build/unit/regmap

.PHONY: run clean
run:
	@mkdir -p $(BUILD)
	@python3 regmap_check.py --root $(TKD_ROOT) --build $(BUILD) \
		--verilate '$(call tkd_verilate,$(BUILD)/rtl,regmap_dump,)' \
		--run-args '$(TKD_RUN_ARGS)'

clean:
	rm -rf $(BUILD)
