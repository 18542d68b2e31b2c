# Abadan-CDE build and test

SHELL        := /bin/bash
TOP          := abz_top
TOP_F        := rtl/abz_top.f
BUILD        := build
SEED         ?= 1
JOBS         ?= $(shell nproc)

VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys

VLT_WAIVERS  := rtl/lint/verilator.vlt
TIMED        := dv/scripts/timed.sh

# Every simulation is built with line and cover-point coverage of the RTL, so make coverage
# needs no run of its own. The testbench code is left out of the instrumentation.
SIM_FLAGS    := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
                -Irtl/include -Idv/tb -Idv/model -O2 -LDFLAGS -lz \
                --output-groups 2 --coverage-line --coverage-user dv/coverage/rtl_only.vlt
RUN_FLAGS    := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compile the simulations through ccache when it is installed, so that the Verilator runtime is
# compiled once for all the testbenches. The settings match the mutant run, which shares the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE          := ccache
export CCACHE_DIR        := $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Mutant rows run one per core, because a row spends most of its time in Verilator's front end
# and in the simulation, which use one core each
MUTANT_PARALLEL ?= $(shell nproc)

# Builds and runs of the tests share one queue of TEST_SLOTS jobs, longest first
TEST_SLOTS   ?= $(JOBS)
RUN_TESTS    := dv/scripts/run_tests.py $(BUILD)

UNIT_TESTS   := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))
# Read a test list as name:seed words, without comments and blank lines
read_list    = $(shell test -f $(1) && sed -e 's/\#.*//' -e '/^\s*$$/d' $(1) | awk '{print $$1 ":" $$2}')
TOP_TESTS    := $(call read_list,dv/tb/tests.list)
PERF_TESTS   := $(filter perf_%,$(TOP_TESTS))
PERF_DEEP_TESTS := $(call read_list,dv/tb/perf_deep.list)

