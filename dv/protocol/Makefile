BUILD := $(abspath ../../build/model)
MODELS := cnmp_link_teardown cnmp_link_reset cnmp_merge_pipe
TIME_LIMIT := 300

# Sizes of the message model runs
TENANTS := 1
MERGE_SLOTS := 1
RESET_EPOCHS := 3

SIZES := -e "s/^  NUM_TENANTS: [0-9]*;/  NUM_TENANTS: $(TENANTS);/" \
         -e "s/^  NUM_MERGE_SLOTS: [0-9]*;/  NUM_MERGE_SLOTS: $(MERGE_SLOTS);/"

.PHONY: all
.SECONDARY:
all: $(MODELS:%=$(BUILD)/%.exe)
	@for model in $(MODELS); do \
	  echo "model $$model"; \
	  timeout $(TIME_LIMIT) $(BUILD)/$$model.exe > $(BUILD)/$$model.log 2>&1; \
	  status=$$?; \
	  grep -A2 "State Space Explored" $(BUILD)/$$model.log | tail -1; \
	  if [ $$status -eq 124 ]; then echo "$$model ran past $(TIME_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$$model.log; then \
	    grep -A3 "error trace for\|violated" $(BUILD)/$$model.log; exit 1; \
	  fi; \
	done

# Teardown and the resets are checked in separate runs to keep each run short
$(BUILD)/cnmp_link_teardown.m: cnmp_link.m | $(BUILD)
	sed $(SIZES) $< > $@

$(BUILD)/cnmp_link_reset.m: cnmp_link.m | $(BUILD)
	sed $(SIZES) \
	    -e "s/^  EPOCHS: [0-9]*;/  EPOCHS: $(RESET_EPOCHS);/" \
	    -e "s/^  RANK_RESET: false;/  RANK_RESET: true;/" \
	    -e "s/^  HOST_RESET: false;/  HOST_RESET: true;/" \
	    -e "s/^  TEARDOWN: true;/  TEARDOWN: false;/" $< > $@

$(BUILD)/%.c: %.m | $(BUILD)
	rumur --deadlock-detection off --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m
	rumur --deadlock-detection off --output $@ $<

$(BUILD)/%.exe: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@
