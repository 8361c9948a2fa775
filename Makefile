# ============================================================================
# Makefile : Lint, elaboration, tests and generated tables
# ============================================================================

SHELL := /bin/bash

# Builds as LANES-DEPTH-CLASSES, the default first
BUILDS      ?= 16-256-4 4-256-4 8-256-4 16-64-4 16-128-4 16-256-1 16-256-2 16-256-3
ELAB_BUILDS ?= 16-256-4
BUILD_DIR   ?= build
JOBS        ?= $(shell n=$$(nproc); echo $$((n < 8 ? n : 8)))
SV_FILES    := $(shell find rtl dv -name '*.sv' | sort)

# The wrappers and packages stand in until the top level exists
ifeq ($(wildcard rtl/top/jj_dll.sv),)
LINT_RUNS := wrappers
ELAB_RUNS := wrappers
else
LINT_RUNS := $(BUILDS)
ELAB_RUNS := $(ELAB_BUILDS)
endif

.PHONY: lint elab test tables format model synth pnr

# ============================================================================
# Checks run by CI
# ============================================================================

lint: $(addprefix lint-,$(LINT_RUNS))

lint-%:
	scripts/lint.sh $*

elab: $(addprefix elab-,$(ELAB_RUNS))

elab-%:
	BUILD_DIR=$(BUILD_DIR) scripts/elab.sh $*

test:
	JJ_BUILD_DIR=$(BUILD_DIR)/sim python3 -m pytest -n $(JOBS) --junitxml=$(BUILD_DIR)/pytest.xml dv

# ============================================================================
# Other targets
# ============================================================================

tables:
	python3 scripts/gen_tables.py
	git diff --exit-code -- rtl/common/jj_tables_pkg.sv

# With --verify, --inplace only allows several files and writes nothing
format:
	verible-verilog-format --verify --inplace --indentation_spaces 2 $(SV_FILES)

ifneq ($(wildcard model/Makefile.inc),)
include model/Makefile.inc
else
model:
	@echo "make model: model/Makefile.inc is not written yet" >&2; exit 1
endif

synth pnr:
	@echo "make $@: not built yet" >&2; exit 1
