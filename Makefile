# Waipu-RDC build and test

SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
JOBS         ?= $(shell nproc)

TOP_F        := rtl/wp_top.f
RTL_FILES    := $(shell sed -e 's/\#.*//' $(TOP_F))
# Benches in build order, the longest build and run after the short model build
BENCHES      := model_selftest tb_top tb_sova tb_timing tb_ldpc
CI_BENCHES   ?= model_selftest tb_top tb_sova tb_timing tb_ldpc

# Top-level test selections
TOP_CI_ARGS  ?= +test=ci
TOP_ALL_ARGS ?= +test=all

# Verilate without building, then compile the generated code with dv/bench.mk.
# That file compiles the bench's own classes at -O0 and the design at -O2,
# because the bench's test tasks become one huge coroutine that GCC takes half
# an hour to optimize. Output groups are off, because a few huge concatenated
# files compile slowly.
VFLAGS_BENCH := --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/model -j $(JOBS) --output-groups 0 \
                -CFLAGS "-Idv/model -I$(CURDIR)/dv/model" -LDFLAGS -lm dv/bench.vlt $(COVER_FLAGS) \
                $(BENCH_EXTRA_FLAGS)
SIM_ARGS     ?= +verilator+rand+reset+2 +verilator+seed+1

# Coverage instrumentation, set only by the coverage build
COVER_FLAGS  ?=

# Verilator options and file lists that the gate-level top-level build sets
BENCH_EXTRA_FLAGS ?=
bench_files = $(or $(BENCH_FILES_$(1)),dv/$(1)/files.f)

# Verilator emits the detector engine's code once per instance, so the benches
# that hold all eight engines share one library of it. The library is
# verilated with the headers alone on its search path, so that a module
# missing from ENGINE_FILES fails the build instead of being found in rtl/.
ENGINE_BENCHES := tb_sova tb_top
ENGINE_FILES   := rtl/wp_acs.v rtl/wp_ddnp.v rtl/wp_sova_mask.v rtl/wp_sova_pm.v rtl/wp_sova_walk.v rtl/wp_sova_in.v \
                  rtl/wp_sova_out.v rtl/wp_sova.v dv/assert/wp_sova_chk.sv
ENGINE_DIR     := $(BUILD)/engine
VFLAGS_ENGINE  := --cc --lib-create wp_sova --top-module wp_sova --assert \
                  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
                  -I$(ENGINE_DIR)/include -j $(JOBS) --output-groups 0 $(COVER_FLAGS) $(ENGINE_EXTRA_FLAGS)

# The gate-level top-level build verilates the engine's netlist instead
ENGINE_SOURCES     ?= $(ENGINE_FILES)
ENGINE_EXTRA_FLAGS ?=

# Sub-makes join the jobserver when make runs with -j, and take JOBS otherwise
SUB_JOBS      = $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))

# Cache objects with ccache where it is installed, so that mutant builds reuse
# every object their fault does not touch
OBJCACHE     ?= $(shell command -v ccache 2>/dev/null | sed -e 's|.*/||')
CCACHE_DIR   ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all build-engine lint lint-verilator lint-slang elab test test-full test-long model-selftest path-memory accuracy acs-slice formal \
        mutants mutants-ci mutant-proofs ram-macros coverage coverage-report coverage-ci clean

all: lint elab test

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on wp_top"
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f $(TOP_F) --top-module wp_top

lint-slang:
	@echo "lint: slang on wp_top"
	$(SLANG) -Irtl --top wp_top -f $(TOP_F)

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets,
# then flatten the design and reject loops that pass through module ports.
# The sources are read with -defer, so that each module is elaborated only with
# the parameters it is used with and not first with its defaults.
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_verilog -defer -Irtl $(RTL_FILES); script syn/elab.ys"
	@echo "elab: no latch, loop, undriven or multiply driven net, and no loop in the flattened design"

