# Scheduler retransmission unit test

UNIT_RTL_schrtx := $(BK_ROOT)/rtl/bk_sch.v $(BK_ROOT)/rtl/bk_sch_win.v $(BK_ROOT)/rtl/bk_sch_state.v \
  $(BK_ROOT)/rtl/bk_sch_pick.v $(BK_ROOT)/rtl/bk_sch_ctrl.v $(BK_ROOT)/rtl/bk_sch_done.v
SCHRTX_TB := $(BK_ROOT)/dv/unit/schrtx/tb_schrtx.sv
SCHRTX_TB_PORTS := $(BK_ROOT)/dv/unit/schtx/tb_sch_ports.svh
SCHRTX_SVA := $(BK_ROOT)/dv/sva/bk_sch_sva.sv $(BK_ROOT)/dv/sva/bk_sch_done_sva.sv \
  $(BK_ROOT)/dv/sva/bk_sch_state_sva.sv
SCHRTX_BUILD := $(BUILD)/schrtx

.PHONY: test-schrtx
UNIT_TESTS += test-schrtx

$(SCHRTX_BUILD)/Vtb_schrtx: $(UNIT_RTL_schrtx) $(SCHRTX_TB) $(SCHRTX_TB_PORTS) $(SCHRTX_SVA) $(wildcard $(BK_ROOT)/rtl/include/*.vh)
	@echo "schrtx: building the testbench"
	@mkdir -p $(SCHRTX_BUILD)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS) \
	  -O2 -I$(BK_ROOT)/rtl/include -I$(BK_ROOT) --top-module tb_schrtx --Mdir $(SCHRTX_BUILD)/obj -o ../Vtb_schrtx \
	  $(UNIT_RTL_schrtx) $(SCHRTX_SVA) $(SCHRTX_TB) > $(SCHRTX_BUILD)/build.log 2>&1 \
	  || { cat $(SCHRTX_BUILD)/build.log; exit 1; }

test-schrtx: $(SCHRTX_BUILD)/Vtb_schrtx
	@echo "schrtx: running"
	@set -o pipefail; cd $(SCHRTX_BUILD) && ./Vtb_schrtx +verilator+rand+reset+2 +verilator+seed+11 \
	  +verilator+quiet | tee run.log
	@grep -Eq '^schrtx: [0-9]+ passed, 0 failed$$' $(SCHRTX_BUILD)/run.log
