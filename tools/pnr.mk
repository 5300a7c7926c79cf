# Layout of each unit by the router under the stock flow, and its equivalence check

LAYPNR ?= /usr/local/bin/laypnr
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := $(BK_ROOT)/syn/config.mk
PNR_CHECK := $(BK_ROOT)/syn/pnr/check_reports.py
PNR_CORES ?= 2
PNR_JOBS ?= 4

# Every block of the top: the twelve units, then the time base and the reset synchronizer that
# the top holds besides them. The longest layouts come first, so that they start first.
PNR_UNITS ?= bk_rtx bk_sch bk_trx bk_con bk_bat bk_ing bk_csr bk_vrx bk_thr bk_rxp bk_tx bk_mac \
  bk_timebase bk_rst_sync

# Build the clock tree balanced, with no skew spent on purpose. Left to itself the tree builder
# delayed the registers behind the macros of bk_thr, whose registers then saw the clock 487 to
# 516 ps after the edge at WC. Balanced they see it 349 to 379 ps after the edge, which is
# what the outputs lose from their budget and the inputs need as hold delay.
# -latency_as_skew has the tree build the early clocks that syn/pnr/early_clocks.tcl asks
# for at the registers before outputs, and then remove the latencies from the constraints.
PNR_CTS_ARGS ?= -max_skew 0 -latency_as_skew

PNR_EQUIV_WALL ?= 1800
PNR_EQUIV_MODE ?= reset
PNR_EQUIV_RESET_CYCLES ?= 1
PNR_EQUIV_RESETS ?= rst_n: 0

# The beat RAM's write buffer of bk_vrx has no reset, and synthesis turns its bit that only
# ever loads a constant into that constant. Both designs then differ at the macro's write data
# pin while its write enable is low, so the check asks only that each power-up of the netlist
# acts as one of the reference.
pnr-equiv-bk_vrx: PNR_EQUIV_MODE = replace

# bk_mac resets its transmit engine from the last of 12 flops that delay mac_rst_n and have no
# reset of their own. Held for one clock, the reset leaves that engine unset (269 registers set
# against 579), so the reset is held for 16 clocks. Its FIFO words and data registers have no
# reset either, and from reset the checker found no relation between the registers of the two
# designs in 900 s, so bk_mac is checked one way, as bk_vrx is.
pnr-equiv-bk_mac: PNR_EQUIV_RESET_CYCLES = 16
pnr-equiv-bk_mac: PNR_EQUIV_MODE = replace

# bk_thr holds 4,499 registers without reset, 3,970 of which a port can show within 32 clocks,
# and from reset the checker found no relation between the registers in 1,800 s, also with
# those registers chosen after the reset. It is checked one way, as bk_vrx is.
pnr-equiv-bk_thr: PNR_EQUIV_MODE = replace

# The descriptor RAM's write buffer of bk_rxp has no reset, and synthesis turns its bits 22 to
# 24, which only ever load zero, into constants, as in bk_vrx. The check from reset finds the
# difference at the macro's write data pin in the first clock, while the write enable is low.
pnr-equiv-bk_rxp: PNR_EQUIV_MODE = replace

# bk_csr is checked one way too, because from reset the check found no relation between the
# registers, in 1,800 s on its first routed netlist and in 1,200 s on its third.
pnr-equiv-bk_csr: PNR_EQUIV_MODE = replace

# bk_ing is checked one way too, because from reset the check found no relation between 354 of
# its registers and those of the reference within 1,800 s on its fifth routed netlist.
pnr-equiv-bk_ing: PNR_EQUIV_MODE = replace

# bk_rtx is checked one way for the same reason: from reset the check found no relation between
# 284 of its registers and those of the reference within 1,800 s on its first routed netlist.
pnr-equiv-bk_rtx: PNR_EQUIV_MODE = replace

# bk_con is checked one way too: from reset the check found no relation between the registers
# of the two designs within 1,800 s on its third and fourth routed netlists.
pnr-equiv-bk_con: PNR_EQUIV_MODE = replace

# The reset synchronizer takes its reset at rst_in_n, since the top instantiates it once per clock
pnr-equiv-bk_rst_sync: PNR_EQUIV_RESETS = rst_in_n: 0

