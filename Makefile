# =============================================================================
# Makefile : Dalian-DSP lint, elaboration, tests and mutants
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
RUN_JOBS   ?= $(JOBS)
SEED       ?= 1
export TMPDIR := /tmp

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

# -----------------------------------------------------------------------------
# Simulation flags
# -----------------------------------------------------------------------------
# The slow files (initial and settle code, run once) compile at -O0, because
# gcc spent over half an hour at -O1 on one of them in the coverage build.
# -Wno-fatal would also let an elaboration-time $error through, so the
# parameter and latency checks are made errors again.
# OPT_FAST sets the level of the per-cycle code. The reduced-build mutant
# unit rows build it at -O0, because their compile costs far more than the
# short run.
OPT_FAST_LEVEL ?= -O1
VSIM_FLAGS := --binary -j $(JOBS) --assert --timing --x-assign unique --x-initial unique \
              -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style -O2 -CFLAGS -w \
              -MAKEFLAGS OPT_FAST=$(OPT_FAST_LEVEL) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
VRUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# Verilator's generated makefiles prefix every compile with OBJCACHE. The
# mutant copies differ from each other in one statement, so their objects are
# looked up with the copy's own path left out of the hash. Without ccache the
# builds run uncached and give the same results.
CCACHE     ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE         := $(CCACHE)
export CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# COVERAGE=1 instruments every simulation build, and each run leaves its
# coverage.dat beside its log for make coverage-report
COVERAGE   ?= 0
export COVERAGE
ifeq ($(COVERAGE),1)
VSIM_FLAGS += --coverage-line --coverage-toggle --coverage-user
endif

.PHONY: all lint elab test formal mutants targets coverage coverage-report clean penalty penalty-target \
        penalty-16qam penalty-64qam penalty-target-16qam penalty-target-64qam penalty-64qam-200-ppm \
        rest-loss track-study model-bps
all: lint elab test mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on both builds
# -----------------------------------------------------------------------------
LINT_BUILDS := full reduced

