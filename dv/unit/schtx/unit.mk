# Scheduler and segment builder unit test

UNIT_RTL_schtx := $(BK_ROOT)/rtl/bk_sch.v $(BK_ROOT)/rtl/bk_sch_win.v $(BK_ROOT)/rtl/bk_sch_state.v \
  $(BK_ROOT)/rtl/bk_sch_pick.v $(BK_ROOT)/rtl/bk_sch_ctrl.v $(BK_ROOT)/rtl/bk_sch_done.v $(BK_ROOT)/rtl/bk_tx.v \
  $(BK_ROOT)/rtl/bk_tx_hdr.v
SCHTX_TB := $(BK_ROOT)/dv/unit/schtx/tb_schtx.sv
SCHTX_TB_PORTS := $(BK_ROOT)/dv/unit/schtx/tb_sch_ports.svh
SCHTX_SVA := $(BK_ROOT)/dv/sva/bk_sch_sva.sv $(BK_ROOT)/dv/sva/bk_sch_done_sva.sv \
  $(BK_ROOT)/dv/sva/bk_sch_state_sva.sv $(BK_ROOT)/dv/sva/bk_tx_sva.sv
SCHTX_BUILD := $(BUILD)/schtx

.PHONY: test-schtx
UNIT_TESTS += test-schtx

$(SCHTX_BUILD)/Vtb_schtx: $(UNIT_RTL_schtx) $(SCHTX_TB) $(SCHTX_TB_PORTS) $(SCHTX_SVA) $(wildcard $(BK_ROOT)/rtl/include/*.vh)
	@echo "schtx: building the testbench"
	@mkdir -p $(SCHTX_BUILD)
	verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS) \
	  -O2 -I$(BK_ROOT)/rtl/include -I$(BK_ROOT) --top-module tb_schtx --Mdir $(SCHTX_BUILD)/obj -o ../Vtb_schtx \
	  $(UNIT_RTL_schtx) $(SCHTX_SVA) $(SCHTX_TB) > $(SCHTX_BUILD)/build.log 2>&1 \
	  || { cat $(SCHTX_BUILD)/build.log; exit 1; }

test-schtx: $(SCHTX_BUILD)/Vtb_schtx
	@echo "schtx: running on fixed seeds"
	@set -o pipefail; cd $(SCHTX_BUILD) && ./Vtb_schtx +verilator+rand+reset+2 +verilator+seed+11 +verilator+quiet \
	  | tee run.log
	@tail -n 1 $(SCHTX_BUILD)/run.log | grep -Eq '^schtx: [0-9]+ passed, 0 failed$$'