# Bit-true model self-test
build-model_selftest: FORCE
	@mkdir -p $(BUILD)/model_selftest
	@rm -f $(BUILD)/model_selftest/Vmodel_selftest
	cc -O2 -std=c11 -Idv/model -o $(BUILD)/model_selftest/Vmodel_selftest dv/model/*.c -lm
	@echo "build: model_selftest built"

model-selftest: build-model_selftest
	$(BUILD)/model_selftest/Vmodel_selftest

# Long path-memory comparison of the model, kept out of CI
path-memory: build-model_selftest
	$(BUILD)/model_selftest/Vmodel_selftest --path-memory

# Fixed-point loss sweep of the model, kept out of CI
accuracy:
	@mkdir -p $(BUILD)/accuracy
	cc -O2 -std=c11 -Idv/model -o $(BUILD)/accuracy/wp_accuracy \
	  $(filter-out dv/model/wp_model_selftest.c,$(wildcard dv/model/*.c)) \
	  dv/model/accuracy/wp_accuracy.c -lm
	$(BUILD)/accuracy/wp_accuracy tests/cases $(ACCURACY_ARGS)

# Build and run one Verilator bench. The bench's binary is removed first, so
# that a failed build leaves none behind.
build-tb_%: FORCE
	@mkdir -p $(BUILD)/tb_$*
	@rm -f $(BUILD)/tb_$*/Vtb_$*
	$(if $(filter tb_$*,$(ENGINE_BENCHES)),$(call engine_bench_build,tb_$*),$(call bench_build,tb_$*,-f dv/tb_$*/files.f))
	@echo "build: tb_$* built"

define bench_build
	$(VERILATOR) $(VFLAGS_BENCH) $(2) --top-module $(1) -Mdir $(BUILD)/$(1) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(BUILD)/$(1) -f V$(1).mk -f $(CURDIR)/dv/bench.mk $(SUB_JOBS) V$(1) \
	  >> $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }
endef

# Verilate the engine into its library
build-engine: FORCE
	@mkdir -p $(ENGINE_DIR)/include
	cp rtl/*.vh $(ENGINE_DIR)/include/
	$(VERILATOR) $(VFLAGS_ENGINE) $(ENGINE_SOURCES) -Mdir $(ENGINE_DIR) > $(ENGINE_DIR)/build.log 2>&1 \
	  || { tail -40 $(ENGINE_DIR)/build.log; exit 1; }
	$(if $(COVER_FLAGS),$(ENGINE_KEEP))
	$(MAKE) --no-print-directory -C $(ENGINE_DIR) -f Vwp_sova.mk -f $(CURDIR)/dv/bench.mk $(SUB_JOBS) \
	  libwp_sova.a >> $(ENGINE_DIR)/build.log 2>&1 || { tail -40 $(ENGINE_DIR)/build.log; exit 1; }

$(addprefix build-,$(ENGINE_BENCHES)): build-engine

# The generated main writes coverage after the final blocks, and the library
# wrapper's final block deletes the engine with its coverage counters. A
# coverage build therefore drops that final call and keeps the engines.
define ENGINE_KEEP
sed -i -e '/protectlib_final(handle__V);/d' $(ENGINE_DIR)/wp_sova.sv
endef

# Build the bench from its file list less the engine's files, on the library's
# wrapper
define engine_bench_build
	sed -e 's/#.*//' $(call bench_files,$(1)) | while read -r word path; do \
	  if [ "$$word" = "-f" ]; then sed -e 's/#.*//' "$$path"; else echo $$word $$path; fi; \
	done | sed -e 's/[[:space:]]*$$//' -e '/^$$/d' \
	  | grep -v -x -F $(foreach file,$(ENGINE_FILES),-e $(file)) > $(BUILD)/$(1)/bench_files.f
	$(call bench_build,$(1),$(ENGINE_DIR)/wp_sova.sv -f $(BUILD)/$(1)/bench_files.f \
	  $(abspath $(ENGINE_DIR))/libwp_sova.a)
endef

bench-%: build-% FORCE
	@echo "bench: running $*"
	@cd $(CURDIR) && set -o pipefail && $(BUILD)/$*/V$* $(SIM_ARGS) $(PLUSARGS) 2>&1 | tee $(BUILD)/$*/run.log

# All self-checking tests of the CI set. The benches are built by one make
# that shares JOBS among them, and each runs as soon as it is built.
test:
	@python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --split tb_top --benches "$(CI_BENCHES)" --known dv/known_failures.txt \
	  --bench-args tb_top "$(TOP_CI_ARGS)"

# Every bench, including those that hold the whole detector array
test-full:
	@python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --split tb_top --benches "$(BENCHES)" --known dv/known_failures.txt \
	  --bench-args tb_top "$(TOP_ALL_ARGS)"

# Longer runs kept out of CI
test-long:
	@python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --split tb_top --benches "tb_top" --plusargs "+test=long" \
	  --known dv/known_failures.txt

# Line, toggle and functional coverage of tb_top over the directed tests, in a
# build of its own with the engine library instrumented too
COVER_BUILD  ?= $(BUILD)/cov
COVER_JOBS   ?= $(JOBS)
COVER_ARGS   ?= $(TOP_ALL_ARGS)

