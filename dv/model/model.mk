KMAP_MODEL_DIR := dv/model
KMAP_MODEL_BUILD := build/model
KMAP_MODEL_SRCS := $(KMAP_MODEL_DIR)/km_code.c $(KMAP_MODEL_DIR)/km_csr.c $(KMAP_MODEL_DIR)/km_pipe.c \
	$(KMAP_MODEL_DIR)/km_ordered.c $(KMAP_MODEL_DIR)/km_rmw.c
KMAP_MODEL_HDRS := $(KMAP_MODEL_DIR)/kmap_model.h $(KMAP_MODEL_DIR)/km_state.h
KMAP_MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -pedantic

$(KMAP_MODEL_BUILD)/test_model: $(KMAP_MODEL_SRCS) $(KMAP_MODEL_HDRS) $(KMAP_MODEL_DIR)/test_model.c
	mkdir -p $(KMAP_MODEL_BUILD)
	$(CC) $(KMAP_MODEL_CFLAGS) -o $@ $(KMAP_MODEL_SRCS) $(KMAP_MODEL_DIR)/test_model.c

.PHONY: model-test
model-test: $(KMAP_MODEL_BUILD)/test_model
	$(KMAP_MODEL_BUILD)/test_model

TESTS += model

$(BUILD)/test/model.result: $(KMAP_MODEL_BUILD)/test_model
	@mkdir -p $(BUILD)/test
	@if $< > $(BUILD)/test/model.log 2>&1; then echo PASS; else echo FAIL; fi > $@
	@echo "model: $$(cat $@)"
