SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
.DEFAULT_GOAL := all

TOP          ?= mrw_top
RTL_F        ?= rtl/mrw.f
BUILD        ?= build
TESTS        ?= dv/tests/tests.txt
TB_DIR       ?= dv
C_LIST       ?= dv/model/model.f
JOBS         ?= $(shell nproc)
VLT_WAIVERS  ?= rtl/lint/verilator.vlt

# Parameter corners linted besides the default build, one corner a word. Together
# with the default build they take every parameter to its minimum, default and
# maximum, and odd takes each to a value that is not a power of two. Every corner
# is linted in the flop build and in the macro build, whose RAM wrapper tiles
# each bank size differently.
LINT_CORNERS ?= min max odd wide
CORNER_min   := -GNUM_CH=1 -GLANES_PER_CH=1 -GTAPS_PER_UI=32 -GNUM_FSP=2
CORNER_max   := -GNUM_CH=4 -GLANES_PER_CH=4 -GTAPS_PER_UI=256 -GNUM_FSP=8
CORNER_odd   := -GNUM_CH=3 -GLANES_PER_CH=3 -GTAPS_PER_UI=100 -GNUM_FSP=5
CORNER_wide  := -GNUM_CH=1 -GLANES_PER_CH=4 -GTAPS_PER_UI=256 -GNUM_FSP=2

include tools/flow.mk

.PHONY: all lint test elab synth pnr mutants check-files check-tools versions clean

all: lint test elab

# FILE AND TOOL CHECKS
check-files:
	@for f in $(RTL_F) $(VLT_WAIVERS) $(RAM_MODELS); do \
	  [ -f "$$f" ] || { echo "error: $$f does not exist" >&2; exit 1; }; done
	@missing=0; while read -r f || [ -n "$$f" ]; do \
	  case "$$f" in ''|'#'*|+*|-*) continue;; esac; \
	  [ -f "$$f" ] || { echo "error: $$f, listed in $(RTL_F), does not exist" >&2; missing=1; }; \
	done < $(RTL_F); [ $$missing -eq 0 ]

check-tools: check-flow-tools
	@$(call require_tool,$(VERILATOR))
	@$(call require_tool,slang)
	@$(call require_tool,python3)
	@$(call require_tool,make)
	@$(call require_tool,g++)
	@$(call require_tool,verible-verilog-format)

