BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16

MODELS := kvf_read kvf_rob

.PHONY: all clean
all: $(addprefix $(BUILD)/,$(addsuffix .log,$(MODELS)))

# The last state of every run only stutters, so only a stuck state is a deadlock.
$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.log: $(BUILD)/%
	timeout 300 $< > $@ 2>&1 || (tail -n 40 $@; exit 1)
	grep -q "No error found" $@
	tail -n 3 $@

clean:
	rm -rf $(BUILD)
