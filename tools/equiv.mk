# =============================================================================
# equiv.mk : equivalence of the netlist to the RTL by eqcheck
# =============================================================================

# The netlist and stages of synth-reduced are proved against a reference that
# gatesyn writes from the same RTL and defines. eqcheck refuses inputs in its
# working folder and paths through links, so the inputs are copied one folder
# below it. Registers are related through the reset, which the RTL needs to
# reach a known state.
EQ_DIR          = $(BUILD)/eq
EQ_SIZE         ?= reduced
EQ_SYN_OUT      = $(SYN_DIR)/$(EQ_SIZE)
EQ_THREADS      ?= 1
EQ_WALL_S       ?= 3600
EQ_RSS_GB       ?= 10
EQ_RESET_CYCLES ?= 2
EQ_LIB_DIR      = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_MACROS       = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
                  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
EQ_CELL_LIBS    = asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
EQ_LIBS         = $(addprefix $(EQ_LIB_DIR)/,$(EQ_CELL_LIBS) $(addsuffix .lib,$(EQ_MACROS)))

comma := ,
define EQ_CMD
	@test -n "$$FLOW_HOME" || { echo "eqcheck: FLOW_HOME is not set"; exit 1; }
	@command -v eqcheck > /dev/null || { echo "eqcheck: eqcheck is not on PATH"; exit 1; }
	@for file in vtnr_top.v stages/hints.lec; do \
	  test -s $(EQ_SYN_OUT)/$$file || { echo "eqcheck: $(EQ_SYN_OUT)/$$file is missing, run make synth"; exit 1; }; \
	done
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@echo "eqcheck: reference from $(SOURCE_ROOT)/rtl, netlist of $(EQ_SYN_OUT), log in $(EQ_DIR)"
	gatesyn ref --top $(TOP) --ignore-assertions $(addprefix -D ,$(SYN_DEFINES_$(EQ_SIZE))) \
	  $(addprefix --lib ,$(addprefix $(EQ_LIB_DIR)/,$(addsuffix .lib,$(EQ_MACROS)))) \
	  -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/findings.txt \
	  $$(sed 's#^#$(SOURCE_ROOT)/#' $(SOURCE_ROOT)/rtl/vtnr.f) > $(EQ_DIR)/ref.log 2>&1 \
	  || { tail -20 $(EQ_DIR)/ref.log; exit 1; }
	@cp $(EQ_SYN_OUT)/vtnr_top.v $(EQ_DIR)/in/net.v
	@cp -r $(EQ_SYN_OUT)/stages $(EQ_DIR)/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(TOP)'"; \
	   echo "verilog_design2_top: '$(TOP)'"; \
	   echo "liberty_files: [$(subst $() ,$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   echo "reset: {i_rst_n: 0}"; \
	   echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_WALL_S)"; \
	   echo "budget_rss_gb: $(EQ_RSS_GB)"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(EQ_DIR)/job.yaml
	@start=$$(date +%s); \
	  cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1; \
	  status=$$?; \
	  echo "eqcheck: exit $$status, wall time $$(( $$(date +%s) - start )) s" | tee -a run.log; \
	  tail -5 run.log; \
	  $(PYTHON) -c "import json; r = json.load(open('report.json')); print('eqcheck: verdict', r['verdict'] + ',', r['why'])" \
	    || { echo "eqcheck: FAILED, report.json cannot be read"; exit 1; }; \
	  case $$status in \
	    0) echo "eqcheck: the netlist is equivalent to the RTL";; \
	    1) echo "eqcheck: FAILED, the netlist differs from the RTL"; exit 1;; \
	    2) echo "eqcheck: FAILED, no answer within the budget"; exit 1;; \
	    *) echo "eqcheck: FAILED, the job or an input was refused or the tool could not run"; exit 1;; \
	  esac
endef