# LINT
lint: check-files
	@$(call require_tool,$(VERILATOR))
	@$(call require_tool,slang)
	@echo "lint: $(TOP), default build"
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(RTL_F) --top-module $(TOP)
	slang -q -Werror -f $(RTL_F) --top $(TOP)
	@echo "lint: $(TOP), macro build"
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) +define+MRW_MACROS $(RAM_MODELS) -f $(RTL_F) --top-module $(TOP)
	slang -q -Werror -D MRW_MACROS $(RAM_MODELS) -f $(RTL_F) --top $(TOP)
	@for corner in $(LINT_CORNERS); do \
	  case $$corner in \
	    min) params="$(CORNER_min)";; \
	    max) params="$(CORNER_max)";; \
	    odd) params="$(CORNER_odd)";; \
	    wide) params="$(CORNER_wide)";; \
	    *) echo "error: unknown lint corner $$corner" >&2; exit 1;; \
	  esac; \
	  echo "lint: $(TOP), corner $$corner"; \
	  $(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f $(RTL_F) --top-module $(TOP) $$params; \
	  slang -q -Werror -f $(RTL_F) --top $(TOP) $$params; \
	  echo "lint: $(TOP), corner $$corner, macro build"; \
	  $(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) +define+MRW_MACROS $(RAM_MODELS) -f $(RTL_F) \
	    --top-module $(TOP) $$params; \
	  slang -q -Werror -D MRW_MACROS $(RAM_MODELS) -f $(RTL_F) --top $(TOP) $$params; \
	done
	@echo "lint: clean"

# SIMULATION TESTS
# The Verilator models are built with coverage and shared with the coverage target,
# which takes the data of the vlt runs from build/test instead of running them again.
# Runs start longest first, by the times of the last run in the same output folder.
VLT_MODELS        ?= $(BUILD)/vlt
VLT_COVERAGE_OPTS ?= --coverage-line --coverage-user dv/coverage/verilator.vlt

test: check-files check-sim-tool
	@$(call require_tool,python3)
	@$(call require_tool,$(VERILATOR))
	python3 tools/run_tests.py --tests $(TESTS) --c-list $(C_LIST) --rtl-f $(RTL_F) \
	  --tb-dir $(TB_DIR) --models $(VLT_MODELS) --vlt-opts "$(VLT_COVERAGE_OPTS)" \
	  --times $(BUILD)/test/run_times.txt \
	  --out $(BUILD)/test --jobs $(JOBS)

# ELABORATION
elab: flow-elab flow-elab-macros

flow-elab flow-elab-macros: check-files

# SYNTHESIS
synth: check-files flow-synth

# GATE-LEVEL TESTS
# The netlist of make synth on the cell models, four-state from unknown values: one training
# of a set point checked against the reference model, and every output known after reset.
# gatelevel-sim runs both on the netlist already in build/synth.
GL_OUT   ?= $(BUILD)/gatelevel
GL_SEED  ?= 1
GL_TESTS ?= gate_train:mrw_tb:dv/mrw_gl_tb.f reset_x:mrw_reset_x_tb:dv/mrw_reset_x_tb.f

.PHONY: gatelevel gatelevel-sim
gatelevel: synth
	$(MAKE) --no-print-directory gatelevel-sim

gatelevel-sim: check-files check-sim-tool
	@mkdir -p $(GL_OUT)
	@c_files=$$(grep -Ev '^[[:space:]]*(#|$$)' $(C_LIST) | tr '\n' ' '); failed=0; \
	for entry in $(GL_TESTS); do \
	  IFS=: read -r name tb list <<< "$$entry"; \
	  log=$(GL_OUT)/$$name.log; start=$$(date +%s.%N); \
	  set +e; $(MAKE) --no-print-directory gl-sim-run TB=$$tb GL_TB_F=$$list NAME=$$name \
	    SEED=$(GL_SEED) LOG=$$log C_FILES="$$c_files" > $(GL_OUT)/$$name.make.log 2>&1; rc=$$?; set -e; \
	  seconds=$$(awk -v a=$$start -v b=$$(date +%s.%N) 'BEGIN { printf "%.1f", b - a }'); \
	  [ -f $$log ] || cp $(GL_OUT)/$$name.make.log $$log; \
	  cycles=$$(sed -n 's/^simulated cycles: \([0-9]*\)$$/\1/p' $$log | tail -1); \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; then \
	    result=PASS; else result=FAIL; failed=1; fi; \
	  rate=$$(awk -v c="$$cycles" -v s=$$seconds 'BEGIN { print (c == "" || s <= 0) ? "?" : int(c / s) }'); \
	  echo "gatelevel: $$name $$result, $${cycles:-?} cycles in $$seconds s with the build, $$rate cycles/s"; \
	  if [ $$result = FAIL ]; then tail -20 $$log; fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "gatelevel: FAILED, logs in $(GL_OUT)" >&2; exit 1; }
	@echo "gatelevel: passed, logs in $(GL_OUT)"

# PLACE AND ROUTE
# The default build is too large to lay out whole, so its units are laid out apart,
# each at the default parameters, the trim store with its shadow banks on the SRAM
# macros. A build is the top module, the expected macro count and any parameters.
# Each runs synthesis, the layout flow, the report check and the equivalence check of
# the routed netlist, and the builds run one after another. Runs outside CI, and
# `make -k pnr` goes on to the next build after a failure.
PNR_BUILDS          ?= safe dfi filter recovery store regs engine driver
PNR_BUILD_safe      := mrw_safe_state 0
PNR_BUILD_dfi       := mrw_dfi_ctrl 0
PNR_BUILD_filter    := mrw_rsp_filter 0
PNR_BUILD_recovery  := mrw_recovery 0
PNR_BUILD_store     := mrw_trim_store 2
PNR_BUILD_regs      := mrw_apb_regs 0
PNR_BUILD_engine    := mrw_train_engine 0
PNR_BUILD_driver    := mrw_trim_driver 0

pnr: check-files $(addprefix pnr-,$(PNR_BUILDS))

# FORMAL
# The SymbiYosys tasks of dv/formal/proofs.txt, one result line each. Any task
# that fails, is undecided or runs past its time limit fails the target. In CI the
# proofs share the machine with the test and coverage runs, where the lockstep proof
# ran past 540 s and took about 20 minutes beside the centring runs, so one task
# may take 2,400 s.
FORMAL_LIST    ?= dv/formal/proofs.txt
FORMAL_TIMEOUT ?= 2400

.PHONY: formal
formal: check-files
	@$(call require_tool,sby)
	@$(call require_tool,yosys)
	@$(call require_tool,yosys-abc)
	@$(call require_tool,python3)
	TMPDIR=/tmp python3 dv/formal/run_formal.py --list $(FORMAL_LIST) --out $(BUILD)/formal \
	  --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT)

# MUTANTS
# The deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of rtl/
mutants: check-files check-sim-tool
	@$(call require_tool,python3)
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --dispositions dv/mutants/dispositions.tsv \
	  --out $(BUILD)/mutants --jobs $(JOBS)

