# Chindwin-NPU build and test

include tools/tools.mk

TOP        := chw_top
BUILD_DIR  ?= build
BUILDS     := rtl/chw.f rtl/chw_min.f
TEST_LIST  ?= dv/tests.list
FAST_LIST  ?= dv/tests_fast.txt
COVERAGE_LIST ?= dv/coverage/tests.txt
VENV       := $(BUILD_DIR)/venv
PY_PKGS    := onnxruntime==1.32.0 onnx==1.24.0 ml-dtypes==0.7.0 numpy==2.4.6
SELFTEST_SIG := rtl/safety/chw_selftest_sig_pkg.sv

export BUILD_DIR

.PHONY: all lint test regress cases elab coverage formal mutants fault_campaign synth pnr gls selftest_sig stuck_at clean

all: lint test elab

# Lint every shipped build with both front ends
lint:
	@for f in $(BUILDS); do \
	  echo "lint: verilator -Wall on $$f"; \
	  verilator --lint-only -Wall -f $$f --top-module $(TOP) || exit 1; \
	  echo "lint: slang on $$f"; \
	  slang -q -f $$f --top $(TOP) -Wextra -Werror || exit 1; \
	done
	@python3 dv/model/gen_selftest_sig.py --check $(SELFTEST_SIG)
	@echo "lint: clean"

# Regenerate the expected self-test signatures from the model
selftest_sig:
	python3 dv/model/gen_selftest_sig.py --out $(SELFTEST_SIG)

# Run the fast list of unit and top-level tests, as CI does
test: cases
	@dv/bin/run_tests $(TEST_LIST) $(FAST_LIST)

# Run every test of the full list, as a release must
regress: cases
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

# Line, branch and cover-point coverage of the coverage subset in Verilator, one build at a time
# on every core, since each top-level build alone fills the cores of a small machine
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_BUILD_JOBS ?= 1
export COVERAGE_OPT_REDUCED ?= -O0

coverage: cases
	@dv/coverage/run --jobs $(COVERAGE_JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) --names $(COVERAGE_LIST)

# Prove the properties of dv/formal at small sizes
formal:
	@dv/formal/run

# Run every deliberate test bug of dv/mutants/mutants.tsv against its test
mutants:
	@dv/mutants/run

# Run the large fault-injection campaign, outside CI
fault_campaign:
	@dv/bin/fault_campaign

# Synthesize the full-size design at the slow corner, or one unit of it with SYNTH_TOP
SYNTH_TOP ?= $(TOP)

