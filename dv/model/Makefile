# Protocol models, run outside CI

BUILD ?= build
MODELS := bk_con_msg bk_rtx_pipe

.PHONY: all
all: $(addprefix run-,$(MODELS))

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	cc -std=c11 -O2 -mcx16 -o $@ $< -lpthread

.PHONY: run-%
run-%: $(BUILD)/%
	@echo "model: checking $*"
	timeout 300 $(BUILD)/$*
	@echo "model: $* passed"