# Macro build of the top level, with the ASAP7 RAM macro models in place of the flop arrays. The
# model pattern is expanded by run_tests.py, which fails the build when it matches no file. Its
# coverage data is merged with the rest, because only these runs reach the macro arms of the
# RAM wrappers, and the lines they share with the flop build only gain hits.
MACRO_TESTS  := smoke:1 ecc:16 random:18
MACRO_FLAGS  := +define+ABZ_ASAP7_MACROS rtl/prim/asap7/*.sv

# Both top-level builds compile their fast-path C++ at -O1, because gcc at -Os spends about
# 14 minutes on one file of the macro build, against 40 s at -O1. The flop build takes 420 s of
# CPU at -Os and 270 s at -O1, and its tests run as fast.
TOP_FLAGS    := $(SIM_FLAGS) -MAKEFLAGS OPT_FAST=-O1

# The inflate testbench runs its whole stimulus in one coroutine of about 84,000 lines of C++, the
# first file of its module. That file is compiled without optimization, like the files that run
# once, because gcc spends more than 8 minutes on it at -Os or -O1 and 40 s at -O0. The design's
# files keep -Os, since the test runs ten times longer at -O0. The build is split into one file
# per module, because the joined files of --output-groups would take the stimulus file back
# into an -Os group.
UNIT_FLAGS_inflate := --output-groups 0 -MAKEFLAGS --file=$(CURDIR)/dv/unit/inflate/build.mk

# Unit testbenches that run for a few seconds compile their model without optimization, which
# about halves their build time and adds a few seconds to the run. The Verilator runtime keeps
# -Os, so that ccache shares it with the other builds.
QUICK_FLAGS  := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0
UNIT_FLAGS_cksum      := $(QUICK_FLAGS)
UNIT_FLAGS_dma_rd     := $(QUICK_FLAGS)
UNIT_FLAGS_dma_wr     := $(QUICK_FLAGS)
UNIT_FLAGS_enc        := $(QUICK_FLAGS)
UNIT_FLAGS_formal_sva := $(QUICK_FLAGS)
UNIT_FLAGS_huff_tree  := $(QUICK_FLAGS)
UNIT_FLAGS_prim       := $(QUICK_FLAGS)
UNIT_FLAGS_prim_macro := $(QUICK_FLAGS)

# The match finder testbench is built at -O0 too. Its build took 280 s of CPU at -Os and 83 s
# at -O0, and its run 7 s and 100 s.
UNIT_FLAGS_lz_match   := $(QUICK_FLAGS)

export SIM_FLAGS TOP_FLAGS MACRO_FLAGS RUN_FLAGS $(filter UNIT_FLAGS_%,$(.VARIABLES))

.PHONY: all lint lint-verilator lint-slang lint-halo elab test test-all test-unit test-top test-top-macro perf perf-deep \
        corpus formal coverage \
        coverage-report mutants clean format \
        $(addprefix test-,$(UNIT_TESTS))

all: lint test elab formal

# Lint the shipped build with both front ends
lint:
	@$(TIMED) lint $(MAKE) --no-print-directory lint-verilator lint-slang lint-halo

lint-verilator:
	@echo "== lint: verilator -Wall on $(TOP_F)"
	$(VERILATOR) --lint-only -Wall -Irtl/include $(VLT_WAIVERS) -f $(TOP_F) --top-module $(TOP)

lint-slang:
	@echo "== lint: slang on $(TOP_F)"
	$(SLANG) -Irtl/include -f $(TOP_F) --top $(TOP) -q

# Check that the RAM rule counts the floorplan's macro halo
lint-halo:
	@echo "== lint: macro halo of rtl/prim/abz_ram_pkg.sv against syn/config.mk"
	@rule=$$(sed -n 's/.*MacroHalo[XY] = \([0-9]*\);/\1/p' rtl/prim/abz_ram_pkg.sv | xargs); \
	  floorplan=$$(awk '$$2 == "MACRO_PLACE_HALO" { print $$4 * 100, $$5 * 100 }' syn/config.mk); \
	  echo "RAM rule x y: $$rule, MACRO_PLACE_HALO x y: $$floorplan"; \
	  [ -n "$$rule" ] && [ "$$rule" = "$$floorplan" ] || \
	  { echo "lint: the RAM rule halo differs from MACRO_PLACE_HALO or was not found"; exit 1; }

# Elaborate in Yosys and reject latches, loops and bad drivers
elab:
	@echo "== elab: yosys read_slang on $(TOP_F)"
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp $(TIMED) elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Build the corpus from installed files and fixed seeds
corpus: $(BUILD)/corpus/manifest.txt

$(BUILD)/corpus/manifest.txt: $(wildcard dv/tests/cases/*.py dv/tests/cases/*.txt)
	python3 dv/tests/cases/make_corpus.py $(BUILD)/corpus

# Run every unit and top-level test, summarize, and keep the coverage data for make coverage
test:
	@$(TIMED) test $(MAKE) --no-print-directory test-all

test-all: corpus
	@rm -rf $(BUILD)/results $(BUILD)/coverage/data
	@mkdir -p $(BUILD)/results $(BUILD)/coverage/data
	@$(RUN_TESTS) $(addprefix unit:,$(UNIT_TESTS)) $(addprefix top:,$(TOP_TESTS)) \
	  $(addprefix top_macro:,$(MACRO_TESTS)) || true
	@dv/scripts/summarize.sh $(BUILD)/results README.md; status=$$?; \
	  date > $(BUILD)/coverage/data/complete; exit $$status

test-unit: corpus
	@$(RUN_TESTS) $(addprefix unit:,$(UNIT_TESTS))

$(addprefix test-,$(UNIT_TESTS)): test-%: corpus
	@$(RUN_TESTS) unit:$*

test-top: corpus
	@$(RUN_TESTS) $(addprefix top:,$(TOP_TESTS))

test-top-macro: corpus
	@$(RUN_TESTS) $(addprefix top_macro:,$(MACRO_TESTS))

# Prove the formal properties with SymbiYosys
formal:
	@echo "== formal: SymbiYosys on dv/formal"
	@TMPDIR=/tmp $(TIMED) formal dv/formal/run_formal.sh $(BUILD)/formal

# Judge line, branch and cover-point coverage of the data that make test left, running the
# tests first when the data is missing or older than a source file
coverage:
	@$(TIMED) coverage $(MAKE) --no-print-directory coverage-report

coverage-report:
	@if [ ! -f $(BUILD)/coverage/data/complete ] || \
	    [ -n "$$(find rtl dv/tb dv/unit dv/model dv/dpi dv/tests -newer $(BUILD)/coverage/data/complete -type f | head -n 1)" ]; then \
	  echo "== coverage: no current data from make test, running it first"; \
	  $(MAKE) --no-print-directory test-all || true; \
	fi
	@MACRO_TESTS="$(MACRO_TESTS)" dv/coverage/run_coverage.sh $(BUILD)/coverage

# Measure the performance figures alone
perf: corpus
	@$(RUN_TESTS) $(addprefix top:,$(PERF_TESTS))

# Measure the deep-mode throughput, which takes too long for make test. PERF_ARGS adds plusargs,
# for example +PERF_JOBS=4 +PERF_ALL_EFFORTS +MAX_CYCLES=20000000 for every effort.
perf-deep: corpus
	@RUN_FLAGS="$(RUN_FLAGS) $(PERF_ARGS)" $(RUN_TESTS) $(addprefix top:,$(PERF_DEEP_TESTS))

# Apply each deliberate fault of the mutant table to a copy and run its test
mutants: corpus
	@MUTANT_PARALLEL=$(MUTANT_PARALLEL) $(TIMED) mutants dv/mutants/run_mutants.sh

format:
	verible-verilog-format --inplace --flagfile=.verible-format $$(find rtl -name '*.sv')

clean:
	rm -rf $(BUILD)

include syn/Makefile.synth
