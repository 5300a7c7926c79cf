# Synthesized netlist in the simulator, with the PDK's cell models and the
# project's macro models

GATE_DIR := $(BUILD)/gate
GATE_BLOCK ?= $(TOP)
GATE_NETLIST ?= $(if $(filter $(TOP),$(GATE_BLOCK)),$(SYNTH_DIR)/$(TOP)/$(TOP).v,$(SYNTH_DIR)/units/$(GATE_BLOCK)/ports/$(GATE_BLOCK).v)
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MODELS := $(addprefix $(BK_ROOT)/dv/gate/,bk_gate_macros.v bk_gate_ram_1p.v bk_gate_regfile.v)
GATE_SEED ?= 1

# Reset testbench of each block, the unit testbench of each unit run on its netlist
GATE_RESET_TB_bk_toe := $(BK_ROOT)/dv/gate/bk_gate_reset_tb.sv
GATE_RESET_TB_bk_mac := $(BK_ROOT)/dv/gate/bk_gate_reset_mac_tb.sv
GATE_UNIT_TB_bk_vrx := $(BK_ROOT)/dv/unit/convrx/tb_vrx.sv
GATE_UNIT_TOP_bk_vrx := tb_vrx
GATE_UNIT_PASS_bk_vrx := ^vrx: [1-9][0-9]* passed, 0 failed$$

# Limits in seconds, past which a run fails
GATE_RESET_TIMEOUT ?= 5400
GATE_UNIT_TIMEOUT ?= 1800
GATE_BUILD_TIMEOUT ?= 5400
GATE_TEST_TIMEOUT ?= 5400

GATE_RESET_CYCLES ?= 1200
GATE_TEST_NAMES ?= first

.PHONY: gate-check-inputs gate-reset gate-unit gate-test

