# Gate-level simulation of each build

GLS_CASE_small ?= small_reset
GLS_CASE_large ?= large_pair_gap
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_INTERNAL  = exp_ring exp_cv exp_hp exp_chirps
GLS_SIM_OPTS  = -nospecify
gls_sources   = rtl/brk_$(1).f $(shell grep -v '^[-+/#]' rtl/brk_$(1).f) $(wildcard rtl/*.vh) \
                tools/synth.tcl syn/constraints.sdc

# Synthesize again when the RTL, the script or the constraints are newer
$(BUILD_DIR)/synth/small/brk_rsp.v: $(call gls_sources,small)
	@echo "== gls-small: netlist older than its sources, synthesizing"
	$(MAKE) --no-print-directory synth-small

$(BUILD_DIR)/synth/large/brk_rsp.v: $(call gls_sources,large)
	@echo "== gls-large: netlist older than its sources, synthesizing"
	$(MAKE) --no-print-directory synth-large

.PHONY: gls-small gls-large
gls-small gls-large: gls-%: $(BUILD_DIR)/synth/%/brk_rsp.v
	@$(eval GLS_BUILD := $*)
	@$(eval GLS_DIR := $(BUILD_DIR)/gls/$*)
	@$(eval GLS_RUN_CASE := $(or $(GLS_CASE),$(GLS_CASE_$*)))
	@echo "== gls-$*: netlist $<"
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, no ASAP7 cell models"; exit 1; }
	@for file in $(GLS_CELLS); do test -f $$file || { echo "missing cell model: $$file"; exit 1; }; done
	@test -n "$(filter %RVT_TT_201020.v,$(GLS_CELLS))" || { echo "no ASAP7 RVT cell models in $(GLS_CELL_DIR)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	sed 's/^module brk_rsp(/module brk_rsp_gates(/' $< > $(GLS_DIR)/brk_rsp_gates.v
	@test "$$(grep -c '^module brk_rsp_gates(' $(GLS_DIR)/brk_rsp_gates.v)" = 1 || { echo "netlist has no top module brk_rsp"; exit 1; }
	@echo "== gls-$*: plant and model for $(GLS_RUN_CASE)"
	python3 dv/plant/make_case.py dv/tests/cases/$(GLS_RUN_CASE).json $(GLS_DIR)/$(GLS_RUN_CASE)
	python3 dv/model/run_model.py $(GLS_DIR)/$(GLS_RUN_CASE)
	@echo "== gls-$*: expecting nothing on the observation wires, which the netlist lacks"
	@for name in $(GLS_INTERNAL); do : > $(GLS_DIR)/$(GLS_RUN_CASE)/$$name.txt; done
	@echo "== gls-$*: netlist simulation from unknown values, seed $(SEED)"
	@rm -f $(GLS_DIR)/sim.status; start=$$(date +%s); \
	{ $(SIM) $(GLS_SIM_OPTS) $(shell grep '^-G' rtl/brk_$*.f) $(GLS_CELLS) -f syn/models/macros.f $(GLS_DIR)/brk_rsp_gates.v \
	    -f dv/gls/gls.f --top tb_rsp --seed $(SEED) +case=$(GLS_DIR)/$(GLS_RUN_CASE); \
	  echo $$? > $(GLS_DIR)/sim.status; } 2>&1 | tee $(GLS_DIR)/sim.log; \
	echo "   netlist simulation took $$(( $$(date +%s) - start )) s"; \
	test "$$(cat $(GLS_DIR)/sim.status)" = 0 || { echo "FAIL gls-$*: simulator exit $$(cat $(GLS_DIR)/sim.status)"; exit 1; }
	@grep -q '^PASS$$' $(GLS_DIR)/sim.log || { echo "FAIL gls-$*: the testbench did not pass"; exit 1; }
	@grep -q '^gls: every control output known' $(GLS_DIR)/sim.log || { echo "FAIL gls-$*: control outputs not shown known"; exit 1; }
	@echo "PASS gls-$*"