synth:
	@mkdir -p $(BUILD_DIR)/synth
	@rm -f $(BUILD_DIR)/synth/*.rpt $(BUILD_DIR)/synth/*.v
	$(call SYNTH_RUN,rtl/chw.f,syn/chw_top.sdc,$(BUILD_DIR)/synth,$(SYNTH_TOP))
	@status=0; \
	python3 syn/check_synth.py $(BUILD_DIR)/synth $(SYNTH_TOP) || status=1; \
	if [ "$(SYNTH_TOP)" = "$(TOP)" ]; then \
	  python3 syn/check_copies.py $(BUILD_DIR)/synth/$(TOP).v 32 || status=1; \
	else \
	  echo "synth: copy check skipped, it needs the whole design"; \
	fi; \
	if [ $$status -ne 0 ]; then echo "synth: FAIL"; exit 1; fi; \
	echo "synth: PASS"

# Place and route each unit of the top level, then check timing, routing, equivalence and copies.
# A build is MODULE at its full size, MODULE:N at a reduced array size, or MODULE:P=V,... with the
# parameters of a sub-unit. Units past about 40,000 cells are laid out by their sub-units, and
# MODULE+SUB+... first lays out each sub-unit named as a hardened block, then the unit's own logic
# with those blocks placed in it. A block whose abstract is newer than its netlist is reused.
PNR_SPAD_BANKS := $(subst $(eval) ,,$(foreach bank,$(shell seq 0 15),+chw_spad_bank:BANK=$(bank)))
PNR_DW_LANES := $(subst $(eval) ,,$(foreach lane,$(shell seq 0 31),+chw_dw_lane:LANE=$(lane),N=32))
PNR_BUILDS ?= chw_ctrl chw_tileseq chw_array:4 chw_feed:4 \
  chw_dma_burst chw_dma_rd chw_dma_lanes chw_dma_funnel chw_dma_wr \
  chw_spad_bank chw_spad_arb chw_spad_scrub chw_spad_init \
  chw_dw_lane chw_dw_fetch chw_dw_seq chw_dw_stream chw_dw_line \
  chw_cmd chw_layer_ctl chw_safety chw_safety_steer chw_drain:4 chw_drain_hold \
  chw_post_input chw_post_ctx chw_post_slots chw_post_mulseq chw_post_step chw_post_reader chw_post_tap \
  chw_post_writer chw_post_track chw_post_lane chw_post_pool chw_post_line \
  chw_dma+chw_dma_wr+chw_dma_lanes \
  chw_spad$(PNR_SPAD_BANKS)+chw_spad_scrub \
  chw_post+chw_post_lane+chw_post_pool+chw_post_reader:N=32 \
  chw_dw$(PNR_DW_LANES)+chw_dw_fetch:N=32+chw_dw_line:N=32
PNR_CORES  ?= 4
PNR_DIR    := $(BUILD_DIR)/pnr

pnr:
	@status=0; \
	builds=$$(for build in $(PNR_BUILDS); do \
	  for block in $$(echo "$$build" | cut -s -d+ -f2- | tr '+' ' '); do echo "$$block@block"; done; \
	  echo "$$build"; \
	done); \
	for build in $$builds; do \
	  style=; case $$build in *@block) style=block; build=$${build%@block} ;; esac; \
	  blocks=$$(echo "$$build" | cut -s -d+ -f2- | tr '+' ' '); build=$${build%%+*}; \
	  block_names=$$(for block in $$blocks; do module=$${block%%:*}; values=$$(echo "$${block#$$module}" | tr 'A-Z,' 'a-z_' | tr -d ':='); \
	    printf '%s ' $$module$${values:+_$$values}; done); \
	  top=$${build%%:*}; params=$${build#$$top}; params=$${params#:}; \
	  case "$$params" in ""|*=*) ;; *) params=N=$$params ;; esac; \
	  n=$$(echo ",$$params," | sed -n 's/.*,N=\([0-9]*\),.*/\1/p'); \
	  suffix=$$(echo "$$params" | tr 'A-Z,' 'a-z_' | tr -d '='); \
	  name=$$top; if [ -n "$$style" ]; then name=$$top$${suffix:+_$$suffix}; fi; \
	  if [ -n "$$blocks" ]; then suffix=$${suffix:+$${suffix}_}hier; fi; \
	  if [ -n "$$style" ]; then suffix=$${suffix:+$${suffix}_}block; fi; \
	  dir=$$(realpath -m $(PNR_DIR)/$$top$${suffix:+_$$suffix}); \
	  stage=$$dir/flow/results/asap7/$$name/base; \
	  echo "pnr: $$top $${params:-at full size}$${style:+ as a hardened block}$${blocks:+ over hardened $$blocks} in $$dir"; \
	  rm -rf $$dir/equiv; mkdir -p $$dir || exit 1; \
	  if [ ! -f $$dir/synth/$$top.v ] || [ -n "$$(find rtl syn/chw_top.sdc tools/synth_pnr.tcl tools/synth_inputs.tcl -newer $$dir/synth/$$top.v)" ]; then \
	    printf -- '-f rtl/chw.f\n' > $$dir/chw.f; \
	    for param in $$(echo "$$params" | tr ',' ' '); do echo "-G$$param" >> $$dir/chw.f; done; \
	    if [ $$top = chw_top ] && [ -n "$$n" ] && [ $$n -lt 32 ]; then echo '-GENABLE_DEPTHWISE=0' >> $$dir/chw.f; fi; \
	    echo "pnr: synthesis, log in $$dir/synth.log"; \
	    PNR_BLACKBOXES="$$(for block in $$blocks; do echo $${block%%:*}; done | sort -u)" NUM_CORES=$(PNR_CORES) $(call PNR_SYNTH,$$dir/chw.f,syn/chw_top.sdc,$$dir/synth,$$top) > $$dir/synth.log 2>&1 || \
	      { echo "pnr: FAIL, synthesis of $$top"; status=1; continue; }; \
	  else \
	    echo "pnr: synthesized netlist up to date"; \
	  fi; \
	  awk '/ cells$$/ && !cells {cells = $$1} /DFF/ {flops += $$1} END {printf "pnr: %d cells, %d flip-flops synthesized\n", cells, flops}' $$dir/synth/cells.rpt; \
	  if [ -n "$$style" ] && [ $$stage/$$name.lef -nt $$dir/synth/$$top.v ] && \
	    [ -z "$$(find syn -type f -newer $$stage/$$name.lef)" ]; then \
	    echo "pnr: routed block and its abstract up to date, checked again"; \
	  else \
	    rm -rf $$dir/flow; mkdir -p $$stage || exit 1; \
	    sed "s/^module $$top\( *\)(/module $$name\1(/" $$dir/synth/$$top.v > $$dir/layout.v; \
	    if [ -n "$$blocks" ]; then python3 syn/name_blocks.py layout $$dir/synth/ref.v.boxes $$dir/synth/$$top.v $$dir/layout.v; fi; \
	    cp -p $$dir/layout.v $$stage/1_2_yosys.v; \
	    cp -p syn/chw_top.sdc $$stage/1_2_yosys.sdc; \
	    echo "pnr: layout, log in $$dir/flow.log"; \
	    $(call PNR_FLOW,$(CURDIR)/syn/config.mk,$$dir/flow,$$dir/layout.v,PNR_TOP=$$name NUM_CORES=$(PNR_CORES) \
	      PNR_STYLE=$$style PNR_BLOCKS="$$block_names" \
	      PNR_BLOCK_HOME=$(abspath $(PNR_DIR)) -o $$stage/1_2_yosys.v -o $$stage/1_2_yosys.sdc finish) > $$dir/flow.log 2>&1 || \
	      { echo "pnr: FAIL, layout of $$name"; status=1; continue; }; \
	  fi; \
	  if [ -n "$$style" ] && [ ! $$stage/$$name.lef -nt $$stage/6_final.odb ]; then \
	    echo "pnr: abstract of $$name, log in $$dir/abstract.log"; \
	    $(call PNR_FLOW,$(CURDIR)/syn/config.mk,$$dir/flow,$$dir/layout.v,PNR_TOP=$$name NUM_CORES=$(PNR_CORES) \
	      PNR_STYLE=$$style do-generate_abstract) > $$dir/abstract.log 2>&1 || \
	      { echo "pnr: FAIL, abstract of $$name"; status=1; }; \
	  fi; \
	  python3 syn/check_pnr.py $$dir/flow/reports/asap7/$$name/base || status=1; \
	  sed "s/^module $$name\( *\)(/module $$top\1(/" $$stage/6_final.v > $$dir/final.v; \
	  if [ -n "$$blocks" ]; then python3 syn/name_blocks.py synthesis $$dir/synth/ref.v.boxes $$dir/final.v $$dir/final.v; fi; \
	  NUM_CORES=$(PNR_CORES) $(call EQUIV,$$dir/synth/ref.v,$$dir/final.v,$$dir/synth/stages,$$dir/equiv,$$top) || status=1; \
	  case $$top in \
	    chw_array|chw_feed|chw_dw|chw_dw_stream|chw_top) \
	      unit=$${top#chw_}; if [ -n "$$blocks" ] && [ $$top = chw_dw ]; then unit=dw_stream; fi; \
	      python3 syn/check_copies.py $$stage/6_final.v $${n:-32} $$unit || status=1 ;; \
	    *) echo "pnr: no copy check for $$top, whose registers syn/check_copies.py does not name" ;; \
	  esac; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; exit 1; fi; \
	echo "pnr: PASS"

