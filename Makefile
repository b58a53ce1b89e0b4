# =============================================================================
# Makefile : lint, elaboration and test entry points
# =============================================================================

BUILDS     := test pnr load sweep full
TOP        := hmb_top
BUILD_DIR  := build
VENV       := $(BUILD_DIR)/venv
PYTHON     := $(CURDIR)/$(VENV)/bin/python
HOST_PY    := python3

VERILATOR  := verilator
SLANG      := slang
YOSYS      := yosys
VERIBLE    := verible-verilog-format

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# The generated build packages follow the generator's layout, not Verible's.
FORMAT_SOURCES = $(sort $(filter-out rtl/build/%,$(shell find rtl -name '*.sv')))

# One pytest worker per test file where pytest-xdist is installed
TEST_FILES   = $(wildcard dv/model/test_*.py dv/tests/test_*.py dv/units/*/test_*.py)
TEST_WORKERS = $(shell $(PYTHON) -c "import xdist" > /dev/null 2>&1 && \
                 echo "-n $(words $(TEST_FILES)) --dist loadfile")
TEST_CMD     = $(PYTHON) -m pytest $(TEST_WORKERS) --durations=25 dv/tests dv/model dv/units

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG     := $(addprefix lint-slang-,$(BUILDS))
ELAB           := $(addprefix elab-,$(BUILDS))

.PHONY: help lint lint-verilator lint-slang lint-sva lint-format format elab elab-x test venv clean \
	$(LINT_VERILATOR) $(LINT_SLANG) $(ELAB)

help:
	@echo "Targets:"
	@echo "  lint      Verilator -Wall and slang on every build, SVA checkers, Verible format check"
	@echo "  elab      Yosys elaboration of every build, no latch, loop, undriven or multiple driver,"
	@echo "            and no x constant reaching a cell in the pnr build"
	@echo "  elab-x    the x constant check on every build, outside CI"
	@echo "  test      testbench regression ($(TEST_CMD))"
	@echo "  coverage  line, branch and cover point report of the last make test"
	@echo "  format    rewrite the RTL in Verible format"
	@echo "  venv      Python environment in $(VENV) from dv/requirements.txt"
	@echo "  clean     remove $(BUILD_DIR)"
	@echo "Builds: $(BUILDS)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-sva lint-format pnr-lint

lint-verilator: $(LINT_VERILATOR)

lint-slang: $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/hmb.vlt -f rtl/hmb_$*.f

$(LINT_SLANG): lint-slang-%:
	$(SLANG) -f rtl/lint/slang.f --top $(TOP) -f rtl/hmb_$*.f

# bound checkers on the test build
lint-sva:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/hmb.vlt -f rtl/hmb_test.f -f rtl/hmb_sva.f
	$(SLANG) -f rtl/lint/slang.f --top $(TOP) -f rtl/hmb_test.f -f rtl/hmb_sva.f

# --inplace is required for a file list, --verify keeps the files untouched
lint-format:
	$(VERIBLE) --verify --inplace --failsafe_success=false $(FORMAT_SOURCES)

format:
	$(VERIBLE) --inplace --failsafe_success=false $(FORMAT_SOURCES)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(ELAB)

# The x constant check runs on the pnr build here and on every build under
# make elab-x, outside CI, because it takes close to an hour on the test build.
X_CHECK_BUILDS := pnr
ELAB_X         := $(addprefix elab-x-,$(BUILDS))

elab-x: $(ELAB_X)

$(ELAB): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	HMB_BUILD=$* HMB_ELAB_OUT=$(BUILD_DIR)/elab HMB_X_CHECK=$(if $(filter $*,$(X_CHECK_BUILDS)),1,0) \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl

$(ELAB_X): elab-x-%:
	@mkdir -p $(BUILD_DIR)/elab
	HMB_BUILD=$* HMB_ELAB_OUT=$(BUILD_DIR)/elab HMB_X_CHECK=1 \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/x-$*.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
# Builds and simulators take their slots from make's job server, or from
# HMB_JOBS slots of their own without one.
test:
	@$(PYTHON) -c "import xdist" 2> /dev/null || \
	  echo "pytest-xdist is not installed, so the test files run one after another"
	$(TEST_CMD)

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	$(HOST_PY) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

clean:
	rm -rf $(BUILD_DIR)

# Testbench makefiles set TEST_CMD or add their own targets.
-include $(wildcard dv/*.mk)
-include dv/formal/formal.mk
-include syn/synth.mk
-include syn/pnr.mk
