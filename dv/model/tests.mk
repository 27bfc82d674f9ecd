TESTS += test-model-c test-model-py

MODEL_DIR := $(BUILD_DIR)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror
MODEL_SOURCES := dv/model/fk_model.c dv/model/fk_model.h

$(MODEL_DIR)/test_model: dv/model/test_model.c $(MODEL_SOURCES)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ dv/model/test_model.c dv/model/fk_model.c -lm

$(MODEL_DIR)/libfk_model.so: $(MODEL_SOURCES)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -fPIC -o $@ dv/model/fk_model.c -lm

test-model-c: $(MODEL_DIR)/test_model
	$(MODEL_DIR)/test_model
	$(call sim_test,dv/model/tb_model_dpi.f,dv/model/fk_model.c,tb,1,)

test-model-py: $(MODEL_DIR)/libfk_model.so
	$(PYTHON) dv/model/check_conversions.py $(MODEL_DIR)/libfk_model.so
	$(PYTHON) dv/model/check_attention.py $(MODEL_DIR)/libfk_model.so