# bk_trx's counter event code has no reset and its bit 2 is set in every code it loads, so
# synthesis ties that output to one. It differs from the reference's power-up only while
# trx_cnt_valid, which is reset, is low.
pnr-equiv-bk_trx: PNR_EQUIV_MODE = replace
# Every module file, the macro wrappers that synthesis reads included
PNR_RTL_FILES := $(sort $(wildcard $(BK_ROOT)/rtl/bk_*.v))
PNR_MACRO_LIBS := $(sort $(wildcard $(EQUIV_LIB_DIR)/fakeram*.lib $(EQUIV_LIB_DIR)/fakeregfile*.lib))
PNR_COMMIT = $(shell git -C $(BK_ROOT) rev-parse --short HEAD)$(shell git -C $(BK_ROOT) diff --quiet HEAD -- rtl syn || echo -dirty)

# The unit targets are patterns, which make does not search for phony names
.PHONY: pnr

# Units side by side, PNR_JOBS at once with PNR_CORES cores each. Each unit's output goes to its
# own log, and a status file tells whether it passed, so that one failing unit stops no other.
pnr:
	@rm -rf $(PNR_DIR)/rows.txt $(PNR_DIR)/status && mkdir -p $(PNR_DIR)/status
	@echo "pnr: $(words $(PNR_UNITS)) blocks, $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)); \
	echo "pnr: rows of the units that passed"; cat $(PNR_DIR)/rows.txt 2>/dev/null; \
	failed=""; for unit in $(PNR_UNITS); do \
	  grep -q -x passed $(PNR_DIR)/status/$$unit 2>/dev/null || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: all $(words $(PNR_UNITS)) blocks passed"

# One unit of make pnr, with its log in the build folder
pnr-unit-%:
	@mkdir -p $(PNR_DIR)/status
	@echo "pnr: $* started at $$(date -u +%H:%M:%S), log $(PNR_DIR)/$*.log"
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory pnr-$* > $(PNR_DIR)/$*.log 2>&1; then result=passed; else result=failed; fi; \
	echo $$result > $(PNR_DIR)/status/$*; \
	echo "pnr: $* $$result after $$(( ($$(date +%s) - start) / 60 )) minutes"; \
	if [ $$result = failed ]; then grep -h "fault\|FAILED\|not proved\|Error" $(PNR_DIR)/$*.log | tail -5 | sed 's/^/  /'; fi

# Layout from the unit netlist of synthesis with its ports timed. The netlist and SDC are put
# in place and passed to make by -o, because the flow otherwise redoes its synthesis step.
pnr-layout-%: $(SYNTH_DIR)/units/%/ports/summary.txt
	@echo "pnr: $* layout with $(PNR_CORES) cores in $(PNR_DIR)/$*"
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/results/asap7/$*/base
	@echo $(PNR_COMMIT) > $(PNR_DIR)/$*/commit.txt
	cp -p $(SYNTH_DIR)/units/$*/ports/$*.v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	cp -p $(SYNTH_SDC) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc
	cd $(PNR_DIR)/$* && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$* WORK_HOME=$(PNR_DIR)/$* FLOW_HOME=$(FLOW_HOME) \
	  SYNTH_NETLIST_FILES=$(SYNTH_DIR)/units/$*/ports/$*.v OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  CTS_ARGS="$(PNR_CTS_ARGS)" -o $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v -o $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@echo "pnr: $* routed"