# Refuse to run without the simulator, the cell models or the netlist
gate-check-inputs:
	@command -v $(POPPY) >/dev/null || { echo "gate: simulator $(POPPY) not found"; exit 1; }
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST) (make synth, or a unit's ports run)"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST), $$(stat -c %y $(GATE_NETLIST) | cut -c1-19)"
	@head -1 $(GATE_NETLIST)

# Four-state reset from unknown state: every control output known after reset
gate-reset: gate-check-inputs
	@test -n "$(GATE_RESET_TB_$(GATE_BLOCK))" || { echo "gate-reset: no reset testbench for $(GATE_BLOCK)"; exit 1; }
	@mkdir -p $(GATE_DIR)/$(GATE_BLOCK)
	@{ echo "+incdir+$(BK_ROOT)/dv/gate"; printf '%s\n' $(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) \
	  $(GATE_RESET_TB_$(GATE_BLOCK)); } > $(GATE_DIR)/$(GATE_BLOCK)/reset.f
	@echo "gate-reset: $(GATE_BLOCK) from unknown state, log in $(GATE_DIR)/$(GATE_BLOCK)/reset.log"
	@start=$$(date +%s); \
	timeout $(GATE_RESET_TIMEOUT) $(POPPY) sim -f $(GATE_DIR)/$(GATE_BLOCK)/reset.f --top tb -nospecify \
	  --timescale 1ns/1ps --seed $(GATE_SEED) +cycles=$(GATE_RESET_CYCLES) > $(GATE_DIR)/$(GATE_BLOCK)/reset.log 2>&1; \
	status=$$?; grep -v "^ " $(GATE_DIR)/$(GATE_BLOCK)/reset.log | grep -v "warning" | tail -40; \
	echo "gate-reset: exit $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then echo "gate-reset: timed out after $(GATE_RESET_TIMEOUT) s"; exit 1; fi; \
	[ $$status -eq 0 ] && grep -q "^reset-check: passed" $(GATE_DIR)/$(GATE_BLOCK)/reset.log \
	  || { echo "gate-reset: FAIL $(GATE_BLOCK)"; exit 1; }
	@echo "gate-reset: PASS $(GATE_BLOCK)"

# A unit's own testbench on its netlist, in four states, without its bound checkers
gate-unit: gate-check-inputs
	@test -n "$(GATE_UNIT_TB_$(GATE_BLOCK))" || { echo "gate-unit: no unit testbench for $(GATE_BLOCK)"; exit 1; }
	@mkdir -p $(GATE_DIR)/$(GATE_BLOCK)
	@{ echo "+incdir+$(RTL_INCLUDE)"; printf '%s\n' $(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) \
	  $(GATE_UNIT_TB_$(GATE_BLOCK)); } > $(GATE_DIR)/$(GATE_BLOCK)/unit.f
	@echo "gate-unit: $(GATE_UNIT_TOP_$(GATE_BLOCK)) on the netlist, log in $(GATE_DIR)/$(GATE_BLOCK)/unit.log"
	@start=$$(date +%s); \
	timeout $(GATE_UNIT_TIMEOUT) $(POPPY) sim -f $(GATE_DIR)/$(GATE_BLOCK)/unit.f --top $(GATE_UNIT_TOP_$(GATE_BLOCK)) \
	  -nospecify --timescale 1ns/1ps --seed $(GATE_SEED) > $(GATE_DIR)/$(GATE_BLOCK)/unit.log 2>&1; \
	status=$$?; grep -v "^ " $(GATE_DIR)/$(GATE_BLOCK)/unit.log | grep -v "warning" | tail -20; \
	echo "gate-unit: exit $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then echo "gate-unit: timed out after $(GATE_UNIT_TIMEOUT) s"; exit 1; fi; \
	[ $$status -eq 0 ] && grep -q "$(GATE_UNIT_PASS_$(GATE_BLOCK))" $(GATE_DIR)/$(GATE_BLOCK)/unit.log \
	  || { echo "gate-unit: FAIL $(GATE_BLOCK)"; exit 1; }
	@echo "gate-unit: PASS $(GATE_BLOCK)"

# Top-level harness on the netlist of the whole design, built by the
# simulator's Verilator-compatible front end. The bound checkers need the RTL
# hierarchy and are left out.
GATE_TOP_DIR := $(GATE_DIR)/top
GATE_TOP_BIN := $(GATE_TOP_DIR)/obj/Vbk_toe
GATE_TOP_STAMP := $(GATE_TOP_DIR)/netlist.path

# Rebuild when another netlist is named, even an older one
ifneq ($(filter gate-test,$(MAKECMDGOALS)),)
$(shell mkdir -p $(GATE_TOP_DIR); [ "$$(cat $(GATE_TOP_STAMP) 2>/dev/null)" = "$(GATE_NETLIST)" ] \
  || echo "$(GATE_NETLIST)" > $(GATE_TOP_STAMP))
endif

$(GATE_TOP_BIN): $(wildcard $(GATE_NETLIST)) $(GATE_TOP_STAMP) $(GATE_MODELS) $(TOP_BENCH_SOURCES) $(TOP_HEADERS) | gate-check-inputs
	@mkdir -p $(GATE_TOP_DIR)
	@echo "gate-test: building the netlist and harness in $(GATE_TOP_DIR)/obj, log in $(GATE_TOP_DIR)/build.log"
	@start=$$(date +%s); \
	cd $(BK_ROOT) && /usr/bin/time -v timeout $(GATE_BUILD_TIMEOUT) $(POPPY) verilate $(TOP_VFLAGS) \
	  --Mdir $(abspath $(GATE_TOP_DIR))/obj -o Vbk_toe $(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) \
	  $(TOP_BENCH_SOURCES) > $(abspath $(GATE_TOP_DIR))/build.log 2>&1; \
	status=$$?; grep -E "Elapsed|Maximum resident" $(abspath $(GATE_TOP_DIR))/build.log; \
	echo "gate-test: build exit $$status after $$(( $$(date +%s) - start )) s"; \
	[ $$status -eq 0 ] || { grep -v "^ " $(abspath $(GATE_TOP_DIR))/build.log | grep -v Warning | tail -30; \
	  rm -f $@; echo "gate-test: 0 passed, 1 failed"; exit 1; }

gate-test: gate-check-inputs $(GATE_TOP_BIN)
	@test "$(GATE_BLOCK)" = "$(TOP)" || { echo "gate-test: the harness drives $(TOP) alone"; exit 1; }
	@echo "gate-test: $(GATE_TEST_NAMES) on the netlist, seed $(TOP_SEED)"
	@start=$$(date +%s); \
	timeout $(GATE_TEST_TIMEOUT) $(GATE_TOP_BIN) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	  --seed $(TOP_SEED) --out $(GATE_TOP_DIR) --jobs $(JOBS) $(GATE_TEST_NAMES) > $(GATE_TOP_DIR)/run.log 2>&1; \
	status=$$?; cat $(GATE_TOP_DIR)/run.log; \
	echo "gate-test: exit $$status after $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 124 ]; then echo "gate-test: timed out after $(GATE_TEST_TIMEOUT) s"; exit 1; fi; \
	[ $$status -eq 0 ] && grep -q "^top: $(words $(GATE_TEST_NAMES)) passed, 0 failed$$" $(GATE_TOP_DIR)/run.log
