# Coverage settings shared by the unit and top-level builds, included from the top Makefile

COVER_DIR := dv/cover
COVER_SV  := $(wildcard $(COVER_DIR)/dsn_*_cover.sv)
COVER_VLT := $(COVER_DIR)/coverage.vlt $(BUILD)/cover/assertions.vlt

# Line and branch counters, cover properties, and the exclusions
COVER_FLAGS := --coverage-line --coverage-user $(abspath $(COVER_VLT))

COVER_RTL := $(wildcard rtl/*.sv)

# Rewritten only when its text changes, so that an RTL edit outside the assertion regions
# does not rebuild the designs that do not use that file
$(BUILD)/cover/assertions.vlt: $(COVER_DIR)/assertion_lines.awk $(COVER_RTL)
	mkdir -p $(dir $@)
	awk -f $(COVER_DIR)/assertion_lines.awk $(COVER_RTL) > $@.tmp
	if cmp -s $@.tmp $@; then rm $@.tmp; else mv $@.tmp $@; fi
