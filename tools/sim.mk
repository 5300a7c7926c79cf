# Top-level harness built by the team's simulator

TOP_SIM_DIR := $(BUILD)/top-sim
TOP_SIM_NAMES ?= first registers resets

.PHONY: test-top-sim

# Build the harness with the simulator's Verilator-compatible front end and run the named tests
test-top-sim: $(TOP_BENCH_SOURCES) $(TOP_HEADERS)
	@mkdir -p $(TOP_SIM_DIR)
	@echo "top-sim: building the design and harness in $(TOP_SIM_DIR)/obj"
	cd $(BK_ROOT) && $(POPPY) verilate $(TOP_VFLAGS) --Mdir $(abspath $(TOP_SIM_DIR))/obj -o Vbk_toe \
		-f rtl/bk_toe.f -f dv/sva.f $(TOP_BENCH_SOURCES) > $(abspath $(TOP_SIM_DIR))/build.log 2>&1 \
		|| { tail -40 $(abspath $(TOP_SIM_DIR))/build.log; echo "top-sim: 0 passed, 1 failed"; exit 1; }
	$(TOP_SIM_DIR)/obj/Vbk_toe +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) --seed $(TOP_SEED) \
		--out $(TOP_SIM_DIR) --jobs $(JOBS) $(TOP_SIM_NAMES)
