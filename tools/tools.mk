# Simulator, synthesis and lint commands of the flow

# Simulator: compiles and runs one testbench, exits non-zero on $error or a failed assertion. A run
# ends at its first error, because one error already fails the test or kills the mutant. Each run
# takes one thread, since the runners keep one run on every core. Code generation gets one thread
# too, because by default it starts one per core, and that cost top-level tests about 30% more
# processor time for the same log.
SIM_CMD := poppy sim --seed 1 --threads 1 --build-threads 1 --stop-after-errors 1
SIM_BUILD_CMD := poppy sim --lint-only
# Several runs of one testbench from one build: OUT_DIR ROW_TIMEOUT LANES_FILE COMPILE_ARGS...
SIM_BATCH_CMD := bash tools/sim_batch.sh
# Random two-state start of the design under test; the test runner fills in its seed and module
SIM_START := --two-state=random:@SEED@ --two-state-module @MODULE@

# Synthesis lint: latches, combinational loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# Full-size synthesis for ASAP7
SYNTH_CMD := bash tools/synth.sh


.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not installed"; exit 1; }; \
	done

# Layout of units with the router flow, equivalence of the routed netlists, gate-level runs and
# area per unit
PNR_CMD := bash tools/pnr.sh
EQUIV_CMD := bash tools/equiv.sh
GATE_CMD := bash tools/gate_sim.sh
AREA_CMD := bash tools/area.sh