lint: $(addprefix lint-,$(LINT_BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/dl_$*.f -f rtl/dl_sva.f --top-module dl_top
	$(SLANG) --quiet -f rtl/dl_$*.f -f rtl/dl_sva.f --top dl_top

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the design and checks its structure
# -----------------------------------------------------------------------------
# The full build needs over 12 GB and 20 minutes in Yosys, so CI elaborates
# the reduced build, which holds every unit; `make elab-full` runs the other.
elab: elab-reduced

elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -m slang -l $(BUILD)/elab/$*.log \
	  -p "read_slang --unroll-limit 1000000 -f rtl/dl_$*.f --top dl_top; script syn/elab.ys"

# -----------------------------------------------------------------------------
# Unit testbenches: dv/unit/<name>/tb.f lists the build and the testbench
# files, the top module is tb_<name>, and an optional check.py compares
# the recorded vectors with the model.
# -----------------------------------------------------------------------------
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(BUILD)/unit/$* -f dv/unit/$*/tb.f \
	  --top-module tb_$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	cd $(BUILD)/unit/$* && ./sim $(VRUN_FLAGS) +outdir=. > run.log 2>&1; rc=$$?; \
	  tail -5 run.log; exit $$rc
	@if [ -f dv/unit/$*/check.py ]; then \
	  $(PYTHON) dv/unit/$*/check.py $(BUILD)/unit/$*; fi

# -----------------------------------------------------------------------------
# Top-level tests: one testbench per build, the test chosen by plusarg
# -----------------------------------------------------------------------------
# The C++ files stay ungrouped, so that dv/top/coroutines.mk can compile the
# testbench coroutines at -O0 and the rest spreads evenly over the jobs
TOP_FLAGS  := --output-groups 0 -MAKEFLAGS "-f $(CURDIR)/dv/top/coroutines.mk"

top-build-%:
	@mkdir -p $(BUILD)/top_$*
	$(VERILATOR) $(VSIM_FLAGS) $(TOP_FLAGS) -Mdir $(BUILD)/top_$* -f dv/top/$*.f \
	  --top-module tb_top -o sim > $(BUILD)/top_$*/build.log 2>&1 || \
	  { tail -40 $(BUILD)/top_$*/build.log; exit 1; }

# -----------------------------------------------------------------------------
# Model self-tests
# -----------------------------------------------------------------------------
model-pytest:
	cd dv/model && $(PYTHON) -m pytest -q tests

# Blind phase search word lengths against the floating-point search
model-bps:
	cd dv/model && $(PYTHON) qam_float.py --fmt 16qam --linewidth 1e-4 --variants
	cd dv/model && $(PYTHON) qam_float.py --fmt 64qam --linewidth 2e-5 --variants
	cd dv/model && $(PYTHON) qam_float.py --fmt 64qam --linewidth 0 --phase 25.7 --variants

# -----------------------------------------------------------------------------
# Penalty of the bit-true model against the floating-point model (full build)
# -----------------------------------------------------------------------------
penalty:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --ebn0 7

penalty-target:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --target --ebn0 7 8

# Stage attribution of the QAM formats on the link of their penalty target
penalty-16qam:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --fmt 16qam --mu 11 --ebn0 11

penalty-64qam:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --fmt 64qam --mu 11 --ebn0 16.5

# The QAM formats run without frequency offset, at step shift 11
penalty-target-16qam:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --target --fmt 16qam --mu 11 --ebn0 10.5 12

penalty-target-64qam:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --target --fmt 64qam --mu 11 --ebn0 15.5 17.5

# 64QAM at 2.0 samples per symbol with the sample clock 100 ppm fast. The
# floating-point timing loop interpolates with a windowed sinc, so the cubic
# kernel is not part of the reference.
penalty-64qam-200-ppm:
	$(PYTHON) dv/model/penalty.py --dir $(BUILD)/penalty --impaired --target --fmt 64qam --mu 11 \
	  --ppm 100 --kernel sinc --ebn0 15.5 17.5

# Full-build BER at rest by cause: step shift, update delay, CPR window, DD-LMS
rest-loss:
	$(PYTHON) scripts/rest_loss.py --dir $(BUILD)/rest_loss --bit-true --jobs 2

# BER rise of the bit-true equalizer loop at 100 krad/s by update delay, step
# shift and gradient normalization
track-study:
	cd dv/unit/eq && $(PYTHON) track_ber.py --study

# -----------------------------------------------------------------------------
# Regression: dv/tests.txt lists every test with its expected outcome
# -----------------------------------------------------------------------------
# TIDY=1 deletes each test's large recordings once it has finished. RUN_JOBS
# bounds the top-level rows, which only run a built testbench and the model,
# and JOBS every row that builds.
TIDY       ?= 0
export TIDY

test:
	$(PYTHON) scripts/run_tests.py --list dv/tests.txt --build $(BUILD) --jobs $(JOBS) --run-jobs $(RUN_JOBS) \
	  $(if $(filter 1,$(TIDY)),--tidy)

formal:
	$(PYTHON) scripts/run_tests.py --list dv/formal/proofs.txt --build $(BUILD) --jobs $(JOBS) --timeout 3600

# -----------------------------------------------------------------------------
# Coverage: the unit and top-level tests of dv/tests.txt, instrumented
# -----------------------------------------------------------------------------
COV_BUILD  ?= $(BUILD)/cov

coverage:
	$(MAKE) --no-print-directory test BUILD=$(COV_BUILD) COVERAGE=1
	$(MAKE) --no-print-directory coverage-report COV_BUILD=$(COV_BUILD)

coverage-report:
	$(PYTHON) scripts/coverage_report.py --build $(COV_BUILD) --jobs $(JOBS)

mutants:
	$(PYTHON) scripts/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

print-vsim-flags:
	@echo $(VSIM_FLAGS)

# Full-build latency and tracking measurements, outside the per-landing CI
targets:
	$(PYTHON) scripts/run_tests.py --list dv/targets.txt --build $(BUILD) --jobs $(JOBS) --timeout 3600
include syn/synth.mk
include syn/pnr.mk
