# =============================================================================
# Makefile
# Bounded proof of the copy engine
# =============================================================================

BUILD ?= ../../../build/mem/formal

.PHONY: formal clean

# Bounded model check to depth 17 at 2 channels, 2 slots and 4 words
formal:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f copy.sby bmc -d $(BUILD)/bmc

clean:
	rm -rf $(BUILD)
