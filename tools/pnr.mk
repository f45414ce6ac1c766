# Layout of the units under OpenROAD-flow-scripts
#
# make pnr-unit UNIT=brk_regs BUILD=small synthesizes one unit, lays it out,
# whole or in the pieces that pnr/pieces.mk lists, and proves the routed
# netlist equal to the RTL. PNR_REDO=PIECE lays out only that piece again and
# takes the others from their last layout. A piece with a split of its own in
# pnr/pieces.mk is split once more along its listed submodules. Each routed
# rest is joined with its pieces under the name of the module it came from, so
# that its cells and macros keep the names of the RTL for the equivalence check.

include pnr/pieces.mk

PNR_UNITS  ?= brk_ingest brk_rfft brk_clutter brk_track brk_bf brk_stft brk_feat brk_event brk_regs
PNR_CORES  ?= 3
PNR_JOBS   ?= 2
PNR_ROOT    = $(abspath $(BUILD_DIR))/pnr
PNR_SDC     = $(abspath syn/constraints.sdc)
PNR_CONFIG  = $(abspath pnr/config.mk)
PNR_SPLIT   = $(PNR_SPLIT_$(UNIT))
PNR_NESTED  = $(foreach piece,$(PNR_SPLIT),$(if $(PNR_SPLIT_$(piece)),$(piece)))
PNR_KEEP    = $(PNR_SPLIT) $(foreach piece,$(PNR_NESTED),$(PNR_SPLIT_$(piece)))
PNR_SYNTH   = $(abspath $(BUILD_DIR))/synth/$(BUILD)-$(UNIT)
PNR_PIECES  = $(call pnr_pieces,$(UNIT))
PNR_REDO   ?= $(PNR_PIECES)
PNR_EQUIV   = $(PNR_ROOT)/equiv/$(BUILD)-$(UNIT)
PNR_RESTS   = $(if $(PNR_SPLIT),$(UNIT)_rest $(addsuffix _rest,$(PNR_NESTED)))
pnr_folder  = $(BUILD)-$(UNIT)$(if $(PNR_SPLIT),-$(1))
pnr_final   = $(PNR_ROOT)/$(call pnr_folder,$(1))/results/asap7/$(subst -,_,$(call pnr_folder,$(1)))/base/6_final.v

# Pieces of a unit, a split piece giving its rest and its own pieces
pnr_pieces = $(if $(PNR_SPLIT_$(1)),$(1)_rest $(foreach part,$(PNR_SPLIT_$(1)),\
               $(if $(PNR_SPLIT_$(part)),$(part)_rest $(PNR_SPLIT_$(part)),$(part))),$(1))

# Layout folders of every unit, BUILD-UNIT or BUILD-UNIT-PIECE, and the joined timing of each build
pnr_layouts = $(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS),$(if $(PNR_SPLIT_$(unit)),\
                $(foreach piece,$(call pnr_pieces,$(unit)),$(build)-$(unit)-$(piece)),$(build)-$(unit))) join-$(build))

.PHONY: pnr pnr-unit pnr-piece pnr-join pnr-report

# Every unit of both builds, two units at a time, then the table
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for build in $(BUILDS); do for unit in $(PNR_UNITS); do echo "$$build $$unit"; done; done | \
	  xargs -P $(PNR_JOBS) -L 1 sh -c 'mkdir -p $(PNR_ROOT); \
	    $(MAKE) --no-print-directory pnr-unit BUILD=$$0 UNIT=$$1 > $(PNR_ROOT)/$$0-$$1.log 2>&1; \
	    echo "   $$0 $$1 finished with exit $$?, log $(PNR_ROOT)/$$0-$$1.log"'
	@for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory pnr-join BUILD=$$build > $(PNR_ROOT)/join-$$build.log 2>&1; \
	  echo "   joined timing of $$build finished with exit $$?, log $(PNR_ROOT)/join-$$build.log"; done
	$(MAKE) --no-print-directory pnr-report

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" -a -n "$(BUILD)" || { echo "give UNIT and BUILD"; exit 1; }
	@for tool in $(SYNTH) $(PNR_EXE) $(EQCHECK) klayout; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "== pnr $(BUILD) $(UNIT): synthesis$(if $(PNR_SPLIT), keeping $(strip $(PNR_KEEP)))"
	SYNTH_KEEP="$(strip $(PNR_KEEP))" $(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) BUILD=$(BUILD)
	rm -rf $(PNR_SYNTH)/pieces $(PNR_EQUIV)
	mkdir -p $(PNR_SYNTH)/pieces
ifneq ($(PNR_SPLIT),)
	python3 pnr/split_netlist.py $(PNR_SYNTH)/$(UNIT).v $(UNIT) $(PNR_SYNTH)/pieces $(PNR_SPLIT)
	$(foreach piece,$(PNR_NESTED),python3 pnr/split_netlist.py $(PNR_SYNTH)/$(UNIT).v $(piece) $(PNR_SYNTH)/pieces $(PNR_SPLIT_$(piece)) && ) true
