# Tool commands for the Makefile
#
# Every command, option and message of the team's simulator, synthesis,
# place-and-route and equivalence tools stays in this folder.

# Simulation: $(SIM) -f LIST.f FILES --top TB --seed N [+plusargs]
SIM            ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINE      = -D$(1)

# Simulator options that the coverage model in Verilator leaves out
SIM_COVERAGE_SKIP = --skip=--two-state= --skip-value=--two-state-module

# Design-rule lint of the whole design: no latch, loop, undriven or multiply driven net
ELAB_LINT      ?= gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH          ?= gatesyn
PNR_EXE        ?= /usr/local/bin/laypnr
EQCHECK        ?= eqcheck
SYNTH_THREADS  ?= 3

# Check that every tool named here is installed
TOOLS_REQUIRED := poppy gatesyn

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_REQUIRED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools present: $(TOOLS_REQUIRED)"

# Synthesis of a build at the slow corner with the ASAP7 macros
ASAP7_LIBS  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib, \
                    $(ASAP7_LIBS)/asap7sc7p5t_$(group))
SYNTH_MACRO_LIBS = $(wildcard $(ASAP7_LIBS)/fakeram*.lib $(ASAP7_LIBS)/fakeregfile*.lib)

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" $(SYNTH) tools/synth.tcl rtl/brk_$*.f $(BUILD_DIR)/synth/$* $(SYNTH_THREADS) \
	  > $(BUILD_DIR)/synth/$*/synth.log 2>&1 || { tail -n 40 $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	@grep -iE "worst|slack|area|macro" $(BUILD_DIR)/synth/$*/synth.log | head -n 20

# Synthesis of one unit of a build: make synth-unit UNIT=brk_ingest BUILD=small
synth-unit:
	@mkdir -p $(BUILD_DIR)/synth/$(BUILD)-$(UNIT)
	SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" $(SYNTH) tools/synth.tcl rtl/brk_$(BUILD).f $(BUILD_DIR)/synth/$(BUILD)-$(UNIT) $(SYNTH_THREADS) $(UNIT) \
	  > $(BUILD_DIR)/synth/$(BUILD)-$(UNIT)/synth.log 2>&1 || { tail -n 40 $(BUILD_DIR)/synth/$(BUILD)-$(UNIT)/synth.log; exit 1; }
	@grep -iE "worst|slack|area|macro" $(BUILD_DIR)/synth/$(BUILD)-$(UNIT)/synth.log | head -n 20

# Registers and cells of every unit of a build: make synth-units BUILD=small
SYNTH_UNITS = brk_regs brk_ingest brk_rfft brk_clutter brk_track brk_bf brk_stft brk_feat brk_event

.PHONY: synth-units
synth-units:
	@for unit in $(SYNTH_UNITS); do \
	  echo "== synthesis of $$unit, $(BUILD) build"; \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit BUILD=$(BUILD) > /dev/null || exit 1; \
	done
	@python3 tools/unit_table.py $(BUILD_DIR)/synth $(BUILD) $(SYNTH_UNITS) | tee $(BUILD_DIR)/synth/units-$(BUILD).txt

# Gate-level simulation
include tools/gls.mk

# Layout and equivalence
include tools/pnr.mk

