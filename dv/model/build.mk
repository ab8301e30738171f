# =============================================================================
# build.mk : reference model sources and self-test build
# =============================================================================
# Testbench builds that call the model over DPI-C add MODEL_SOURCES to their
# sources and MODEL_CFLAGS to their C flags.

MODEL_DIR     := dv/model
MODEL_SOURCES := $(sort $(wildcard $(MODEL_DIR)/mi_model_*.c)) $(MODEL_DIR)/mi_driver.c
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CFLAGS  := -I$(abspath $(MODEL_DIR))
MODEL_CC      ?= gcc

# =============================================================================
# Self-test
# =============================================================================
MODEL_TEST := $(MODEL_DIR)/test/mi_model_test.c

.PHONY: model/selftest
model/selftest: $(BUILD)/model/selftest/Vtb

$(BUILD)/model/selftest/Vtb: $(MODEL_SOURCES) $(MODEL_HEADERS) $(MODEL_TEST)
	@mkdir -p $(dir $@)
	$(MODEL_CC) -std=c99 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR) -o $@ \
	  $(MODEL_SOURCES) $(MODEL_TEST)
