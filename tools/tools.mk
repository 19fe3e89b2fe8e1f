# Commands of the team's simulator and synthesis tool, used by the Makefile.

SIM := tools/sim.sh

# ELAB_CHECK(top, file list, extra sources read after the list)
# A warning fails the check too, so that a new out-of-range read or a package
# read out of order cannot pass unnoticed.
ELAB_CHECK = mkdir -p $(BUILD)/elab && \
	{ gatesyn lint --top $(1) --rules chip --no-latches -I rtl/include $(shell tools/flatten_f.sh $(2)) $(3) \
	  >$(BUILD)/elab/$(1).log 2>&1; rc=$$?; cat $(BUILD)/elab/$(1).log; \
	  [ $$rc -eq 0 ] && ! grep -q '^Warning' $(BUILD)/elab/$(1).log; }