coverage:
	$(MAKE) --no-print-directory BUILD=$(COVER_BUILD) JOBS=$(JOBS) \
	  COVER_FLAGS="--coverage-line --coverage-toggle --coverage-user" build-tb_top
	python3 dv/coverage.py --build $(COVER_BUILD) --jobs $(COVER_JOBS) --plusargs "$(COVER_ARGS)" \
	  --known dv/known_failures.txt

# Report the merged data in COVER_BUILD again, with no build and no test run
coverage-report:
	python3 dv/coverage.py --build $(COVER_BUILD) --report-only

# Line coverage of the tb_top CI set, failing below the line target in any unit.
# write_mtr and write_wrong_length join the set here alone, because without them
# the block decode and the write intake stay below the target.
# It builds in a folder of its own with its own object cache, so that the plain
# benches of make test stay the unmutated benches of the mutant runs and their
# cached objects stay those of the plain build. dv/cover_rtl.vlt leaves the
# bench's own files uninstrumented, because only points in rtl/ are counted and
# the instrumented test tasks cost about three times the build and run time.
COVER_CI_BUILD ?= $(BUILD)/cov-ci
COVER_CI_ARGS  ?= $(TOP_CI_ARGS),write_mtr,write_wrong_length

coverage-ci:
	$(MAKE) --no-print-directory BUILD=$(COVER_CI_BUILD) JOBS=$(JOBS) COVER_FLAGS="--coverage-line dv/cover_rtl.vlt" \
	  CCACHE_DIR=$(abspath $(COVER_CI_BUILD))/ccache build-tb_top
	python3 dv/coverage.py --build $(COVER_CI_BUILD) --jobs $(COVER_JOBS) --plusargs "$(COVER_CI_ARGS)" \
	  --known dv/known_failures.txt --lines-only --fail-below

# Deliberate one-line RTL faults, each applied to a copy of the tree and run
# against the bench and tests its row names. The unmutated benches are taken
# from BUILD when they are newer than every source, as they are after make test.
MUTANT_JOBS       ?= $(shell nproc)
MUTANT_HEAVY      ?= 2
MUTANT_TIMEOUT    ?= 1800
MUTANT_CI_BENCHES ?= tb_ldpc tb_sova tb_timing tb_top ram_macros
MUTANT_BUILD_JOBS ?= 1
MUTANT_HEAVY_JOBS ?= 2
MUTANT_WRAPPER    ?=
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_FLAGS       = --work $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
                     --heavy $(MUTANT_HEAVY) --timeout $(MUTANT_TIMEOUT) \
                     --proof-timeout $(MUTANT_PROOF_TIMEOUT) \
                     --build-jobs $(MUTANT_BUILD_JOBS) --heavy-build-jobs $(MUTANT_HEAVY_JOBS) \
                     --build-wrapper "$(MUTANT_WRAPPER)" --base-build $(abspath $(BUILD))

mutants:
	@python3 dv/mutants/run.py $(MUTANT_FLAGS)

mutants-ci:
	@python3 dv/mutants/run.py $(MUTANT_FLAGS) --benches "$(MUTANT_CI_BENCHES)"

# Equivalence proofs of the surviving mutant rows and their controls, alone.
# The mutant runs above run them as well, for every listed row that survives.
mutant-proofs:
	@python3 syn/eqy/prove.py $(abspath $(BUILD)) --timeout $(MUTANT_PROOF_TIMEOUT)

# Bounded checks of every single-port RAM shape, macro-mapped and behavioural
ram-macros:
	@python3 syn/eqy/ram_macros.py $(abspath $(BUILD))/ram_macros

# ACS slice synthesis and timing at the slow corner
acs-slice:
	OUT=$(CURDIR)/$(BUILD)/acs sh syn/acs/run.sh

# Scheduler proofs at reduced size and the detector picker proof. Every task
# runs, each with a time limit, and the run closes with one count. A task that
# reaches its limit fails.
FORMAL_JOBS  ?= sched:order sched:size sched:held sched:work sched:slot sched:store sched:reach \
                sched:fullgate sched:progress det_pick:prove det_pick:reach
FORMAL_LIMIT ?= 1800

formal:
	@python3 syn/formal/run.py $(BUILD)/formal --limit $(FORMAL_LIMIT) $(FORMAL_JOBS)

# Unit synthesis and slow-corner timing
include syn/synth/synth.mk

# Unit layout and gate-level simulation
include syn/pnr/pnr.mk

clean:
	rm -rf $(BUILD)

FORCE:
