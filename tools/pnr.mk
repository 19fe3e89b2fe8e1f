# Layout of the 96-bit build with laypnr under the stock flow, its
# equivalence checks with eqcheck and its gate-level runs in Poppy.

PNR_DIR ?= $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_EQ_BUDGET ?= 3600
LAYPNR ?= $(shell command -v laypnr)

PNR_DESIGN := gv_msm_f96
PNR_SYNTH = $(abspath $(SYNTH_DIR)/$(PNR_DESIGN))
PNR_WORK = $(abspath $(PNR_DIR))/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_DESIGN)/base
PNR_CASE := dv/tests/cases/netlist_f96.json

# Synthesis comes from synth-f96, so the flow starts at 1_synth.odb. Without
# -o on the two files it would run its own synthesis again.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
	OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(PNR_SYNTH)/netlist.v NUM_CORES=$(PNR_THREADS) \
	-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# PNR_TIMED(name, command)
define PNR_TIMED
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); status=0; $(2) || status=$$?; \
	  echo "$(1) $$(( $$(date +%s) - start )) s exit $$status" >>$(PNR_DIR)/times.rpt; exit $$status
endef

.PHONY: pnr-layout pnr-report pnr-equivalence pnr-gates pnr-eq-synth pnr-eq-routed \
	pnr-gate-test pnr-gate-reset

pnr-layout: synth-f96
	@test -f "$(FLOW_HOME)/Makefile" || { echo "layout: set FLOW_HOME to the stock flow's folder" >&2; exit 1; }
	rm -rf $(PNR_WORK) $(PNR_DIR)/times.rpt
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_SYNTH)/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(call PNR_TIMED,layout,$(PNR_FLOW) finish >$(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; false; })

pnr-report: pnr-layout
	tools/pnr_report.sh $(PNR_WORK) $(PNR_DESIGN)

# EQUIVALENCE
pnr-equivalence: pnr-eq-synth pnr-eq-routed

pnr-eq-synth: synth-f96
	$(call PNR_TIMED,equivalence-synthesized,PLATFORM_DIR=$(PLATFORM_DIR) tools/equivalence.sh $(PNR_SYNTH) $(PNR_SYNTH)/netlist.v \
	  $(PNR_DIR)/eq_synth $(PNR_THREADS) $(PNR_EQ_BUDGET))

pnr-eq-routed: pnr-layout
	$(call PNR_TIMED,equivalence-routed,PLATFORM_DIR=$(PLATFORM_DIR) tools/equivalence.sh $(PNR_SYNTH) $(PNR_RESULTS)/6_final.v \
	  $(PNR_DIR)/eq_routed $(PNR_THREADS) $(PNR_EQ_BUDGET))

# GATE LEVEL
pnr-gates: pnr-gate-test pnr-gate-reset

pnr-gate-test: synth-f96
	$(call PNR_TIMED,gate-test,PLATFORM_DIR=$(PLATFORM_DIR) tools/gate_sim.sh --netlist $(PNR_SYNTH)/netlist.v --top tb_gv_msm \
	  --build $(PNR_DIR)/gate_test --case $(PNR_CASE))

pnr-gate-reset: synth-f96
	$(call PNR_TIMED,gate-reset,PLATFORM_DIR=$(PLATFORM_DIR) tools/gate_sim.sh --netlist $(PNR_SYNTH)/netlist.v --top tb_gv_msm_xreset \
	  --build $(PNR_DIR)/gate_reset)

# NTT LAYOUT BUILD
# The same steps for gv_ntt_f64, with the settings of syn/ntt/config.mk. A
# unit of the build is laid out alone by pnr-ntt-unit-<module>, from its own
# synthesis at the build's sizes and the same settings and SDC.
NTT_PNR_DIR ?= $(BUILD)/pnr_ntt
NTT_PNR_DESIGN := gv_ntt_f64
NTT_PNR_SYNTH = $(abspath $(SYNTH_DIR)/$(NTT_PNR_DESIGN))
NTT_PNR_WORK = $(abspath $(NTT_PNR_DIR))/flow
NTT_PNR_RESULTS = $(NTT_PNR_WORK)/results/asap7/$(NTT_PNR_DESIGN)/base
NTT_PNR_CASE := dv/tests/cases/netlist_ntt_f64.json
NTT_PNR_UNITS := $(NTT_SYNTH_UNITS)

# NTT_PNR_FLOW(design, netlist, work folder)
NTT_PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/ntt/config.mk) DESIGN_NAME=$(1) WORK_HOME=$(3) FLOW_HOME=$(FLOW_HOME) \
	OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(PNR_THREADS) \
	-o $(3)/results/asap7/$(1)/base/1_2_yosys.v -o $(3)/results/asap7/$(1)/base/1_2_yosys.sdc

