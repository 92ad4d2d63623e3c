# Capture tests. Their stimulus and the expected DDC output of every frame come
# from the reference model.
CAPTURE_NAMES := capture-trip capture-host capture-reset capture-latency capture-drive-trip capture-window
CAPTURE_VECTORS := $(BUILD)/capture/capture_vectors.txt
TOP_NAMES += $(CAPTURE_NAMES)

$(CAPTURE_VECTORS): $(MODEL_DIR)/capture_vectors.py $(MODEL_SOURCES)
	@mkdir -p $(dir $@)
	$(PYTHON) $(MODEL_DIR)/capture_vectors.py $@

define capture_test_vectors
top_args_$(1)_$(2) = +capture_vectors=$(CAPTURE_VECTORS)
test-top-$(1)-$(2): $(CAPTURE_VECTORS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach name,$(CAPTURE_NAMES),$(eval $(call capture_test_vectors,$(name),$(build)))))