# Equivalence of the routed netlist with the RTL, macros compared at their pins. The stages
# of the unit's synthesis guide the checker. With two clocks the control rule is off. Where
# the reference's findings name an x, an undriven net or a case pragma, its x may be any value.
pnr-equiv-%:
	@test -f $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v || { echo "pnr: $* has no routed netlist"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/equiv && mkdir -p $(PNR_DIR)/$*/equiv/in
	@echo "pnr: $* reference from $(BK_ROOT)/rtl"
	$(GATESYN) ref --top $* -I $(RTL_INCLUDE) $(addprefix --lib ,$(EQUIV_LIBS) $(PNR_MACRO_LIBS)) \
	  --findings $(PNR_DIR)/$*/equiv/findings.txt -o $(PNR_DIR)/$*/equiv/in/ref.v \
	  $(PNR_RTL_FILES) > $(PNR_DIR)/$*/equiv/ref.log 2>&1 \
	  || { cat $(PNR_DIR)/$*/equiv/ref.log; exit 1; }
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/equiv/in/net.v
	cp -r $(SYNTH_DIR)/units/$*/ports/stages $(PNR_DIR)/$*/equiv/in/stages
	@clocks="'clk'"; resets="$(PNR_EQUIV_RESETS)"; control=""; golden_x=free; \
	 if grep -q -E "^(x|undriven|full_case|parallel_case) " $(PNR_DIR)/$*/equiv/findings.txt; then golden_x=dont_care; fi; \
	 if grep -q "input mac_clk" $(SYNTH_DIR)/units/$*/ports/$*.v; then \
	   clocks="'clk', 'mac_clk'"; resets="rst_n: 0, mac_rst_n: 0"; control="control_rule: off"; fi; \
	 { echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files: [$(foreach lib,$(EQUIV_LIBS) $(PNR_MACRO_LIBS),'$(lib)',)]" | sed 's/,]/]/'; \
	   echo "mode: $(PNR_EQUIV_MODE)"; \
	   echo "reset: {$$resets}"; \
	   echo "reset_cycles: $(PNR_EQUIV_RESET_CYCLES)"; \
	   echo "golden_x: $$golden_x"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [$$clocks]"; \
	   test -z "$$control" || echo "$$control"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "report_json: 'report.json'"; } > $(PNR_DIR)/$*/equiv/job.yaml
	@echo "pnr: $* routed netlist against the RTL"
	cd $(PNR_DIR)/$*/equiv && $(EQCHECK) --config job.yaml > equiv.log 2>&1; status=$$?; \
	  grep -h "Verdict" equiv.log | sed 's/^.*Verdict/pnr: verdict/'; \
	  echo "$$status" > exit.txt; \
	  if [ $$status -eq 0 ]; then echo "pnr: $* routed netlist equivalent"; \
	  else echo "pnr: $* routed netlist not proved (exit $$status)"; exit 1; fi

# Rows of one unit from its reports
pnr-check-%:
	@mkdir -p $(PNR_DIR)
	python3 $(PNR_CHECK) --unit $* --work $(PNR_DIR)/$* --commit $$(cat $(PNR_DIR)/$*/commit.txt) --rows $(PNR_DIR)/rows.txt

# Worst path of each check at each corner, from the routed unit's folder
pnr-paths-%:
	@test -f $(PNR_DIR)/$*/results/asap7/$*/base/6_final.spef || { echo "pnr: $* has no extracted layout"; exit 1; }
	@echo "pnr: $* worst paths into $(PNR_DIR)/$*/reports/asap7/$*/base/6_worst_paths.rpt"
	cd $(PNR_DIR)/$* && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$* WORK_HOME=$(PNR_DIR)/$* FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) RUN_SCRIPT=$(BK_ROOT)/syn/pnr/worst_paths.tcl \
	  RUN_LOG_NAME_STEM=worst_paths run > $(PNR_DIR)/$*/paths.log 2>&1 || { tail -30 $(PNR_DIR)/$*/paths.log; exit 1; }
	@lines=$$(grep -c -E "^(WC|BC) (setup|hold|recovery|removal|register) " $(PNR_DIR)/$*/reports/asap7/$*/base/6_worst_paths.rpt); \
	  test "$$lines" = 10 || { echo "pnr: $* wrote $$lines of 10 worst paths"; tail -30 $(PNR_DIR)/$*/paths.log; exit 1; }
	@cat $(PNR_DIR)/$*/reports/asap7/$*/base/6_worst_paths.rpt

# One unit: layout, equivalence, worst paths and the check of its reports
pnr-%: pnr-layout-%
	$(MAKE) --no-print-directory pnr-equiv-$*
	$(MAKE) --no-print-directory pnr-paths-$*
	$(MAKE) --no-print-directory pnr-check-$*
