# Connection and venue framing unit tests

CONVRX_DIR := $(BK_ROOT)/dv/unit/convrx
CONVRX_BUILD := $(BUILD)/convrx
CONVRX_SEED ?= 1
CONVRX_JOBS ?= $(if $(JOBS),$(JOBS),4)

UNIT_RTL_con := \
	$(BK_ROOT)/rtl/bk_con.v \
	$(BK_ROOT)/rtl/bk_con_next.v \
	$(BK_ROOT)/rtl/bk_con_hash.v \
	$(BK_ROOT)/rtl/bk_con_timer.v \
	$(BK_ROOT)/rtl/bk_con_fifo.v
UNIT_RTL_vrx := \
	$(BK_ROOT)/rtl/bk_vrx.v \
	$(BK_ROOT)/rtl/bk_ram_1p.v \
	$(BK_ROOT)/rtl/bk_ram_1w1r.v

CONVRX_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --coverage-line --coverage-user \
	--timescale 1ns/1ps -I$(BK_ROOT)/rtl/include -j $(CONVRX_JOBS)

CONVRX_RUNFLAGS := +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(CONVRX_SEED)

CONVRX_SRC_con := $(UNIT_RTL_con) $(BK_ROOT)/dv/sva/bk_con_sva.sv $(CONVRX_DIR)/tb_con.sv
CONVRX_SRC_vrx := $(UNIT_RTL_vrx) $(BK_ROOT)/dv/sva/bk_vrx_sva.sv $(CONVRX_DIR)/tb_vrx.sv
CONVRX_INC := $(wildcard $(BK_ROOT)/rtl/include/*.vh)

$(CONVRX_BUILD)/con/Vtb_con: $(CONVRX_SRC_con) $(CONVRX_INC)
	@echo "con: building"
	@mkdir -p $(CONVRX_BUILD)/con
	verilator $(CONVRX_VFLAGS) --top-module tb_con --Mdir $(CONVRX_BUILD)/con/obj -o ../Vtb_con \
		$(CONVRX_SRC_con) >$(CONVRX_BUILD)/con/build.log 2>&1 \
		|| (tail -40 $(CONVRX_BUILD)/con/build.log; exit 1)

$(CONVRX_BUILD)/vrx/Vtb_vrx: $(CONVRX_SRC_vrx) $(CONVRX_INC)
	@echo "vrx: building"
	@mkdir -p $(CONVRX_BUILD)/vrx
	verilator $(CONVRX_VFLAGS) --top-module tb_vrx --Mdir $(CONVRX_BUILD)/vrx/obj -o ../Vtb_vrx \
		$(CONVRX_SRC_vrx) >$(CONVRX_BUILD)/vrx/build.log 2>&1 \
		|| (tail -40 $(CONVRX_BUILD)/vrx/build.log; exit 1)

# Run one testbench. It passes on a clean exit with no failure in its tally.
# A bound assertion stops the simulator before the tally, so one is supplied.
define convrx_run
	@cd $(CONVRX_BUILD)/$(1) && { ./Vtb_$(1) $(CONVRX_RUNFLAGS) \
		+verilator+coverage+file+$(CONVRX_BUILD)/$(1)/coverage.dat; echo $$? >status; } 2>&1 | tee run.log; \
		if ! grep -q '^$(1): [0-9]* passed, [0-9]* failed$$' run.log; then \
			echo "$(1): 0 passed, 1 failed"; exit 1; fi; \
		[ "$$(cat status)" -eq 0 ] && grep -q '^$(1): [0-9]* passed, 0 failed$$' run.log
endef

.PHONY: test-con test-vrx test-convrx

test-con: $(CONVRX_BUILD)/con/Vtb_con
	@echo "con: running with seed $(CONVRX_SEED)"
	$(call convrx_run,con)

test-vrx: $(CONVRX_BUILD)/vrx/Vtb_vrx
	@echo "vrx: running with seed $(CONVRX_SEED)"
	$(call convrx_run,vrx)

test-convrx: test-con test-vrx

UNIT_TESTS += test-con test-vrx
