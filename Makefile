# Chindwin-NPU build and test

include tools/tools.mk

TOP        := chw_top
BUILD_DIR  ?= build
BUILDS     := rtl/chw.f rtl/chw_min.f
TEST_LIST  ?= dv/tests.list

export BUILD_DIR

.PHONY: all lint test elab mutants synth clean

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
test:
	@dv/bin/run_tests $(TEST_LIST)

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

# Synthesize the full-size design at the slow corner
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(call SYNTH_RUN,rtl/chw.f,syn/chw_top.sdc,$(BUILD_DIR)/synth)

clean:
	rm -rf $(BUILD_DIR)
