# Commands of the team's simulator and synthesis tool, included by the Makefile.

SIM_RUN := bash tools/cocotb_sim.sh

# Structural checks: no latch, no loop, no undriven or multiply driven net
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches -F $(FILELIST)

# Full-size synthesis to the slow corner of the reference PDK
SYNTH_CMD = bash tools/synth.sh $(TOP) $(FILELIST) $(BUILD)/synth

# Top-level tests start the block from a random state (two-state values drawn from the seed)
SIM_RANDOM_START = --two-state=random:$(START_SEED) --two-state-module $(TOP)

# Layout of one unit: synthesis, the stock flow on the router, equivalence of the routed netlist
PNR_CMD = bash tools/pnr.sh

# Gate-level frame of a netlist of the top
GATE_CMD = bash tools/gate.sh
