SIM_TOOL        ?= poppy
SYN_TOOL        ?= gatesyn
EQ_TOOL         ?= eqcheck
PNR_TOOL        ?= laypnr
VERILATOR       ?= verilator

RTL_F           ?= rtl/mrw.f
TOP             ?= mrw_top
BUILD           ?= build
TB_DIR          ?= dv
RANDINIT_MODULE ?= mrw_top

# Model of the SRAM macro, read as a trusted file when the macro build is checked
RAM_MODELS      ?= rtl/sim/fakeram7_256x32.sv

# TOOL CHECKS
require_tool = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is not on PATH" >&2; exit 1; }

.PHONY: check-flow-tools check-sim-tool
check-flow-tools: check-sim-tool
	@$(call require_tool,$(SYN_TOOL))

check-sim-tool:
	@$(call require_tool,$(SIM_TOOL))

# ELABORATION BY SYNTHESIS LINT
# Every warning counts as a finding, so the log is scanned as well as the exit code.
SYN_LINT_OPTS   = --top $(TOP) --rules chip --no-latches
ELAB_LOG        = $(BUILD)/elab/$(TOP).log
ELAB_MACRO_LOG  = $(BUILD)/elab/$(TOP)_macros.log

define syn_lint_run
	@mkdir -p $(BUILD)/elab
	@$(call require_tool,$(SYN_TOOL))
	@echo "elab: synthesis lint of $(TOP) ($(2))"
	@set +e; $(SYN_TOOL) lint $(SYN_LINT_OPTS) $(3) -f $(RTL_F) > $(1) 2>&1; rc=$$?; set -e; \
	  cat $(1); \
	  if [ $$rc -ne 0 ]; then echo "elab: FAILED, synthesis lint exit code $$rc" >&2; exit 1; fi; \
	  if grep -Eiq '^(warning|error|critical)' $(1); then \
	    echo "elab: FAILED, findings in $(1)" >&2; exit 1; fi; \
	  if ! grep -q '^generated-by: $(SYN_TOOL) ' $(1); then \
	    echo "elab: FAILED, no banner in $(1), output not recognised" >&2; exit 1; fi
	@echo "elab: $(TOP) ($(2)) clean"
endef

.PHONY: flow-elab flow-elab-macros
flow-elab:
	$(call syn_lint_run,$(ELAB_LOG),default build,)

flow-elab-macros:
	$(call syn_lint_run,$(ELAB_MACRO_LOG),macro build,+define+MRW_MACROS $(addprefix --ours ,$(RAM_MODELS)))

# ONE SIMULATION RUN
# Set by the caller: TB, NAME, SEED, LOG, and optionally RANDINIT=1, MACROS=1 (shadow
# banks on the SRAM model), PARAMS (name=value list for the testbench top), PLUSARGS and
# C_FILES.
SIM_RANDINIT    = $(if $(filter 1,$(RANDINIT)),--two-state=random:$(SEED) --two-state-module $(RANDINIT_MODULE))
SIM_MACROS      = $(if $(filter 1,$(MACROS)),+define+MRW_MACROS $(RAM_MODELS))

.PHONY: sim-run
sim-run:
	@$(call require_tool,$(SIM_TOOL))
	$(SIM_TOOL) sim $(SIM_MACROS) -f $(RTL_F) -f $(TB_DIR)/$(TB).f $(C_FILES) --top $(TB) --seed $(SEED) \
	  $(SIM_RANDINIT) $(addprefix -G,$(PARAMS)) +TEST=$(NAME) +SEED=$(SEED) $(PLUSARGS)

# VERILATOR BUILD AND RUN
# Set by the caller: TB, VLT_DIR, PARAMS, C_FILES and optionally MACROS=1 and
# VLT_USER_OPTS for the build, and NAME, SEED, RANDINIT, PLUSARGS for the run. Unknown
# values start random so that randinit lines can choose the seed at run time.
# The generated C++ is split into one file per group of functions and compiled with
# VLT_BUILD_JOBS processes at VLT_OPT. A timed initial process of a testbench becomes
# one coroutine that Verilator cannot split, and the main process of mrw_tb came to
# 80 MB of C++, so every file that holds a coroutine is compiled at VLT_OPT_PROCESS
# instead (tools/vlt_objects.mk). Those files hold the test sequences, while the
# design and the scheduler stay at VLT_OPT.
# Verilator skips an unchanged model only when its command line is the same, so its
# own thread count depends on the cores this process may use (nproc follows the
# affinity mask), at most 4, and never on the job count of the caller.
VLT_BUILD_JOBS  ?= 2
VLT_THREADS     ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
VLT_OPT         ?= -O2
VLT_OPT_PROCESS ?= -O0
VLT_USER_OPTS   ?=
VLT_OPTS        = --main --exe --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
                  --x-initial-edge --skip-identical --output-split 20000 --output-split-cfuncs 2000 \
                  --output-groups 0 -j $(VLT_THREADS) $(VLT_USER_OPTS)
