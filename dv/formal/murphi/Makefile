# Protocol models: each must report no error within five minutes, and each
# rule switched off in a copy must give a counterexample
MODELS := $(wildcard *.m)
OUT := ../../../build/model
RULES := match_pipe:FORWARD match_pipe:SEND_AT_COMMIT match_pipe:STAMP_RULE \
  match_pipe:POST_AFTER_LOAD retry_msg:EARLY_ONLY_HOST_PAIRS retry_msg:EARLY_SEND_BIT
CEX := $(foreach rule,$(RULES),$(OUT)/$(subst :,_no_,$(rule)).cex)

# a state with no rule left to fire is a deadlock: both models keep a rule
# enabled in their final states. Counterexamples are searched on one thread,
# so each run prints the same shortest trace.
RUMUR := rumur --deadlock-detection stuck

.PHONY: all
all: $(MODELS:%.m=$(OUT)/%.ok) $(CEX)

$(OUT)/%.ok: %.m
	@mkdir -p $(OUT)
	$(RUMUR) --output $(OUT)/$*.c $<
	cc -O2 -mcx16 -o $(OUT)/$* $(OUT)/$*.c -lpthread
	timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1; tail -3 $(OUT)/$*.log
	@grep -q "No error found" $(OUT)/$*.log && ! grep -q "violated" $(OUT)/$*.log
	@touch $@

.SECONDEXPANSION:
$(OUT)/%.cex: $$(firstword $$(subst _no_, ,$$*)).m
	@mkdir -p $(OUT)
	sed 's/^  $(lastword $(subst _no_, ,$*)): true;/  $(lastword $(subst _no_, ,$*)): false;/' $< > $(OUT)/$*.m
	@! cmp -s $< $(OUT)/$*.m
	$(RUMUR) --threads 1 --output $(OUT)/$*.c $(OUT)/$*.m
	cc -O2 -mcx16 -o $(OUT)/$* $(OUT)/$*.c -lpthread
	timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1 || true
	@grep -E "Assertion failed|violated|deadlock" $(OUT)/$*.log
	@cp $(OUT)/$*.log $@
