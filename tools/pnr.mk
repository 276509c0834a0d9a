# PLACE AND ROUTE
# One build of PNR_BUILDS a target, pnr-NAME, in $(BUILD)/pnr/NAME. A build is defined
# by the caller as PNR_BUILD_NAME = TOP MACROS [PARAM=VALUE ..]. Each runs synthesis
# (tools/pnr_synth.tcl), the flow of $(FLOW_HOME) up to the final report with the router
# as its OpenROAD, the report check and the equivalence check of the routed netlist.
# The flow's own synthesis is skipped: the netlist is put in its results folder and make
# is told by -o that it is up to date.
PNR_CONFIG     ?= pnr/config.mk
PNR_SDC        ?= syn/mrw_top.sdc
PNR_CHECK      ?= pnr/check_reports.py
PNR_STA        ?= pnr/sta_check.tcl
PNR_CORES      ?= 3
PNR_EQ_WALL    ?= 3600
PNR_DIR         = $(BUILD)/pnr
PNR_INPUTS      = rtl syn pnr tools Makefile
PNR_EXE         = $(shell command -v $(PNR_TOOL))

PNR_LIB_DIR     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS    ?= asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_256x32.lib

pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_dir    = $(abspath $(PNR_DIR)/$(1))
pnr_res    = $(abspath $(PNR_DIR)/$(1))/flow/results/asap7/$(1)/base
pnr_top    = $(word 1,$(PNR_BUILD_$(1)))
pnr_macros = $(word 2,$(PNR_BUILD_$(1)))
pnr_params = $(wordlist 3,$(words $(PNR_BUILD_$(1))),$(PNR_BUILD_$(1)))

.PHONY: check-pnr-tools
check-pnr-tools:
	@$(call require_tool,$(SYN_TOOL))
	@$(call require_tool,$(PNR_TOOL))
	@$(call require_tool,$(EQ_TOOL))
	@$(call require_tool,python3)
	@$(call require_tool,sta)
	@[ -d "$(FLOW_HOME)/platforms/asap7" ] || { echo "error: no ASAP7 platform under $(FLOW_HOME)" >&2; exit 1; }

