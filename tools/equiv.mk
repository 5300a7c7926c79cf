# Equivalence of a changed RTL tree against the original, one module from reset

EQUIV_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_LIBS := $(addprefix $(EQUIV_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQUIV_BOXES := --blackbox bk_ram_1p --blackbox bk_ram_1w1r --boxes-by-parameters
EQUIV_WALL ?= 900
EQUIV_THREADS ?= 2

.PHONY: equiv-tree

# EQUIV_TOP names the module, EQUIV_CANDIDATE the changed rtl folder and EQUIV_DIR the work folder.
# The RAM wrappers stay black boxes on both sides and are compared at their pins. The claim is
# made from a reset held for one clock, with registers free to be merged or split, so a reset
# value that no output can show passes while one that an output shows fails.
equiv-tree:
	@test -n "$(EQUIV_TOP)" -a -d "$(EQUIV_CANDIDATE)" -a -n "$(EQUIV_DIR)" || \
	  { echo "equiv: EQUIV_TOP, EQUIV_CANDIDATE and EQUIV_DIR are needed"; exit 1; }
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in
	@echo "equiv: $(EQUIV_TOP), reference from $(BK_ROOT)/rtl"
	$(GATESYN) ref --top $(EQUIV_TOP) -I $(RTL_INCLUDE) $(EQUIV_BOXES) --findings $(EQUIV_DIR)/findings.txt \
	  -o $(EQUIV_DIR)/in/ref.v $(addprefix $(BK_ROOT)/,$(shell cat $(RTL_FILELIST))) > $(EQUIV_DIR)/ref.log 2>&1 \
	  || { cat $(EQUIV_DIR)/ref.log; exit 1; }
	@echo "equiv: $(EQUIV_TOP), netlist of $(EQUIV_CANDIDATE)"
	cd $(EQUIV_CANDIDATE)/.. && $(GATESYN) --top $(EQUIV_TOP) $(addprefix --lib ,$(EQUIV_LIBS)) \
	  --threads $(EQUIV_THREADS) --same-polarity $(EQUIV_BOXES) --stages $(EQUIV_DIR)/in/stages \
	  -I $(EQUIV_CANDIDATE)/include -o $(EQUIV_DIR)/in/net.v $(addprefix $(EQUIV_CANDIDATE)/../,$(shell cat $(RTL_FILELIST))) \
	  > $(EQUIV_DIR)/synth.log 2>&1 || { tail -20 $(EQUIV_DIR)/synth.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(EQUIV_TOP)'"; \
	   echo "verilog_design2_top: '$(EQUIV_TOP)'"; \
	   echo "liberty_files: [$(foreach lib,$(EQUIV_LIBS),'$(lib)',)]" | sed 's/,]/]/'; \
	   echo "mode: reset"; \
	   echo "reset: {rst_n: 0}"; \
	   echo "reset_cycles: 1"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQUIV_WALL)"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "report_json: 'report.json'"; } > $(EQUIV_DIR)/job.yaml
	@echo "equiv: $(EQUIV_TOP), checking from reset"
	cd $(EQUIV_DIR) && $(EQCHECK) --config job.yaml > equiv.log 2>&1; status=$$?; \
	  grep -h "Verdict" equiv.log | sed 's/^.*Verdict/equiv: verdict/'; \
	  if [ $$status -eq 0 ]; then echo "equiv: $(EQUIV_TOP) equivalent"; \
	  else echo "equiv: $(EQUIV_TOP) not proved (exit $$status)"; exit 1; fi