# NTT_PNR_RUN(design, netlist, work folder, log folder)
define NTT_PNR_RUN
	@test -f "$(FLOW_HOME)/Makefile" || { echo "layout: set FLOW_HOME to the stock flow's folder" >&2; exit 1; }
	rm -rf $(3) $(4)/times.rpt
	mkdir -p $(3)/results/asap7/$(1)/base $(4)
	cp $(2) $(3)/results/asap7/$(1)/base/1_2_yosys.v
	cp syn/constraints.sdc $(3)/results/asap7/$(1)/base/1_2_yosys.sdc
	@start=$$(date +%s); status=0; $(call NTT_PNR_FLOW,$(1),$(2),$(3)) finish >$(4)/flow.log 2>&1 || status=$$?; \
	  echo "layout $$(( $$(date +%s) - start )) s exit $$status" >>$(4)/times.rpt; \
	  [ $$status -eq 0 ] || { tail -30 $(4)/flow.log; exit $$status; }
	tools/pnr_report.sh $(3) $(1)
endef

# NTT_TIMED(name, command)
define NTT_TIMED
	@mkdir -p $(NTT_PNR_DIR)
	@start=$$(date +%s); status=0; $(2) || status=$$?; \
	  echo "$(1) $$(( $$(date +%s) - start )) s exit $$status" >>$(NTT_PNR_DIR)/times.rpt; exit $$status
endef

.PHONY: pnr-ntt pnr-ntt-layout pnr-ntt-equivalence pnr-ntt-gates pnr-ntt-eq-synth pnr-ntt-eq-routed \
	pnr-ntt-gate-test pnr-ntt-gate-reset $(addprefix pnr-ntt-unit-,$(NTT_PNR_UNITS)) \
	$(addprefix pnr-ntt-unit-eq-,$(NTT_PNR_UNITS))

pnr-ntt: pnr-ntt-layout pnr-ntt-equivalence pnr-ntt-gates

pnr-ntt-layout: synth-ntt-f64
	$(call NTT_PNR_RUN,$(NTT_PNR_DESIGN),$(NTT_PNR_SYNTH)/netlist.v,$(NTT_PNR_WORK),$(NTT_PNR_DIR))

pnr-ntt-equivalence: pnr-ntt-eq-synth pnr-ntt-eq-routed

pnr-ntt-eq-synth: synth-ntt-f64
	$(call NTT_TIMED,equivalence-synthesized,PLATFORM_DIR=$(PLATFORM_DIR) tools/equivalence.sh $(NTT_PNR_SYNTH) \
	  $(NTT_PNR_SYNTH)/netlist.v $(NTT_PNR_DIR)/eq_synth $(PNR_THREADS) $(PNR_EQ_BUDGET) $(NTT_PNR_DESIGN))

pnr-ntt-eq-routed: pnr-ntt-layout
	$(call NTT_TIMED,equivalence-routed,PLATFORM_DIR=$(PLATFORM_DIR) tools/equivalence.sh $(NTT_PNR_SYNTH) \
	  $(NTT_PNR_RESULTS)/6_final.v $(NTT_PNR_DIR)/eq_routed $(PNR_THREADS) $(PNR_EQ_BUDGET) $(NTT_PNR_DESIGN))

pnr-ntt-gates: pnr-ntt-gate-test pnr-ntt-gate-reset

pnr-ntt-gate-test: synth-ntt-f64
	$(call NTT_TIMED,gate-test,PLATFORM_DIR=$(PLATFORM_DIR) tools/gate_sim.sh --netlist $(NTT_PNR_SYNTH)/netlist.v \
	  --rtl $(NTT_F) --top tb_gv_ntt --build $(NTT_PNR_DIR)/gate_test --case $(NTT_PNR_CASE))

pnr-ntt-gate-reset: synth-ntt-f64
	$(call NTT_TIMED,gate-reset,PLATFORM_DIR=$(PLATFORM_DIR) tools/gate_sim.sh --netlist $(NTT_PNR_SYNTH)/netlist.v \
	  --rtl $(NTT_F) --top tb_gv_ntt_xreset --build $(NTT_PNR_DIR)/gate_reset)

# One unit alone, to try the settings on a small layout with macros
$(addprefix pnr-ntt-unit-,$(NTT_PNR_UNITS)): pnr-ntt-unit-%: synth-ntt-f64-%
	$(call NTT_PNR_RUN,$*,$(abspath $(SYNTH_DIR)/ntt_f64_unit/$*)/netlist.v,$(abspath $(NTT_PNR_DIR))/unit_$*/flow,$(NTT_PNR_DIR)/unit_$*)

# The routed netlist of one unit against that unit's own RTL
$(addprefix pnr-ntt-unit-eq-,$(NTT_PNR_UNITS)): pnr-ntt-unit-eq-%:
	$(call NTT_TIMED,equivalence-routed-$*,PLATFORM_DIR=$(PLATFORM_DIR) tools/equivalence.sh \
	  $(abspath $(SYNTH_DIR)/ntt_f64_unit/$*) $(abspath $(NTT_PNR_DIR))/unit_$*/flow/results/asap7/$*/base/6_final.v \
	  $(NTT_PNR_DIR)/unit_$*/eq_routed $(PNR_THREADS) $(PNR_EQ_BUDGET) $*)
