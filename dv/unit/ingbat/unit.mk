# bk_ing and bk_bat unit test

UNIT_RTL_ingbat := \
	$(BK_ROOT)/rtl/bk_ing.v \
	$(BK_ROOT)/rtl/bk_ing_drain.v \
	$(BK_ROOT)/rtl/bk_bat.v \
	$(BK_ROOT)/rtl/bk_ram_1p.v \
	$(BK_ROOT)/rtl/bk_ram_1w1r.v

INGBAT_BUILD := $(BUILD)/ingbat
INGBAT_TB := \
	$(BK_ROOT)/dv/sva/bk_ing_sva.sv \
	$(BK_ROOT)/dv/sva/bk_bat_sva.sv \
	$(BK_ROOT)/dv/unit/ingbat/tb_ingbat.sv
INGBAT_SEED ?= 1

# Loop unrolling is capped because the testbench's loops over 64 sessions
# otherwise turn into megabytes of C++ and minutes of compile time.
$(INGBAT_BUILD)/Vtb_ingbat: $(UNIT_RTL_ingbat) $(INGBAT_TB) $(BK_ROOT)/rtl/include/bk_defs.vh \
		$(BK_ROOT)/rtl/include/bk_msg.vh $(BK_ROOT)/rtl/include/bk_ing_defs.vh
	@echo "ingbat: building the testbench"
	@mkdir -p $(INGBAT_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
		--x-assign unique --x-initial unique --coverage-line --coverage-user \
		--unroll-count 4 --output-split 3000 --output-split-cfuncs 300 -CFLAGS -O1 \
		-I$(BK_ROOT)/rtl/include --timescale 1ps/1ps --top-module tb_ingbat \
		--Mdir $(INGBAT_BUILD)/obj -o ../Vtb_ingbat -j $(JOBS) \
		$(UNIT_RTL_ingbat) $(INGBAT_TB) >$(INGBAT_BUILD)/build.log 2>&1 \
		|| (tail -40 $(INGBAT_BUILD)/build.log; exit 1)

.PHONY: test-ingbat
test-ingbat: $(INGBAT_BUILD)/Vtb_ingbat
	@echo "ingbat: running with seed $(INGBAT_SEED)"
	cd $(INGBAT_BUILD) && ./Vtb_ingbat +verilator+rand+reset+2 +verilator+seed+$(INGBAT_SEED) \
		+verilator+quiet +verilator+coverage+file+$(INGBAT_BUILD)/coverage.dat

UNIT_TESTS += test-ingbat
