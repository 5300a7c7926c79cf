# Commands of the team's synthesis, simulation, layout and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck

# Elaboration check: no latch, loop, undriven or multiply driven net. The RAM
# wrappers are black boxes read without SYNTHESIS, because their macro tiling
# needs the PDK's macro views, which only the synthesis run loads.
elab:
	@echo "elab: synthesis front end reads $(TOP) under chip rules"
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -U SYNTHESIS -I $(RTL_INCLUDE) \
	  --blackbox bk_ram_1p --blackbox bk_ram_1w1r -f $(RTL_FILELIST) \
	  > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	@cat $(BUILD)/elab/lint.log
	@echo "elab: clean"

# Synthesis on the ASAP7 slow corner, whole top and unit by unit
FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR := $(BUILD)/syn
SYNTH_SDC := $(BK_ROOT)/syn/bk_toe.sdc
# The twelve units, then the time base and the reset synchronizer, which the top holds besides them
SYNTH_UNITS := bk_mac bk_thr bk_ing bk_bat bk_rtx bk_sch bk_tx bk_rxp bk_trx bk_vrx bk_con bk_csr \
  bk_timebase bk_rst_sync
SYNTH_THREADS ?= 2
SYNTH_INPUTS := $(wildcard $(BK_ROOT)/rtl/*.v $(RTL_INCLUDE)/*.vh) $(SYNTH_SDC) $(BK_ROOT)/tools/synth.tcl
SYNTH_HEAD := block       cells     regs macros         area   clk_all   clk_reg    clk_in   clk_out  mclk_all  mclk_reg   mclk_in  mclk_out   in_out

.PHONY: synth synth-units synth-paths

# Run one synthesis and show its notes on the clock
define synth_run
	@mkdir -p $(dir $@)
	cd $(SYNTH_DIR) && BK_ROOT=$(BK_ROOT) FLOW_HOME=$(FLOW_HOME) SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(GATESYN) $(BK_ROOT)/tools/synth.tcl $(1) $(SYNTH_SDC) $(dir $@) $(2) \
	  > $(dir $@)synth.log 2>&1 || { tail -20 $(dir $@)synth.log; exit 1; }
	@grep -h "FLOW-04[02]" $(dir $@)synth.log | sed 's/^/  /'
endef

$(SYNTH_DIR)/$(TOP)/summary.txt: $(SYNTH_INPUTS)
	@echo "synth: $(TOP), ports timed"
	$(call synth_run,$(TOP),ports)

$(SYNTH_DIR)/units/%/ports/summary.txt: $(SYNTH_INPUTS)
	@echo "synth: $*, ports timed"
	$(call synth_run,$*,ports)

$(SYNTH_DIR)/units/%/core/summary.txt: $(SYNTH_INPUTS)
	@echo "synth: $*, logic between registers alone"
	$(call synth_run,$*,core)

synth: $(SYNTH_DIR)/$(TOP)/summary.txt
	@echo "synth: $(TOP) (slack in ps; - for a clock the block lacks)"
	@echo "$(SYNTH_HEAD)"
	@cat $<
	@echo "synth: ten worst endpoints"
	@cat $(SYNTH_DIR)/$(TOP)/worst10.txt

synth-units: $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/units/$(unit)/core/summary.txt $(SYNTH_DIR)/units/$(unit)/ports/summary.txt)
	@echo "synth-units: logic between registers alone (slack in ps)"
	@echo "$(SYNTH_HEAD)" | tee $(SYNTH_DIR)/units/core.txt
	@cat $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/units/$(unit)/core/summary.txt) | tee -a $(SYNTH_DIR)/units/core.txt
	@echo "synth-units: ports timed, unit outputs by 30 percent of the period and inputs at 40 percent, top ports at 60 percent outside"
	@echo "$(SYNTH_HEAD)" | tee $(SYNTH_DIR)/units/ports.txt
	@cat $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/units/$(unit)/ports/summary.txt) | tee -a $(SYNTH_DIR)/units/ports.txt
	@awk 'NR > 1 && $$NF != "none" { print "synth-units: " $$1 " has a path from an input to an output, worst slack " $$NF; bad = 1 } \
	  END { exit bad }' $(SYNTH_DIR)/units/ports.txt

# Every failing endpoint of the full design, grouped by start and end unit
SYNTH_PATH_COUNT ?= 100000

synth-paths: $(SYNTH_DIR)/$(TOP)/summary.txt
	@echo "synth-paths: failing endpoints of $(TOP) by unit"
	cd $(SYNTH_DIR) && FLOW_HOME=$(FLOW_HOME) $(GATESYN) $(BK_ROOT)/tools/paths.tcl $(SYNTH_DIR)/$(TOP)/$(TOP).v $(TOP) \
	  $(SYNTH_SDC) $(SYNTH_DIR)/$(TOP)/paths $(SYNTH_PATH_COUNT) > $(SYNTH_DIR)/$(TOP)/paths.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$(TOP)/paths.log; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP)/paths/groups.txt

# Worst path from each input bus of one run, the full design unless SYNTH_BLOCK names a unit
SYNTH_BLOCK ?= $(TOP)
SYNTH_MODE ?= ports
SYNTH_RUN_DIR = $(if $(filter $(TOP),$(SYNTH_BLOCK)),$(SYNTH_DIR)/$(TOP),$(SYNTH_DIR)/units/$(SYNTH_BLOCK)/$(SYNTH_MODE))

.PHONY: synth-inputs

synth-inputs:
	@echo "synth-inputs: input buses of $(SYNTH_BLOCK) in $(SYNTH_RUN_DIR)"
	@test -f $(SYNTH_RUN_DIR)/$(SYNTH_BLOCK).v || { echo "synth-inputs: no netlist in $(SYNTH_RUN_DIR)"; exit 1; }
	cd $(SYNTH_DIR) && FLOW_HOME=$(FLOW_HOME) $(GATESYN) $(BK_ROOT)/tools/inputs.tcl \
	  $(SYNTH_RUN_DIR)/$(SYNTH_BLOCK).v $(SYNTH_BLOCK) $(SYNTH_SDC) $(SYNTH_RUN_DIR)/inputs.txt \
	  > $(SYNTH_RUN_DIR)/inputs.log 2>&1 || { tail -20 $(SYNTH_RUN_DIR)/inputs.log; exit 1; }
	@cat $(SYNTH_RUN_DIR)/inputs.txt

-include $(BK_ROOT)/tools/formal_sim.mk
-include $(BK_ROOT)/tools/sim.mk
-include $(BK_ROOT)/tools/equiv.mk
-include $(BK_ROOT)/tools/gate.mk
-include $(BK_ROOT)/tools/pnr.mk
