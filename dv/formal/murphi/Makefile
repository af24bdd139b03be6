# Protocol models: each must report no error within five minutes, and each
# rule of the match pipeline, switched off in a copy, must give a counterexample
MODELS := $(wildcard *.m)
OUT := ../../../build/model
RULES := FORWARD SEND_AT_COMMIT STAMP_RULE POST_AFTER_LOAD

.PHONY: all
all: $(MODELS:%.m=$(OUT)/%.ok) $(RULES:%=$(OUT)/match_pipe_no_%.cex)

$(OUT)/%.ok: %.m
	@mkdir -p $(OUT)
	rumur --deadlock-detection off --output $(OUT)/$*.c $<
	cc -O2 -mcx16 -o $(OUT)/$* $(OUT)/$*.c -lpthread
	timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1; tail -3 $(OUT)/$*.log
	@grep -q "No error found" $(OUT)/$*.log && ! grep -q "violated" $(OUT)/$*.log
	@touch $@

$(OUT)/match_pipe_no_%.cex: match_pipe.m
	@mkdir -p $(OUT)
	sed 's/^  $*: true;/  $*: false;/' $< > $(OUT)/match_pipe_no_$*.m
	rumur --deadlock-detection off --output $(OUT)/match_pipe_no_$*.c $(OUT)/match_pipe_no_$*.m
	cc -O2 -mcx16 -o $(OUT)/match_pipe_no_$* $(OUT)/match_pipe_no_$*.c -lpthread
	timeout 300 $(OUT)/match_pipe_no_$* > $(OUT)/match_pipe_no_$*.log 2>&1 || true
	@grep -E "Assertion failed|violated" $(OUT)/match_pipe_no_$*.log
	@cp $(OUT)/match_pipe_no_$*.log $@
