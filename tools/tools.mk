# Commands of the team's simulator and synthesis tool, used by the Makefile.

SIM := tools/sim.sh

# ELAB_CHECK(top, file list, extra sources read after the list)
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches -I rtl/include $(shell tools/flatten_f.sh $(2)) $(3)
