# Coriander-FRB build targets

PYTHON ?= python3
JOBS ?= 4
BUILD ?= build
TOP := cor_top
TOP_LIST := rtl/cor_top.f
UNIT_LISTS := $(wildcard rtl/cor_front.f rtl/cor_fft.f rtl/cor_stream.f rtl/cor_regs.f rtl/cor_detect.f rtl/cor_dedisp.f rtl/cor_boxcar.f rtl/cor_stokes.f)
COMMON_LIST := $(BUILD)/lists/cor_common.f
LIST_DIR := $(BUILD)/lists

include tools/tools.mk

.PHONY: all lint elab synth pnr pnr-unit gate-lists gate-smoke gate-reset test formal gen-check lists clean

all: lint elab test

# Expand nested -f lists and drop repeated files, because some tools refuse a
# file or package that is read twice.
FLATTEN = awk 'function expand(list, line, words, n, i, entry) { \
    if ((getline line < list) < 0) { print "missing file list " list > "/dev/stderr"; failed = 1; return } \
    do { sub(/\/\/.*/, "", line); sub(/\#.*/, "", line); n = split(line, words, " "); \
      if (n == 0) continue; \
      if (words[1] == "-f") { expand(words[2]); continue } \
      entry = words[1]; for (i = 2; i <= n; i++) entry = entry " " words[i]; \
      if (!seen[entry]++) print entry; \
    } while ((getline line < list) > 0); close(list) } \
  BEGIN { expand(ARGV[1]); exit failed }'

lists:
	@mkdir -p $(LIST_DIR)
	@$(FLATTEN) $(TOP_LIST) > $(LIST_DIR)/cor_top.f
	@grep -v -F $(foreach list,$(UNIT_LISTS) rtl/cor_top.sv,-e $(list)) $(TOP_LIST) > $(COMMON_LIST)
	@for list in $(UNIT_LISTS); do \
	  { echo "-f $(COMMON_LIST)"; echo "-f $$list"; } > $(LIST_DIR)/unit_$$(basename $$list); \
	  $(FLATTEN) $(LIST_DIR)/unit_$$(basename $$list) > $(LIST_DIR)/$$(basename $$list) || exit 1; \
	done

# Lint the top build and each unit list with Verilator and slang. A unit list
# holds several tops, so Verilator's MULTITOP warning is off for those runs.
lint: lists
	@status=0; \
	echo "lint $(TOP) (Verilator)"; \
	verilator --lint-only -Wall rtl/cor_waivers.vlt -f $(LIST_DIR)/cor_top.f --top-module $(TOP) || status=1; \
	echo "lint $(TOP) (slang)"; \
	slang -q -Werror -f $(LIST_DIR)/cor_top.f --top $(TOP) || status=1; \
	for list in $(UNIT_LISTS); do \
	  name=$$(basename $$list); \
	  echo "lint $$name (Verilator)"; \
	  verilator --lint-only -Wall -Wno-MULTITOP rtl/cor_waivers.vlt -f $(LIST_DIR)/$$name || status=1; \
	  echo "lint $$name (slang)"; \
	  slang -q -Werror -f $(LIST_DIR)/$$name || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; else echo "lint: passed"; fi; \
	exit $$status

# Read the whole design in synthesis and refuse latches, loops and bad drivers.
# The checks on built logic cover one top per run, so each unit top is read as
# well, which also covers a unit that the top does not yet instantiate.
ELAB_UNITS := cor_ingest cor_pfb cor_fft cor_requant cor_ring cor_mem cor_regs cor_detect cor_detect_stokes_term cor_normalize cor_dedisp cor_dedisp_tree cor_boxcar cor_sifter cor_stokes

elab: lists
	@status=0; \
	for top in $(TOP) $(ELAB_UNITS); do \
	  $(ELAB) $$top $(LIST_DIR)/cor_top.f $(BUILD)/elab/$$top || status=1; \
	done; \
	exit $$status

# Synthesize the whole design at full size and time it at the slow corner
synth: lists
	$(SYNTH) $(LIST_DIR)/cor_top.f syn/cor_top.sdc $(BUILD)/synth

# Lay out every unit of the top one by one with the flow in FLOW_HOME, or one
# unit (UNIT=cor_fft). Each unit is synthesized here, placed and routed by the
# flow at both corners, judged from the flow's reports, and its routed netlist
# is checked against its RTL. SIZES lists the build-size defines of a reduced
# build, and SIZE_NAME names its folder. A unit that passes 40,000 cells at
# full size is laid out at the reduced sizes below where the package can
# shrink it, and at full size where no build size reaches its logic.
# The units that cor_top instantiates. The executor is laid out inside the
# engine, and the full-Stokes units are not yet connected.
PNR_UNITS := $(filter-out cor_dedisp_tree cor_detect_stokes_term cor_stokes,$(ELAB_UNITS))
PNR_SIZES_cor_ring := COR_MAX_SEGMENTS=64
PNR_SIZES_cor_sifter := COR_MAX_CLUSTERS=4 COR_QUEUE_DEPTH=16
SIZES ?= $(PNR_SIZES_$(UNIT))
SIZE_NAME ?= $(if $(strip $(SIZES)),reduced,full)
PNR_CORES ?= 3
# The equivalence check of the detector's routed netlist leaves the bits of its
# registered squares open after an hour, so it gets two hours and more threads
EQUIV_BUDGET_cor_detect := 7200
EQUIV_THREADS_cor_detect := 5
PNR_DIR = $(BUILD)/pnr/$(UNIT)_$(SIZE_NAME)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(PNR_DIR) UNIT=$(UNIT) SIZE_NAME=$(SIZE_NAME) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/$(UNIT).v OPENROAD_EXE=$(PNR_EXE)

