BUILD ?= $(abspath ../../build/murphi)
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
TIME_LIMIT ?= 300
RUMUR_FLAGS ?= --quiet --pack-state off

# each check is a model file plus constant overrides
RING_CHECKS := ring_lane ring_move ring_pair
PIPE_CHECKS := pipe_lane pipe_pair
CHECKS := $(RING_CHECKS) $(PIPE_CHECKS)

ring_lane_MODEL := tkd_cap_ring.m
ring_lane_SET := LANES=1 MOVES=false

ring_move_MODEL := tkd_cap_ring.m
ring_move_SET := LANES=1
ring_move_NO_LIVENESS := 1

ring_pair_MODEL := tkd_cap_ring.m
ring_pair_SET := DEMOD=false CMD_DEPTH=1 RESETS=false
ring_pair_NO_LIVENESS := 1

pipe_lane_MODEL := tkd_cap_pipe.m
pipe_lane_SET := LANES=1

pipe_pair_MODEL := tkd_cap_pipe.m
pipe_pair_SET := WORD=1 RING_WORDS=3 RING=3 FIFO=2 SEQ_MOD=12 BOUNDARIES=false RESETS=false CHECK_WAIT=false

# planted faults, each must be caught
MUTANTS := mut_epoch mut_late mut_gen mut_overflow
mut_epoch_MODEL := tkd_cap_ring.m
mut_epoch_SET := LANES=1 MOVES=false EPOCH_AFTER_CLOSE=false
mut_epoch_NO_LIVENESS := 1
mut_late_MODEL := tkd_cap_pipe.m
mut_late_SET := LANES=1 LATE_CHECK_NEXT=false
mut_gen_MODEL := tkd_cap_pipe.m
mut_gen_SET := LANES=1 BOUNDARIES=false CHECK_WAIT=false GENS=2
mut_overflow_MODEL := tkd_cap_pipe.m
mut_overflow_SET := LANES=1 BOUNDARIES=false CHECK_WAIT=false OVERFLOW_SLACK=2

.PHONY: run mutants clean check-tool FORCE

run: $(addprefix $(BUILD)/,$(addsuffix .pass,$(CHECKS)))
	@echo "murphi: all $(words $(CHECKS)) checks passed"

mutants: $(addprefix $(BUILD)/,$(addsuffix .caught,$(MUTANTS)))
	@echo "murphi: all $(words $(MUTANTS)) planted faults caught"

check-tool:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "FAIL murphi: $(RUMUR) not found, install the rumur package" >&2; exit 1; }

# constants are overridden in a copy of the model, never in the checked-in file
define model_rules
$(BUILD)/$(1).m: $$($(1)_MODEL) Makefile | check-tool
	@mkdir -p $(BUILD)
	@cp $$< $$@
	@for kv in $$($(1)_SET); do \
	  name=$$$${kv%%=*}; value=$$$${kv#*=}; \
	  grep -q "^  $$$$name: " $$@ || { echo "FAIL $(1): no constant $$$$name" >&2; exit 1; }; \
	  sed -i "s/^  $$$$name: .*;/  $$$$name: $$$$value;/" $$@; \
	done
	@if [ -n "$$($(1)_NO_LIVENESS)" ]; then sed -i '/^liveness/,/;$$$$/d' $$@; fi

$(BUILD)/$(1): $(BUILD)/$(1).m
	@$(RUMUR) $(RUMUR_FLAGS) $$< --output $$@.c
	@$(CC) $(CFLAGS) -o $$@ $$@.c -lpthread
endef

$(foreach c,$(CHECKS) $(MUTANTS),$(eval $(call model_rules,$(c))))

$(BUILD)/%.pass: $(BUILD)/% FORCE
	@rm -f $@
	@status=0; timeout $(TIME_LIMIT) $< > $<.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL $*: time limit of $(TIME_LIMIT) s reached"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $<.log; then \
	  echo "FAIL $*: see $<.log"; grep -m1 -A2 "error trace for" $<.log; exit 1; fi; \
	echo "PASS $* ($$(grep -m1 'states,' $<.log | sed 's/^[[:space:]]*//'))"
	@touch $@

$(BUILD)/%.caught: $(BUILD)/% FORCE
	@rm -f $@
	@status=0; timeout $(TIME_LIMIT) $< > $<.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL $*: time limit of $(TIME_LIMIT) s reached"; exit 1; fi; \
	if [ $$status -eq 0 ] || ! grep -q "error trace for" $<.log; then \
	  echo "FAIL $*: planted fault not caught"; exit 1; fi; \
	echo "PASS $* caught: $$(grep -m1 -A2 'error trace for' $<.log | tail -1 | sed 's/^[[:space:]]*//')"
	@touch $@

clean:
	rm -rf $(BUILD)

FORCE:
