# Team tool commands for the Makefile

ELAB := bash tools/elab.sh
SYNTH := bash tools/synth.sh
UNIT_SYNTH := bash tools/unit_synth.sh
PNR_EXE := $(shell command -v laypnr)
EQUIV := bash tools/equiv.sh
GATE_SIM := bash tools/gate_sim.sh
GATE_SMOKE := bash tools/gate_smoke.sh