# Steps of one build, each timed into times.txt. The build record tells whether
# the files that the layout reads differ from the commit it names. A failed report check still lets the
# equivalence check run, and the target fails at the end.
pnr-%: check-pnr-tools
	@[ -n "$(PNR_BUILD_$*)" ] || { echo "error: no PNR_BUILD_$* defined" >&2; exit 1; }
	rm -rf $(call pnr_dir,$*) && mkdir -p $(call pnr_dir,$*)/synth $(call pnr_res,$*) $(call pnr_dir,$*)/eq/in
	@echo "pnr: $* = $(PNR_BUILD_$*), RTL at $$(git log -1 --format=%h -- rtl)$$(git diff --quiet HEAD -- rtl || echo ' with changes')," \
	  "repository at $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- $(PNR_INPUTS) || echo ' with changes')" \
	  | tee $(call pnr_dir,$*)/build.txt
	@echo "synthesis start $$(date -u +%s)" > $(call pnr_dir,$*)/times.txt
	TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) $(SYN_TOOL) tools/pnr_synth.tcl $(call pnr_dir,$*)/synth $(RTL_F) $(PNR_SDC) \
	  $(call pnr_top,$*) $(call pnr_macros,$*) $(PNR_CORES) $(call pnr_params,$*) > $(call pnr_dir,$*)/synth.log 2>&1 \
	  || { tail -20 $(call pnr_dir,$*)/synth.log; exit 1; }
	@grep '^pnr_synth:' $(call pnr_dir,$*)/synth.log
	cp $(call pnr_dir,$*)/synth/$(call pnr_top,$*).v $(call pnr_res,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call pnr_res,$*)/1_2_yosys.sdc
	@echo "flow start $$(date -u +%s)" >> $(call pnr_dir,$*)/times.txt
	cd $(call pnr_dir,$*)/flow && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
	  make -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(call pnr_dir,$*)/flow \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) SDC_FILE=$(abspath $(PNR_SDC)) \
	  DESIGN_NAME=$(call pnr_top,$*) DESIGN_NICKNAME=$* \
	  SYNTH_NETLIST_FILES=$(call pnr_res,$*)/1_2_yosys.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_res,$*)/1_2_yosys.v -o $(call pnr_res,$*)/1_2_yosys.sdc finish > $(call pnr_dir,$*)/flow.log 2>&1 \
	  || { tail -40 $(call pnr_dir,$*)/flow.log; exit 1; }
	@echo "open timer start $$(date -u +%s)" >> $(call pnr_dir,$*)/times.txt
	PNR_TOP=$(call pnr_top,$*) PNR_NETLIST=$(call pnr_res,$*)/6_final.v PNR_SPEF=$(call pnr_res,$*)/6_final.spef \
	  PNR_SDC=$(abspath $(PNR_SDC)) PNR_OUT=$(call pnr_dir,$*)/flow/reports/asap7/$*/base/6_sta.rpt \
	  FLOW_HOME=$(FLOW_HOME) sta -exit $(PNR_STA) > $(call pnr_dir,$*)/sta.log 2>&1 || { tail -20 $(call pnr_dir,$*)/sta.log; exit 1; }
	@echo "check start $$(date -u +%s)" >> $(call pnr_dir,$*)/times.txt
	@set +e; python3 $(PNR_CHECK) --reports $(call pnr_dir,$*)/flow/reports/asap7/$*/base \
	  --logs $(call pnr_dir,$*)/flow/logs/asap7/$*/base --corners "WC BC" --clocks "clk clk_io" \
	  --macros $(call pnr_macros,$*) --out $(call pnr_dir,$*)/figures.txt; echo $$? > $(call pnr_dir,$*)/check.rc; true
	@echo "equivalence start $$(date -u +%s)" >> $(call pnr_dir,$*)/times.txt
	TMPDIR=/tmp $(SYN_TOOL) ref --top $(call pnr_top,$*) -D MRW_MACROS $(addprefix -G,$(call pnr_params,$*)) \
	  --lib $(PNR_LIB_DIR)/fakeram7_256x32.lib --findings $(call pnr_dir,$*)/eq/findings.txt \
	  -o $(call pnr_dir,$*)/eq/in/ref.v -f $(RTL_F) > $(call pnr_dir,$*)/eq/ref.log 2>&1 || { tail -20 $(call pnr_dir,$*)/eq/ref.log; exit 1; }
	cp $(call pnr_res,$*)/6_final.v $(call pnr_dir,$*)/eq/in/net.v
	cp -r $(call pnr_dir,$*)/synth/stages $(call pnr_dir,$*)/eq/in/st
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	   echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	   echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(foreach l,$(PNR_EQ_LIBS),'$(PNR_LIB_DIR)/$(l)')))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/st']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: 'report.json'"; \
	 } > $(call pnr_dir,$*)/eq/job.yaml
	@set +e; cd $(call pnr_dir,$*)/eq && TMPDIR=/tmp $(EQ_TOOL) --config job.yaml > eq.log 2>&1; rc=$$?; \
	  echo $$rc > eq.rc; tail -5 eq.log; \
	  if [ $$rc -eq 0 ]; then echo "equivalence pass" >> ../figures.txt; \
	  else echo "equivalence FAILED exit $$rc" >> ../figures.txt; fi; true
	@echo "end $$(date -u +%s)" >> $(call pnr_dir,$*)/times.txt
	@cat $(call pnr_dir,$*)/figures.txt
	@[ "$$(cat $(call pnr_dir,$*)/check.rc)" = 0 ] || { echo "pnr: $* FAILED the report check" >&2; exit 1; }
	@[ "$$(cat $(call pnr_dir,$*)/eq/eq.rc)" = 0 ] || { echo "pnr: $* FAILED the equivalence check" >&2; exit 1; }
	@echo "pnr: $* passed"
