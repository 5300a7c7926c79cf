# Commands of the team's synthesis, simulation, layout and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy

# Elaboration check: no latch, loop, undriven or multiply driven net
elab:
	@echo "elab: synthesis front end reads $(TOP) under chip rules"
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -I $(RTL_INCLUDE) \
	  --blackbox bk_ram_1p --blackbox bk_ram_1w1r -f $(RTL_FILELIST) \
	  > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	@cat $(BUILD)/elab/lint.log
	@echo "elab: clean"
