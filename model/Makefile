# Murphi models of the miss protocol and the bank pipeline.
BUILD   ?= ../build/model
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
THREADS ?= 4
MODELS  := protocol pipeline

.PHONY: all clean $(MODELS)

all: $(MODELS)

# Each verifier must finish within five minutes; a time-out fails the target.
$(MODELS): %: $(BUILD)/%
	timeout 300 $(BUILD)/$* > $(BUILD)/$*.log; status=$$?; tail -n 4 $(BUILD)/$*.log; exit $$status

$(BUILD)/%: %.m | $(BUILD)
	$(RUMUR) --threads $(THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