# Run the smoke test on the synthesized netlist of the N = 4 build without the depthwise engine,
# from unknown values and from a random two-state start
GLS_MAX_CYCLES ?= 20000

gls:
	@dir=$$(realpath -m $(PNR_DIR)/chw_top_n4); \
	if [ ! -f $$dir/synth/chw_top.v ] || [ -n "$$(find rtl syn/chw_top.sdc tools/synth_pnr.tcl tools/synth_inputs.tcl -newer $$dir/synth/chw_top.v)" ]; then \
	  mkdir -p $$dir; printf -- '-f rtl/chw.f\n-GN=4\n-GENABLE_DEPTHWISE=0\n' > $$dir/chw.f; \
	  echo "gls: synthesis of N = 4, log in $$dir/synth.log"; \
	  NUM_CORES=$(PNR_CORES) $(call PNR_SYNTH,$$dir/chw.f,syn/chw_top.sdc,$$dir/synth,chw_top) > $$dir/synth.log 2>&1 || \
	    { echo "gls: FAIL, synthesis"; exit 1; }; \
	fi; \
	status=0; \
	dv/gls/run $$dir/synth/chw_top.v $(BUILD_DIR)/gls/unknown smoke 1 +max_cycles=$(GLS_MAX_CYCLES) || status=1; \
	dv/gls/run --random-init 1 $$dir/synth/chw_top.v $(BUILD_DIR)/gls/random smoke 1 +max_cycles=$(GLS_MAX_CYCLES) || status=1; \
	if [ $$status -ne 0 ]; then echo "gls: FAIL"; exit 1; fi; \
	echo "gls: PASS"

