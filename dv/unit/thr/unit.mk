# Throttle unit test

UNIT_RTL_thr := $(BK_ROOT)/rtl/bk_thr.v $(BK_ROOT)/rtl/bk_thr_dt.v $(BK_ROOT)/rtl/bk_thr_mul.v \
  $(BK_ROOT)/rtl/bk_thr_fin.v $(BK_ROOT)/rtl/bk_ram_1p.v
THR_TB := $(BK_ROOT)/dv/unit/thr/tb_thr.sv
THR_SVA := $(BK_ROOT)/dv/sva/bk_thr_sva.sv
THR_BUILD := $(BUILD)/thr

.PHONY: test-thr
UNIT_TESTS += test-thr

$(THR_BUILD)/Vtb_thr: $(UNIT_RTL_thr) $(THR_TB) $(THR_SVA) $(wildcard $(BK_ROOT)/rtl/include/*.vh)
	@echo "thr: building the testbench"
	@mkdir -p $(THR_BUILD)
	verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal --x-assign unique --x-initial unique \
	  -O2 --build-jobs 0 -I$(BK_ROOT)/rtl/include --top-module tb_thr --Mdir $(THR_BUILD)/obj -o ../Vtb_thr \
	  $(UNIT_RTL_thr) $(THR_SVA) $(THR_TB) > $(THR_BUILD)/build.log 2>&1 \
	  || { cat $(THR_BUILD)/build.log; exit 1; }

test-thr: $(THR_BUILD)/Vtb_thr
	@echo "thr: running on fixed seeds"
	@set -o pipefail; cd $(THR_BUILD) && ./Vtb_thr +verilator+rand+reset+2 +verilator+seed+7 \
	  +verilator+quiet | tee run.log
	@grep -E '^thr: [0-9]+ passed, [0-9]+ failed$$' $(THR_BUILD)/run.log | tail -n 1 \
	  | grep -Eq ' 0 failed$$'
