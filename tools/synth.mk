# Synthesis and timing with gatesyn for ASAP7 at the slow corner.

# FLOW_HOME names the stock flow's folder, and the platform is taken from it.
PLATFORM_DIR ?= $(if $(FLOW_HOME),$(FLOW_HOME)/platforms/asap7)
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_EFFORT ?= medium
SYNTH_SDC := syn/constraints.sdc
SYNTH_DEFINES := -define GV_ASAP7_MACROS

NTT_SYNTH_UNITS := gv_ntt_host gv_ntt_fetch gv_ntt_xpose gv_ntt_scale gv_ntt_core gv_ntt_check gv_ntt_store gv_ntt_setup
NTT_SYNTH_INSTANCES := u_host u_fetch u_xpose u_scale u_core u_check u_store u_setup

SYNTH_UNITS := gv_host gv_ingest gv_recode gv_sched gv_fmul gv_finv gv_padd gv_reduce
SYNTH_INSTANCES := u_host u_ingest u_recode u_sched u_fmul u_finv u_padd u_reduce
SYNTH_KEEP := $(addprefix -keep ,$(SYNTH_UNITS))

# BLS12-381 constants for the units whose defaults are placeholders
SYNTH_CURVE := gv_curve_pkg::BLS12_381
SYNTH_FIELD := [380:0]
synth_param = -param '$(1)=$(SYNTH_CURVE)_$(2)$(SYNTH_FIELD)'
SYNTH_PARAMS_gv_finv := $(call synth_param,P_MOD,P) $(call synth_param,MONT_ONE,MONT_ONE) \
	$(call synth_param,MONT_R3,MONT_R3)
SYNTH_PARAMS_gv_padd := $(call synth_param,P_MOD,P)
SYNTH_PARAMS_gv_reduce := $(call synth_param,P_MOD,P) $(call synth_param,MONT_ONE,MONT_ONE) \
	$(call synth_param,B_MONT,B_MONT) $(call synth_param,B3_MONT,B3_MONT)

# SYNTH_RUN(name, top, extra source, options, instances to report)
define SYNTH_RUN
	@test -d "$(PLATFORM_DIR)/lib/NLDM" || { echo "synthesis: set FLOW_HOME or PLATFORM_DIR to the stock flow and its ASAP7 platform" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(1)
	@echo "-F $(abspath $(RTL_F))" >$(SYNTH_DIR)/$(1)/sources.f
	@$(if $(3),echo "$(abspath $(3))" >>$(SYNTH_DIR)/$(1)/sources.f,true)
	@date +%s >$(SYNTH_DIR)/$(1)/start
	PLATFORM_DIR=$(PLATFORM_DIR) gatesyn tools/synth.tcl -top $(2) -out $(SYNTH_DIR)/$(1) \
	  -f $(SYNTH_DIR)/$(1)/sources.f -sdc $(SYNTH_SDC) $(SYNTH_DEFINES) $(4) \
	  -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) >$(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$(1)/synth.log; exit 1; }
	@echo "run time $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/$(1)/start) )) s" >$(SYNTH_DIR)/$(1)/time.rpt
	tools/synth_report.sh $(SYNTH_DIR)/$(1) $(SYNTH_DIR)/$(1)/synth.log $(5)
endef

.PHONY: synth synth-f96 synth-units $(addprefix synth-,$(SYNTH_UNITS))
.PHONY: synth-ntt synth-ntt-f64 synth-ntt-units $(addprefix synth-,$(NTT_SYNTH_UNITS))

synth:
	$(call SYNTH_RUN,gv_msm,gv_msm,,$(SYNTH_KEEP),$(SYNTH_INSTANCES))

synth-f96:
	$(call SYNTH_RUN,gv_msm_f96,gv_msm_f96,syn/gv_msm_f96.sv,$(SYNTH_KEEP) -equivalence 1,$(addprefix u_msm.,$(SYNTH_INSTANCES)))

# Each unit alone and flat inside. Its submodules are built across their
# borders as in the full build, and the report groups paths by the flat names.
synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	$(call SYNTH_RUN,unit/$*,$*,,$(SYNTH_PARAMS_$*),)

# The NTT engine at its default build, whole and unit by unit.
synth-ntt: RTL_F = $(NTT_F)
synth-ntt:
	$(call SYNTH_RUN,gv_ntt,gv_ntt,,$(addprefix -keep ,$(NTT_SYNTH_UNITS)),$(NTT_SYNTH_INSTANCES))

# The layout build of the NTT engine, with the stages and reference for the
# equivalence check.
synth-ntt-f64: RTL_F = $(NTT_F)
synth-ntt-f64:
	$(call SYNTH_RUN,gv_ntt_f64,gv_ntt_f64,syn/gv_ntt_f64.sv,$(addprefix -keep ,$(NTT_SYNTH_UNITS)) -equivalence 1,$(addprefix u_ntt.,$(NTT_SYNTH_INSTANCES)))

# One unit of the layout build alone, at the build's sizes
synth-ntt-f64-%: RTL_F = $(NTT_F)
synth-ntt-f64-%:
	$(call SYNTH_RUN,ntt_f64_unit/$*,$*,,-param FIELD_BITS=64 -param SUB_LOG_MAX=6 -equivalence 1,)

synth-ntt-units: $(addprefix synth-,$(NTT_SYNTH_UNITS))

$(addprefix synth-,$(NTT_SYNTH_UNITS)): RTL_F = $(NTT_F)
$(addprefix synth-,$(NTT_SYNTH_UNITS)): synth-%:
	$(call SYNTH_RUN,ntt_unit/$*,$*,,,)