# CENTRING STATISTIC
# Seeded channels trained on the full top level, split across parallel runs, with the
# trained words compared with the true centres of the C channel routine. The full
# measurement of 200 channels is run for a release. CI runs the first
# CENTERING_CI_RUNS runs of it against the same 95% bar, which one more missed channel
# fails.
CENTERING_RUNS    ?= 100
CENTERING_CI_RUNS ?= 16
CENTERING_FLAGS   ?=

.PHONY: centering centering-ci
centering: check-files check-sim-tool
	@$(call require_tool,python3)
	python3 dv/scripts/centering.py --runs $(CENTERING_RUNS) --c-list $(C_LIST) --rtl-f $(RTL_F) \
	  --tb-dir $(TB_DIR) --out $(BUILD)/centering --jobs $(JOBS) $(CENTERING_FLAGS)

centering-ci: check-files check-sim-tool
	@$(call require_tool,python3)
	python3 dv/scripts/centering.py --runs $(CENTERING_CI_RUNS) --c-list $(C_LIST) --rtl-f $(RTL_F) \
	  --tb-dir $(TB_DIR) --out $(BUILD)/centering-ci --jobs $(JOBS) $(CENTERING_FLAGS)

# DRIFT RESIDUAL AT TAPS_PER_UI 256
# Seeded drift_residual runs of the largest build with the specification's scan settings
# for TAPS_PER_UI 256, the write DQ and oscillator steps trained. Each run trains under a
# drift of 1 tap per 20,000 cycles and then tracks it for 400,000 cycles. The target fails
# when a write DQ or gate residual exceeds 3 taps in any run, or a run fails on another
# check or gives no figures. Runs outside CI, at about three minutes of processor time
# a run in the simulator.
DRIFT_RUNS     ?= 32
DRIFT_PARAMS   ?= NUM_CH=4 LANES_PER_CH=4 TAPS_PER_UI=256 NUM_FSP=8
DRIFT_PLUSARGS ?= +STEPS=a0 +PASSES=7 +COARSE_STEP=32 +MIN_RUN=16
DRIFT_FLAGS    ?=

.PHONY: drift-residual
drift-residual: check-files check-sim-tool
	@$(call require_tool,python3)
	python3 dv/scripts/drift_residual.py --runs $(DRIFT_RUNS) --params "$(DRIFT_PARAMS)" \
	  --plusargs "$(DRIFT_PLUSARGS)" --c-list $(C_LIST) --rtl-f $(RTL_F) --tb-dir $(TB_DIR) \
	  --out $(BUILD)/drift_residual --jobs $(JOBS) $(DRIFT_FLAGS)

# COVERAGE
# Line, branch and cover-point coverage of the RTL under Verilator, over every line of
# the test list whose testbench and parameter set has a vlt line, except the
# macro-build lines (see the coverage notes). Cover points of the checkers that are
# never hit fail the target unless COVER_WAIVERS lists them with a reason.
COVERAGE_EXCL     ?= dv/coverage/exclusions
COVER_WAIVERS     ?= dv/coverage/cover_waivers
COVERAGE_FLAGS    ?=

.PHONY: coverage coverage-models clean-coverage
coverage: check-files
	@$(call require_tool,python3)
	@$(call require_tool,$(VERILATOR))
	@$(call require_tool,verilator_coverage)
	python3 dv/scripts/coverage.py --tests $(TESTS) --c-list $(C_LIST) --rtl-f $(RTL_F) \
	  --tb-dir $(TB_DIR) --exclusions $(COVERAGE_EXCL) --cover-waivers $(COVER_WAIVERS) \
	  --models $(VLT_MODELS) --vlt-opts "$(VLT_COVERAGE_OPTS)" --test-out $(BUILD)/test \
	  --times $(BUILD)/coverage/run_times.txt \
	  --out $(BUILD)/coverage --jobs $(JOBS) $(COVERAGE_FLAGS)

# The models alone, built or brought up to date without running a line
coverage-models: check-files
	@$(call require_tool,python3)
	@$(call require_tool,$(VERILATOR))
	python3 dv/scripts/coverage.py --tests $(TESTS) --c-list $(C_LIST) --rtl-f $(RTL_F) \
	  --tb-dir $(TB_DIR) --exclusions $(COVERAGE_EXCL) --cover-waivers $(COVER_WAIVERS) \
	  --models $(VLT_MODELS) --vlt-opts "$(VLT_COVERAGE_OPTS)" --out $(BUILD)/coverage \
	  --jobs $(JOBS) --build-only

clean: clean-coverage
clean-coverage:
	rm -rf $(BUILD)/coverage

versions: flow-versions
	@$(VERILATOR) --version
	@slang --version

clean:
	rm -rf $(BUILD)/lint $(BUILD)/test $(BUILD)/elab $(VLT_MODELS)
