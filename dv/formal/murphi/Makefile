# Protocol models: each must report no error within five minutes
MODELS := $(wildcard *.m)
OUT := ../../../build/model

.PHONY: all
all: $(MODELS:%.m=$(OUT)/%.ok)

$(OUT)/%.ok: %.m
	@mkdir -p $(OUT)
	rumur --deadlock-detection stuck --output $(OUT)/$*.c $<
	cc -O2 -mcx16 -o $(OUT)/$* $(OUT)/$*.c -lpthread
	timeout 300 $(OUT)/$* > $(OUT)/$*.log 2>&1; tail -4 $(OUT)/$*.log
	@grep -q "No error found" $(OUT)/$*.log && ! grep -q "violated" $(OUT)/$*.log
	@touch $@
