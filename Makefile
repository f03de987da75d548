# Chindwin-NPU build and test

include tools/tools.mk

TOP        := chw_top
BUILD_DIR  ?= build
BUILDS     := rtl/chw.f rtl/chw_min.f
TEST_LIST  ?= dv/tests.list
VENV       := $(BUILD_DIR)/venv
PY_PKGS    := onnxruntime==1.32.0 onnx==1.24.0 ml-dtypes==0.7.0 numpy==2.4.6

export BUILD_DIR

.PHONY: all lint test cases elab mutants fault_campaign synth clean

all: lint test elab

# Lint every shipped build with both front ends
lint:
	@for f in $(BUILDS); do \
	  echo "lint: verilator -Wall on $$f"; \
	  verilator --lint-only -Wall -f $$f --top-module $(TOP) || exit 1; \
	  echo "lint: slang on $$f"; \
	  slang -q -f $$f --top $(TOP) -Wextra -Werror || exit 1; \
	done
	@echo "lint: clean"

# Run the unit and top-level tests
test: cases
	@dv/bin/run_tests $(TEST_LIST)

# Build the Python environment for the independent check
$(VENV)/bin/python:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q $(PY_PKGS)

# Generate the independent ONNX cases
cases: $(VENV)/bin/python
	$(VENV)/bin/python dv/onnx/gen_cases.py --out $(BUILD_DIR)/dv/cases --seed 1

# Check every build in the synthesis front end
elab:
	@for f in $(BUILDS); do \
	  echo "elab: $$f"; \
	  $(call ELAB_CHECK,$(TOP),$$f) || exit 1; \
	done
	@echo "elab: clean"

# Run every deliberate test bug of dv/mutants/mutants.tsv against its test
mutants:
	@dv/mutants/run

# Run the large fault-injection campaign, outside CI
fault_campaign:
	@dv/bin/fault_campaign

# Synthesize the full-size design at the slow corner
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(call SYNTH_RUN,rtl/chw.f,syn/chw_top.sdc,$(BUILD_DIR)/synth)
	python3 syn/check_copies.py $(BUILD_DIR)/synth/chw_top.v 32

clean:
	rm -rf $(BUILD_DIR)