# Stuck-at coverage of the self-test on the synthesized PE and voter netlists, outside CI
STUCK_PYTHON    ?= python3.13
STUCK_VENV      := $(BUILD_DIR)/venv-stuck
STUCK_PKGS      := kyupy==0.0.6 numba==0.68.1 numpy==2.5.5
STUCK_PE_SAMPLE ?= 0
STUCK_WORKERS   ?= 4
STUCK_DIR       := $(BUILD_DIR)/stuck
STUCK_RUN       := NUMBA_CACHE_DIR=$(STUCK_DIR)/numba $(STUCK_VENV)/bin/python dv/stuck/stuck_at.py \
                   --workers $(STUCK_WORKERS)

$(STUCK_VENV)/bin/python:
	$(STUCK_PYTHON) -m venv $(STUCK_VENV)
	$(STUCK_VENV)/bin/pip install -q $(STUCK_PKGS)

stuck_at: $(STUCK_VENV)/bin/python
	@mkdir -p $(STUCK_DIR)
	$(call SYNTH_SMALL,chw_pe,dv/stuck/pe.f,$(STUCK_DIR)/chw_pe.v)
	$(call SYNTH_SMALL,chw_st_pe_tail,dv/stuck/pe_tail.f,$(STUCK_DIR)/chw_pe_tail.v)
	$(call SYNTH_SMALL,chw_drain_vote,dv/stuck/vote.f,$(STUCK_DIR)/chw_drain_vote.v)
	tools/sim dv/stuck/capture.f 1 +capture_pe=$(STUCK_DIR)/pe_vectors.txt \
	  +capture_tail=$(STUCK_DIR)/pe_tail_vectors.txt \
	  +capture_vote=$(STUCK_DIR)/vote_vectors.txt > $(STUCK_DIR)/capture.log
	@status=0; \
	$(STUCK_RUN) $(STUCK_DIR)/chw_pe.v $(STUCK_DIR)/pe_vectors.txt --sample $(STUCK_PE_SAMPLE) \
	  --seed 1 --undetected $(STUCK_DIR)/pe_undetected.txt || status=1; \
	$(STUCK_RUN) $(STUCK_DIR)/chw_pe_tail.v $(STUCK_DIR)/pe_tail_vectors.txt --sample $(STUCK_PE_SAMPLE) \
	  --seed 1 --undetected $(STUCK_DIR)/pe_tail_undetected.txt || status=1; \
	$(STUCK_RUN) $(STUCK_DIR)/chw_drain_vote.v $(STUCK_DIR)/vote_vectors.txt \
	  --undetected $(STUCK_DIR)/vote_undetected.txt || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