pnr: lists
	@status=0; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	exit $$status

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr: FAILED, no UNIT given"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	date +%s > $(PNR_DIR)/start_time
	$(UNIT_SYNTH) $(UNIT) $(LIST_DIR)/cor_top.f syn/cor_top.sdc $(PNR_DIR)/synth "$(SIZES)"
	@echo "pnr: placing and routing $(UNIT), log in $(PNR_DIR)/flow.log"
	@$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || { tail -20 $(PNR_DIR)/flow.log; \
	  echo "pnr: FAILED, the flow stopped (see $(PNR_DIR)/flow.log)"; exit 1; }
	@status=0; \
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(UNIT) $(SIZE_NAME) || status=1; \
	EQUIV_BUDGET_S=$(or $(EQUIV_BUDGET_$(UNIT)),3600) EQUIV_THREADS=$(or $(EQUIV_THREADS_$(UNIT)),3) $(EQUIV) $(UNIT) $(PNR_DIR)/synth $(PNR_DIR)/results/asap7/coriander/$(UNIT)_$(SIZE_NAME)/6_final.v \
	  $(PNR_DIR)/equiv || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED for $(UNIT)"; else echo "pnr: passed for $(UNIT)"; fi; \
	exit $$status

# Simulate the synthesized netlist of the top (from make synth, or GATE_NETLIST)
# with the kit's cell models and the macro models, without timing. gate-smoke
# runs top_smoke on it with every flop started at a random value (from an
# unknown start with GATE_FROM_X=1), on seed 1 unless GATE_SEEDS is set and
# with a longer time-out, because the netlist runs far slower than the RTL.
# gate-reset checks from an unknown start that every control output is known
# once reset ends.
GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/cor_top.v
GATE_SEEDS ?= 1
GATE_TIMEOUT ?= 5400
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-lists: lists
	@test -s $(GATE_NETLIST) || { echo "gate: FAILED, no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(CELL_MODELS))" || { echo "gate: FAILED, no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "-nospecify"; grep -E '_pkg\.sv$$' $(LIST_DIR)/cor_top.f; \
	  grep -E '^rtl/asap7/fake' $(LIST_DIR)/cor_top.f; echo $(GATE_NETLIST); \
	  for model in $(CELL_MODELS); do echo $$model; done; } > $(GATE_DIR)/cor_gate.f
	@{ cat $(GATE_DIR)/cor_gate.f; grep -v -e '^-f rtl/cor_top.f' -e 'tb_main.sv' dv/tb/cor_tb.f; } > $(GATE_DIR)/cor_tb_gate.f

gate-smoke: gate-lists
	$(GATE_SMOKE) $(GATE_DIR)/cor_tb_gate.f tb_top dv/tests/top_smoke $(GATE_DIR)/smoke "$(GATE_SEEDS)" \
	  $(GATE_TIMEOUT) $(if $(GATE_FROM_X),unknown,random)

gate-reset: gate-lists
	@{ cat $(GATE_DIR)/cor_gate.f; echo dv/tb/tb_gate_reset.sv; } > $(GATE_DIR)/cor_reset_gate.f
	$(GATE_SIM) $(GATE_DIR)/cor_reset_gate.f tb_gate_reset $(GATE_DIR)/reset

# Check that the committed FFT constant package matches its generator
gen-check:
	$(PYTHON) rtl/gen/cor_fft_gen.py --check

# Run every test on both simulators, counting coverage in Verilator. The
# coverage build of the top testbench took over 20 minutes on a loaded
# machine, so builds get an hour. The runs that a test's release= key
# (simulators) or release_seeds= key (seeds) names run in release-test
# instead, which a release runs beside synth and pnr.
test:
	$(PYTHON) dv/run.py -j $(JOBS) --coverage --build-timeout 3600 --build-dir $(BUILD)/tests

.PHONY: release-test
release-test:
	$(PYTHON) dv/run.py -j $(JOBS) --release --build-timeout 3600 --build-dir $(BUILD)/release

# Merge the coverage of the last make test and check it against its targets
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage.py --build-dir $(BUILD)/tests --uncovered $(BUILD)/coverage/uncovered.txt

# Run every formal proof and fail on any result but a pass
formal:
	$(PYTHON) dv/formal/run.py -j $(JOBS) --build-dir $(BUILD)/formal

# Apply each fault of the mutation table to a copy and run its test
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --build-dir $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
