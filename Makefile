# Build and check targets of the Gavial-MSM and Gavial-NTT engines.

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)

RTL_F := rtl/gv_msm.f
NTT_F := rtl/gv_ntt.f
LINT_INC := -Irtl/include
TOP_BUILDS := gv_msm gv_msm_f96

.PHONY: all lint test test-ntt sweep sweep-ntt rate-ntt upsets elab elab-ntt lint-ntt formal mutants coverage pnr curves-check ntt-fields-check lint-verilator lint-slang clean

all: lint test elab

# LINT
lint: curves-check lint-verilator lint-slang lint-ntt

curves-check:
	$(PYTHON) dv/model/gen_curves.py --check

ntt-fields-check:
	$(PYTHON) dv/model/gen_ntt_fields.py --check

lint-verilator:
	verilator --lint-only -Wall $(LINT_INC) rtl/lint.vlt -F $(RTL_F) --top-module gv_msm
	verilator --lint-only -Wall $(LINT_INC) rtl/lint.vlt -F $(RTL_F) syn/gv_msm_f96.sv --top-module gv_msm_f96

lint-slang:
	slang -q $(LINT_INC) -F $(RTL_F) --top gv_msm
	slang -q $(LINT_INC) -F $(RTL_F) syn/gv_msm_f96.sv --top gv_msm_f96

lint-ntt: ntt-fields-check
	verilator --lint-only -Wall $(LINT_INC) rtl/lint.vlt -F $(NTT_F) --top-module gv_ntt
	verilator --lint-only -Wall $(LINT_INC) rtl/lint.vlt -F $(NTT_F) syn/gv_ntt_f64.sv --top-module gv_ntt_f64
	slang -q $(LINT_INC) -F $(NTT_F) --top gv_ntt
	slang -q $(LINT_INC) -F $(NTT_F) syn/gv_ntt_f64.sv --top gv_ntt_f64

# SIMULATION
test:
	$(PYTHON) -m pytest -q dv/model
	$(PYTHON) dv/run_tests.py --suite ci --jobs $(JOBS) --out $(BUILD)/tests
	$(PYTHON) dv/upsets.py --trials 20 --jobs $(JOBS) --out $(BUILD)/upsets20
	$(PYTHON) dv/run_tests.py --suite ntt --jobs $(JOBS) --out $(BUILD)/tests_ntt

upsets:
	$(PYTHON) dv/upsets.py --trials 1000 --jobs $(JOBS) --out $(BUILD)/upsets

sweep:
	$(PYTHON) dv/run_tests.py --suite sweep --jobs $(JOBS) --out $(BUILD)/sweep

test-ntt:
	$(PYTHON) dv/run_tests.py --suite ntt --jobs $(JOBS) --out $(BUILD)/tests_ntt

sweep-ntt:
	$(PYTHON) dv/run_tests.py --suite ntt-sweep --jobs $(JOBS) --out $(BUILD)/sweep_ntt

rate-ntt:
	$(PYTHON) dv/run_tests.py --suite ntt-rate --jobs $(JOBS) --out $(BUILD)/rate_ntt

# SYNTHESIS CHECKS
elab: elab-ntt
	$(call ELAB_CHECK,gv_msm,$(RTL_F),)
	$(call ELAB_CHECK,gv_msm_f96,$(RTL_F),syn/gv_msm_f96.sv)

elab-ntt:
	$(call ELAB_CHECK,gv_ntt,$(NTT_F),)
	$(call ELAB_CHECK,gv_ntt_f64,$(NTT_F),syn/gv_ntt_f64.sv)

# COVERAGE
coverage:
	$(PYTHON) dv/coverage.py --out $(BUILD)/coverage --jobs $(JOBS)

# MUTATION CHECK
mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs 4

# PROOFS
formal:
	bash dv/formal/run.sh --build $(BUILD)/formal

# LAYOUT
pnr: pnr-report pnr-equivalence pnr-gates

clean:
	rm -rf $(BUILD)
