# Team tool commands for the Makefile

ELAB := bash tools/elab.sh
