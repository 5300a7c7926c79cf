# Receive parser and receive state unit test

UNIT_RTL_rxptrx := $(BK_ROOT)/rtl/bk_rxp.v $(BK_ROOT)/rtl/bk_rxp_opt.v $(BK_ROOT)/rtl/bk_rxp_buf.v \
	$(BK_ROOT)/rtl/bk_trx.v $(BK_ROOT)/rtl/bk_trx_seg.v \
	$(BK_ROOT)/rtl/bk_ram_1w1r.v
RXPTRX_BUILD := $(BUILD)/rxptrx
RXPTRX_SRC := $(UNIT_RTL_rxptrx) $(BK_ROOT)/dv/sva/bk_rxp_sva.sv $(BK_ROOT)/dv/sva/bk_trx_sva.sv \
	$(BK_ROOT)/dv/unit/rxptrx/tb_rxptrx.sv

.PHONY: test-rxptrx

test-rxptrx:
	@echo "rxptrx: building in $(RXPTRX_BUILD)"
	@mkdir -p $(RXPTRX_BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage \
		--x-assign unique --x-initial unique -j $(JOBS) \
		-I$(BK_ROOT)/rtl/include --top-module tb_rxptrx --Mdir $(RXPTRX_BUILD)/obj \
		-o tb_rxptrx $(RXPTRX_SRC) > $(RXPTRX_BUILD)/build.log 2>&1 \
		|| (tail -40 $(RXPTRX_BUILD)/build.log; exit 1)
	@echo "rxptrx: running"
	@cd $(RXPTRX_BUILD) && rm -f run.rc && \
		( ./obj/tb_rxptrx +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet; echo $$? > run.rc ) 2>&1 | \
		tee run.log | grep -v -E '^- .*Verilog .finish|^rxptrx: [0-9]+ passed, [0-9]+ failed$$'
	@cd $(RXPTRX_BUILD) && rc=$$(cat run.rc) && \
		line=$$(grep -E '^rxptrx: [0-9]+ passed, [0-9]+ failed$$' run.log | tail -1) && \
		if [ -z "$$line" ]; then line="rxptrx: 0 passed, 1 failed"; rc=1; fi; \
		echo "$$line"; exit $$rc

UNIT_TESTS += test-rxptrx
