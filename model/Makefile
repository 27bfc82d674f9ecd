# Murphi models of the page lifecycle and of fk_pgm's record pipeline, checked with Rumur.
# Each run must end within five minutes; a run that does not is a failure.

BUILD ?= ../build/murphi
RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16
TIME_LIMIT ?= 300

# name, then preprocessor settings and Rumur options
LIFECYCLE_tree := -DPAGES=3 -DWITH_SEQUENCES=0
LIFECYCLE_tree_OPTS := --threads 1 --bound 17
LIFECYCLE_seq := -DPAGES=3 -DWITH_SEQUENCES=1
LIFECYCLE_seq_OPTS := --threads 1 --bound 19

.PHONY: all pipeline

all: pipeline lifecycle-tree lifecycle-seq

$(BUILD):
	mkdir -p $@

lifecycle-%: page_lifecycle.m | $(BUILD)
	$(CC) -E -P -x c -w $(LIFECYCLE_$*) $< -o $(BUILD)/lifecycle_$*.m
	$(RUMUR) $(LIFECYCLE_$*_OPTS) $(BUILD)/lifecycle_$*.m -o $(BUILD)/lifecycle_$*.c
	$(CC) $(CFLAGS) -o $(BUILD)/lifecycle_$* $(BUILD)/lifecycle_$*.c -lpthread
	timeout $(TIME_LIMIT) $(BUILD)/lifecycle_$* > $(BUILD)/lifecycle_$*.log 2>&1; \
	  status=$$?; tail -n 4 $(BUILD)/lifecycle_$*.log; \
	  grep -q "No error found" $(BUILD)/lifecycle_$*.log && [ $$status -eq 0 ]

pipeline: pgm_pipeline.m | $(BUILD)
	$(RUMUR) $< -o $(BUILD)/pipeline.c
	$(CC) $(CFLAGS) -o $(BUILD)/pipeline $(BUILD)/pipeline.c -lpthread
	timeout $(TIME_LIMIT) $(BUILD)/pipeline > $(BUILD)/pipeline.log 2>&1; \
	  status=$$?; tail -n 4 $(BUILD)/pipeline.log; \
	  grep -q "No error found" $(BUILD)/pipeline.log && [ $$status -eq 0 ]