VLT_MAKE_VARS   = VLT_OPT=$(VLT_OPT) VLT_OPT_PROCESS=$(VLT_OPT_PROCESS)
VLT_RANDINIT    = $(if $(filter 1,$(RANDINIT)),+verilator+rand+reset+2,+verilator+rand+reset+0)

.PHONY: vlt-build vlt-run
vlt-build:
	@$(call require_tool,$(VERILATOR))
	$(VERILATOR) $(VLT_OPTS) rtl/lint/verilator.vlt $(SIM_MACROS) -f $(RTL_F) -f $(TB_DIR)/$(TB).f $(C_FILES) \
	  --top-module $(TB) $(addprefix -G,$(PARAMS)) --Mdir $(VLT_DIR) -o $(TB)
	$(MAKE) --no-print-directory -C $(VLT_DIR) -f V$(TB).mk -f $(abspath tools/vlt_objects.mk) \
	  -j $(VLT_BUILD_JOBS) $(VLT_MAKE_VARS)

vlt-run:
	$(VLT_DIR)/$(TB) +verilator+seed+$(SEED) $(VLT_RANDINIT) +TEST=$(NAME) +SEED=$(SEED) $(PLUSARGS)

# SYNTHESIS
# The default build of $(TOP) with the shadow banks on SRAM macros, at the ASAP7
# slow corner. tools/synth.tcl reads the reports back and fails on any section it
# cannot parse or on a macro count other than SYN_MACROS.
FLOW_HOME       ?= /opt/orfs/flow
SYN_SDC         ?= syn/mrw_top.sdc
SYN_MACROS      ?= 2
SYN_SEED        ?= 0
SYN_DIR         ?= $(BUILD)/synth

.PHONY: flow-synth
flow-synth:
	@$(call require_tool,$(SYN_TOOL))
	@[ -f "$(SYN_SDC)" ] || { echo "error: $(SYN_SDC) does not exist" >&2; exit 1; }
	@[ -d "$(FLOW_HOME)/platforms/asap7" ] || { echo "error: no ASAP7 platform under $(FLOW_HOME)" >&2; exit 1; }
	@mkdir -p $(SYN_DIR)
	FLOW_HOME=$(FLOW_HOME) $(SYN_TOOL) tools/synth.tcl $(SYN_DIR) $(RTL_F) $(SYN_SDC) $(SYN_MACROS) \
	  $(SYN_SEED) 2>&1 \
	  | tee $(SYN_DIR)/synth.log

# TOOL VERSIONS
.PHONY: flow-versions
flow-versions:
	@$(SIM_TOOL) --version
	@$(SYN_TOOL) --version
	@$(EQ_TOOL) --version
	@$(PNR_TOOL) -version
	@echo "OpenSTA $$(sta -version)"

# GATE-LEVEL SIMULATION
# The netlist of flow-synth on the RVT cell models of the ASAP7 platform and the SRAM
# model, four-state from unknown values. The models' specify blocks are switched off,
# so the run has zero delays and no timing checks. Set by the caller: TB (top), GL_TB_F
# (its file list), NAME, SEED, LOG, and optionally PLUSARGS and C_FILES.
GL_CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS        = $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_NETLIST      ?= $(SYN_DIR)/$(TOP).v
GL_SIM_OPTS     = -nospecify $(addprefix -v ,$(GL_CELLS)) $(RAM_MODELS) $(GL_NETLIST)

.PHONY: gl-sim-run
gl-sim-run:
	@$(call require_tool,$(SIM_TOOL))
	@[ -f "$(GL_NETLIST)" ] || { echo "error: no netlist $(GL_NETLIST), run make synth" >&2; exit 1; }
	@[ -n "$(GL_CELLS)" ] && [ -f "$(GL_CELL_DIR)/empty.v" ] || \
	  { echo "error: no ASAP7 cell models under $(GL_CELL_DIR)" >&2; exit 1; }
	$(SIM_TOOL) sim $(GL_SIM_OPTS) -f $(GL_TB_F) $(C_FILES) --top $(TB) --seed $(SEED) \
	  +TEST=$(NAME) +SEED=$(SEED) $(PLUSARGS) 2>&1 | tee $(LOG)

include tools/pnr.mk
