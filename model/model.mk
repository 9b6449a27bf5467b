MODEL_DIR    := $(BUILD)/model
MODEL_NAMES  := dcu_line dcu_pipe
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_TIME   ?= 300

.PHONY: model

model: $(addprefix $(MODEL_DIR)/,$(addsuffix .res,$(MODEL_NAMES)))
	@cat $^
	@! grep -q '^FAIL' $^

$(MODEL_DIR)/%.c: model/%.m
	@mkdir -p $(MODEL_DIR)
	rumur --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model passes only when the verifier ends with no error inside the limit.
$(MODEL_DIR)/%.res: $(MODEL_DIR)/% FORCE
	@if timeout $(MODEL_TIME) $< > $(MODEL_DIR)/$*.log 2>&1 \
	   && grep -q 'No error found' $(MODEL_DIR)/$*.log; \
	 then echo "PASS $*" | tee $@; \
	 else echo "FAIL $* (log $(MODEL_DIR)/$*.log)" | tee $@; fi
