# Layout of the units under OpenROAD-flow-scripts
#
# make pnr-unit UNIT=brk_regs BUILD=small lays out one unit from its own
# synthesis run, then proves the routed netlist equal to the RTL.

PNR_UNITS  ?= brk_ingest brk_rfft brk_clutter brk_track brk_bf brk_stft brk_feat brk_event brk_regs
PNR_CORES  ?= 3
PNR_JOBS   ?= 2
PNR_SDC     = $(abspath syn/constraints.sdc)
PNR_CONFIG  = $(abspath pnr/config.mk)
PNR_WORK    = $(abspath $(BUILD_DIR))/pnr/$(BUILD)-$(UNIT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(BUILD)_$(UNIT)/base
PNR_NETLIST = $(abspath $(BUILD_DIR))/synth/$(BUILD)-$(UNIT)/$(UNIT).v
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
                WORK_HOME=$(PNR_WORK) FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
                PNR_UNIT=$(UNIT) PNR_BUILD=$(BUILD) PNR_NETLIST=$(PNR_NETLIST) PNR_SDC=$(PNR_SDC)

.PHONY: pnr pnr-unit pnr-report

# Every unit of both builds, two layouts at a time, then the table
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for build in $(BUILDS); do for unit in $(PNR_UNITS); do echo "$$build $$unit"; done; done | \
	  xargs -P $(PNR_JOBS) -L 1 sh -c '$(MAKE) --no-print-directory pnr-unit BUILD=$$0 UNIT=$$1 > /dev/null 2>&1; \
	    echo "   $$0 $$1 finished with exit $$?"'
	$(MAKE) --no-print-directory pnr-report

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" -a -n "$(BUILD)" || { echo "give UNIT and BUILD"; exit 1; }
	@echo "== pnr $(BUILD) $(UNIT): synthesis"
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) BUILD=$(BUILD)
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_RESULTS) $(PNR_WORK)/logs
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "== pnr $(BUILD) $(UNIT): layout in $(PNR_WORK)"
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish > $(PNR_WORK)/logs/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_WORK)/logs/flow.log; exit 1; }
	@cat $(PNR_WORK)/reports/asap7/$(BUILD)_$(UNIT)/base/6_checks.rpt
	sh tools/pnr_equiv.sh rtl/brk_$(BUILD).f $(UNIT) $(PNR_RESULTS)/6_final.v \
	  $(BUILD_DIR)/synth/$(BUILD)-$(UNIT)/stages $(PNR_WORK)/equiv

pnr-report:
	python3 pnr/layout_table.py $(BUILD_DIR)/pnr $(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),$(build)-$(unit)))
