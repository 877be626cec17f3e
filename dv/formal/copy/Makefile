# =============================================================================
# Makefile
# Unbounded proof of the copy engine
# =============================================================================

BUILD ?= ../../../build/mem/formal

.PHONY: formal clean

# k-induction at 2 channels, 2 slots and tails of one and two blocks, and
# the witness that must fail
formal:
	mkdir -p $(BUILD)
	TMPDIR=/tmp sby -f copy.sby prove -d $(BUILD)/prove
	TMPDIR=/tmp sby -f copy.sby witness -d $(BUILD)/witness

clean:
	rm -rf $(BUILD)
