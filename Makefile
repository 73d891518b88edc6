# Coriander-FRB build targets

PYTHON ?= python3
JOBS ?= 4
BUILD ?= build
TOP := cor_top
TOP_LIST := rtl/cor_top.f
UNIT_LISTS := $(wildcard rtl/cor_front.f rtl/cor_fft.f rtl/cor_stream.f rtl/cor_regs.f rtl/cor_detect.f rtl/cor_dedisp.f rtl/cor_boxcar.f)
COMMON_LIST := $(BUILD)/lists/cor_common.f
LIST_DIR := $(BUILD)/lists

include tools/tools.mk

.PHONY: all lint elab synth test formal gen-check lists clean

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
ELAB_UNITS := cor_ingest cor_pfb cor_fft cor_requant cor_ring cor_mem cor_regs cor_detect cor_normalize cor_dedisp cor_boxcar cor_sifter

elab: lists
	@status=0; \
	for top in $(TOP) $(ELAB_UNITS); do \
	  $(ELAB) $$top $(LIST_DIR)/cor_top.f $(BUILD)/elab/$$top || status=1; \
	done; \
	exit $$status

# Synthesize the whole design at full size and time it at the slow corner
synth: lists
	$(SYNTH) $(LIST_DIR)/cor_top.f syn/cor_top.sdc $(BUILD)/synth

# Check that the committed FFT constant package matches its generator
gen-check:
	$(PYTHON) rtl/gen/cor_fft_gen.py --check

# Run every test on both simulators, counting coverage in Verilator. The
# coverage build of the top testbench took over 20 minutes on a loaded
# machine, so builds get an hour.
test:
	$(PYTHON) dv/run.py -j $(JOBS) --coverage --build-timeout 3600 --build-dir $(BUILD)/tests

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
