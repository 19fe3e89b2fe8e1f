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

.PHONY: all lint test test-model test-msm test-upsets test-upsets-ntt test-ntt sweep sweep-ntt rate-ntt upsets upsets-ntt elab elab-ntt lint-ntt formal mutants coverage coverage-msm coverage-ntt coverage-msm-all pnr curves-check ntt-fields-check lint-verilator lint-slang clean

all: lint test elab

# LINT
lint: curves-check lint-verilator lint-slang lint-ntt

curves-check:
	$(PYTHON) dv/model/gen_curves.py --check

ntt-fields-check:
	$(PYTHON) dv/model/gen_ntt_fields.py --check

lint-verilator: lint-verilator-gv_msm lint-verilator-gv_msm_f96

lint-slang: lint-slang-gv_msm lint-slang-gv_msm_f96

lint-ntt: ntt-fields-check lint-verilator-gv_ntt lint-verilator-gv_ntt_f64 lint-slang-gv_ntt lint-slang-gv_ntt_f64

# One target per build and linter, so that make -j runs them side by side
LINT_TOPS := gv_msm gv_msm_f96 gv_ntt gv_ntt_f64
LINT_F_gv_msm := $(RTL_F)
LINT_F_gv_msm_f96 := $(RTL_F) syn/gv_msm_f96.sv
LINT_F_gv_ntt := $(NTT_F)
LINT_F_gv_ntt_f64 := $(NTT_F) syn/gv_ntt_f64.sv
VERILATOR_LINTS := $(addprefix lint-verilator-,$(LINT_TOPS))
SLANG_LINTS := $(addprefix lint-slang-,$(LINT_TOPS))
.PHONY: $(VERILATOR_LINTS) $(SLANG_LINTS)

$(VERILATOR_LINTS): lint-verilator-%:
	verilator --lint-only -Wall $(LINT_INC) rtl/lint.vlt -F $(LINT_F_$*) --top-module $*

$(SLANG_LINTS): lint-slang-%:
	slang -q $(LINT_INC) -F $(LINT_F_$*) --top $*

# SIMULATION
# The parts of test are independent, so make -j runs them side by side
test: test-model test-msm test-upsets test-upsets-ntt test-ntt

test-model:
	$(PYTHON) -m pytest -q dv/model

test-msm:
	$(PYTHON) dv/run_tests.py --suite ci --jobs $(JOBS) --out $(BUILD)/tests

test-upsets:
	$(PYTHON) dv/upsets.py --trials 20 --jobs $(JOBS) --out $(BUILD)/upsets20

test-upsets-ntt:
	$(PYTHON) dv/upsets.py --plan ntt --trials 20 --jobs $(JOBS) --out $(BUILD)/upsets_ntt20

upsets:
	$(PYTHON) dv/upsets.py --trials 1000 --jobs $(JOBS) --out $(BUILD)/upsets

upsets-ntt:
	$(PYTHON) dv/upsets.py --plan ntt --trials 1000 --jobs $(JOBS) --out $(BUILD)/upsets_ntt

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
# gv_ntt's coverage cases carry the suite ntt-cov, and the whole ntt suite stands in until one does
NTT_COV_SUITE := $(if $(shell grep -l '"ntt-cov"' dv/tests/cases/*.json),ntt-cov,ntt)

coverage: coverage-msm coverage-ntt

coverage-msm:
	$(PYTHON) dv/coverage.py --block msm --suite cov --out $(BUILD)/coverage --jobs $(JOBS)

coverage-ntt:
	$(PYTHON) dv/coverage.py --block ntt --suite $(NTT_COV_SUITE) --out $(BUILD)/coverage_ntt --jobs $(JOBS)

# Every ci case under coverage, and the fewest builds that reach all it reached
coverage-msm-all:
	$(PYTHON) dv/coverage.py --block msm --suite ci --out $(BUILD)/coverage_all --jobs $(JOBS)
	$(PYTHON) dv/coverage.py --block msm --suite ci --out $(BUILD)/coverage_all --select

# MUTATION CHECK
mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(JOBS)

# PROOFS
formal:
	bash dv/formal/run.sh --build $(BUILD)/formal

# LAYOUT
pnr: pnr-report pnr-equivalence pnr-gates

clean:
	rm -rf $(BUILD)
