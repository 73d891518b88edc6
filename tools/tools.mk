# Team tool commands for the Makefile

ELAB := bash tools/elab.sh
SYNTH := bash tools/synth.sh
