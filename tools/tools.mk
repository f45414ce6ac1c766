# Tool commands for the Makefile
#
# Every command, option and message of the team's simulator, synthesis,
# place-and-route and equivalence tools stays in this folder.

# Simulation: $(SIM) -f LIST.f FILES --top TB --seed N [+plusargs]
SIM            ?= poppy sim
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINE      = -D$(1)

# Design-rule lint of the whole design: no latch, loop, undriven or multiply driven net
ELAB_LINT      ?= gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH          ?= gatesyn
PNR_EXE        ?= /usr/local/bin/laypnr
EQCHECK        ?= eqcheck

# Check that every tool named here is installed
TOOLS_REQUIRED := poppy gatesyn

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_REQUIRED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools present: $(TOOLS_REQUIRED)"