else
	cp $(PNR_SYNTH)/$(UNIT).v $(PNR_SYNTH)/pieces/$(UNIT).v
endif
	@status=0; for piece in $(PNR_REDO); do \
	  folder=$(BUILD)-$(UNIT)$(if $(PNR_SPLIT),-$$piece); \
	  $(MAKE) --no-print-directory pnr-piece BUILD=$(BUILD) PIECE=$$piece LAYOUT=$$folder \
	    NETLIST=$(PNR_SYNTH)/pieces/$$piece.v || status=1; \
	done; \
	{ $(foreach piece,$(PNR_PIECES),$(if $(filter $(piece),$(PNR_RESTS)),\
	    python3 pnr/join_pieces.py $(call pnr_final,$(piece)) $(PNR_SYNTH)/pieces/$(piece:_rest=)_join.json,\
	    cat $(call pnr_final,$(piece))) &&) true; } > $(PNR_SYNTH)/pieces/routed.v || status=1; \
	sh tools/pnr_equiv.sh rtl/brk_$(BUILD).f $(UNIT) $(PNR_SYNTH)/pieces/routed.v $(PNR_SYNTH)/stages $(PNR_EQUIV) || status=1; \
	exit $$status

# One layout from a netlist of cells and macros
PNR_WORK    = $(PNR_ROOT)/$(LAYOUT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(subst -,_,$(LAYOUT))/base
pnr-piece:
	@echo "== pnr $(BUILD) $(PIECE): layout in $(PNR_WORK)"
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_RESULTS) $(PNR_WORK)/logs
	cp $(NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_WORK) FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  PNR_DESIGN=$(PIECE) PNR_LAYOUT=$(LAYOUT) PNR_NETLIST=$(abspath $(NETLIST)) PNR_SDC=$(PNR_SDC) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  finish > $(PNR_WORK)/logs/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_WORK)/logs/flow.log; exit 1; }
	@cat $(PNR_WORK)/reports/asap7/$(subst -,_,$(LAYOUT))/base/6_checks.rpt

# Joined timing: the routed units under a synthesis of the top that keeps them
PNR_JOIN       = $(PNR_ROOT)/join-$(BUILD)
PNR_JOIN_SYNTH = $(abspath $(BUILD_DIR))/synth/$(BUILD)-join
pnr_comma      = ,
pnr_empty      =
pnr_join_units = $(foreach unit,$(PNR_UNITS),$(unit)$(if $(PNR_SPLIT_$(unit)),:$(subst $(pnr_empty) $(pnr_empty),$(pnr_comma),$(strip $(call pnr_pieces,$(unit))))))

PNR_JOIN_SOURCES = $(wildcard rtl/*.v rtl/*.vh rtl/*.f) tools/synth.tcl syn/constraints.sdc

# Synthesis of the top with the units kept, again only when its sources change
$(PNR_JOIN_SYNTH)/brk_rsp.v: $(PNR_JOIN_SOURCES)
	@test -n "$(BUILD)" || { echo "give BUILD"; exit 1; }
	@echo "== pnr join $(BUILD): synthesis of brk_rsp keeping $(PNR_UNITS)"
	@mkdir -p $(PNR_JOIN_SYNTH)
	SYNTH_KEEP="$(strip $(PNR_UNITS))" SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  $(SYNTH) tools/synth.tcl rtl/brk_$(BUILD).f $(PNR_JOIN_SYNTH) $(SYNTH_THREADS) brk_rsp \
	  > $(PNR_JOIN_SYNTH)/synth.log 2>&1 || { tail -n 40 $(PNR_JOIN_SYNTH)/synth.log; exit 1; }

pnr-join: $(PNR_JOIN_SYNTH)/brk_rsp.v
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(BUILD)" || { echo "give BUILD"; exit 1; }
	@command -v $(PNR_EXE) > /dev/null || { echo "missing tool: $(PNR_EXE)"; exit 1; }
	@echo "== pnr join $(BUILD): routed units under the top"
	rm -rf $(PNR_JOIN)
	python3 pnr/join_units.py $(PNR_JOIN_SYNTH)/brk_rsp.v $(PNR_ROOT) $(abspath $(BUILD_DIR))/synth $(BUILD) $(PNR_JOIN) \
	  $(pnr_join_units)
	@echo "== pnr join $(BUILD): timing at both corners"
	JOIN_DIR=$(PNR_JOIN) JOIN_SDC=$(PNR_SDC) JOIN_WC_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
	  JOIN_BC_LIBS="$(subst _SS_,_FF_,$(SYNTH_CELL_LIBS)) $(SYNTH_MACRO_LIBS)" \
	  $(PNR_EXE) -exit pnr/join_timing.tcl > $(PNR_JOIN)/timing.log 2>&1 \
	  || { tail -n 30 $(PNR_JOIN)/timing.log; exit 1; }
	@grep "^join:" $(PNR_JOIN)/timing.log

pnr-report:
	python3 pnr/layout_table.py $(PNR_ROOT) $(pnr_layouts)
