# Storsjon-ICE build, lint and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
COPT ?= -O1
# The _Slow files (constructors and initial values) run once, so they compile at
# -O0. At -O1 they took about half of a top-level build.
VFLAGS := --assert --x-assign unique --x-initial unique -Wno-fatal \
  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/common" -LDFLAGS "-lcrypto" \
  -MAKEFLAGS "OPT_FAST=$(COPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COPT)"
BUILDS := small large
UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

# Coverage builds, for make coverage and the mutant copies. The coverage setup of the top level
# is one function of about 20000 calls, which takes gcc over 20 minutes unless it is split. Each
# generated file compiles on its own (no output groups), so that a mutant rebuilds only the files
# its change touches and takes the rest from the compiler cache.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 500 --output-groups 0 \
  $(CURDIR)/dv/coverage_dump.cpp \
  -LDFLAGS "-Wl,--wrap=_ZN13VerilatedSymsC2EP16VerilatedContext -Wl,--wrap=_ZN13VerilatedSymsD2Ev"
ifdef COVERAGE
  VFLAGS += $(COV_FLAGS)
endif

# Compiler cache, shared with the mutant copies. Paths under the base folder are hashed relative
# to the build folder, so a copy's unchanged files match those of the main tree. Depend mode takes
# the headers from the compiler's .d files, which saves a preprocessor run on every miss.
ifneq ($(shell command -v ccache),)
  export OBJCACHE ?= ccache
  export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_DEPEND ?= 1
endif

.PHONY: all ci lint test elab mutants mutants-check clean
all: lint elab test

# The CI gate. The tests run once, on the coverage builds, and count both as
# the test result and for coverage.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) unit-paths
	$(MAKE) mutants-check
	$(MAKE) formal
	$(MAKE) coverage
	$(MAKE) mutants

# Lint every shipped build with Verilator -Wall and slang
lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/sj_$$b.f --top-module sj_top || exit 1; \
	  slang -q -f rtl/sj_$$b.f --top sj_top || exit 1; \
	done

# Read the design in Yosys and fail on latches, loops, undriven or multiply driven nets,
# and on any path from an input to an output that does not pass a flop
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -f rtl/sj_$$b.f --top sj_top; \
	    hierarchy -check -top sj_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$_DLATCH_*; check -assert; \
	    memory_unpack; write_json $(BUILD)/elab/$$b.json" || exit 1; \
	  python3 syn/port_paths.py $(BUILD)/elab/$$b.json --top sj_top --exclude clk rst_n || exit 1; \
	done

# Unit testbenches: dv/unit/<name>/files.f names sources and the top, *.cpp the harness
$(BUILD)/unit/%/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS) -Mdir $(@D) -o Vtb \
	  -f dv/unit/$*/files.f $(wildcard $(CURDIR)/dv/unit/$*/*.cpp) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

unit-%: $(BUILD)/unit/%/Vtb
	$(BUILD)/unit/$*/Vtb +verilator+seed+1 +verilator+rand+reset+2

# Top-level harness, one binary per build
-include dv/top/tests.mk

$(BUILD)/top_%/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS) -Mdir $(@D) -o Vtb \
	  -f rtl/sj_$*.f -f dv/top/files.f $(wildcard rtl/chk/*.sv) $(wildcard $(CURDIR)/dv/top/*.cpp) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

BINARIES = $(addprefix $(BUILD)/top_,$(addsuffix /Vtb,$(TOP_BUILDS))) \
  $(addprefix $(BUILD)/unit/,$(addsuffix /Vtb,$(UNIT_TESTS)))
TEST_LIST = UNIT_TESTS="$(UNIT_TESTS)" TOP_TESTS="$(TOP_TESTS)"

# nproc models at a time, two compile jobs each
test:
	@$(MAKE) -k -s -j $(JOBS) JOBS=2 --no-print-directory $(BINARIES); \
	BUILD=$(BUILD) $(TEST_LIST) bash dv/run_tests.sh

mutants:
	@BUILD=$(BUILD) bash dv/mutants/run.sh

mutants-check:
	@bash dv/mutants/run.sh check

clean:
	rm -rf $(BUILD)

FORCE:

# Line, branch and cover property coverage of every unit and top-level test, built in $(BUILD)/cov.
# The same run gives the test result, so a failing test fails this target too.
.PHONY: coverage
coverage:
	@$(MAKE) -k -s -j $(JOBS) JOBS=2 --no-print-directory BUILD=$(BUILD)/cov COVERAGE=1 \
	  $(subst $(BUILD)/,$(BUILD)/cov/,$(BINARIES)); \
	BUILD=$(BUILD)/cov COVERAGE=1 $(TEST_LIST) bash dv/run_tests.sh; tests=$$?; \
	BUILD=$(BUILD)/cov $(TEST_LIST) python3 dv/coverage.py && exit $$tests

# SymbiYosys proofs in formal/, two engines at a time. FORMAL_SKIP names
# job:task pairs to leave out.
FORMAL_SKIP ?=
.PHONY: formal
formal:
	@BUILD=$(BUILD) FORMAL_SKIP="$(FORMAL_SKIP)" bash formal/run.sh

# Synthesis, timing and layout on ASAP7 with the OpenROAD flow in FLOW_HOME.
# Layout runs outside the repository, in PNR_WORK.
PNR_WORK ?= /tmp/storsjon_pnr
PNR_UNITS ?= sj_ingress@small sj_egress@small sj_ctx@small sj_regs@small sj_scope@small \
  sj_xts_seq:enc@small sj_xts_seq:dec@small sj_cts@small sj_tweak_gen@small sj_tweak_jump@small \
  sj_keymgr@small sj_aes_enc_round:1 sj_aes_enc_round:2 sj_aes_enc_round:14 sj_aes_dec_round:1 \
  sj_aes_dec_round:2 sj_aes_dec_round:14 sj_ingress@large sj_egress@large sj_ctx@large sj_regs@large
PNR_CORES ?= 2
.PHONY: synth pnr unit-paths equiv
synth:
	@mkdir -p $(BUILD)/synth
	iverilog -g2012 -o $(BUILD)/synth/ram.vvp -s sj_ram_asap7_tb syn/tb/sj_ram_asap7_tb.sv \
	  syn/asap7/*.sv syn/models/*.sv
	vvp -n $(BUILD)/synth/ram.vvp > $(BUILD)/synth/ram.log && grep PASS $(BUILD)/synth/ram.log
	@status=0; for b in $(BUILDS); do \
	  out=$(abspath $(BUILD))/synth/$$b; rm -rf $$out; mkdir -p $$out; echo "synth $$b"; \
	  SJ_BUILD=$$b SJ_OUT=$$out yosys -q -l $$out/synth.log -c syn/synth.tcl || status=1; \
	  [ -f $$out/netlist.v ] || exit 1; \
	  SJ_OUT=$$out sta -no_init -exit syn/sta.tcl > $$out/sta.log 2>&1 || exit 1; \
	  cat $$out/cells.txt $$out/memories.txt $$out/timing.txt; \
	done; exit $$status

pnr:
	@NUM_CORES=$(PNR_CORES) bash syn/pnr.sh $(PNR_WORK) $(PNR_UNITS)

# Equivalence of the AES round modules (ROUND_BASE) and the record buffer's default
# select (WBUF_BASE) with the revisions their layouts ran on, and of the sequencer with
# itself as one module (SEQ_BASE)
equiv:
	@BUILD=$(BUILD) bash syn/equiv.sh

# Only the check of pnr that no input port reaches an output port through logic alone
unit-paths:
	@PNR_PATHS_ONLY=1 bash syn/pnr.sh $(abspath $(BUILD))/unit_paths $(PNR_UNITS)

# Top-level harness with every signal public, for tests that read the whole design state
# through the Verilator scope table. Its own tests are in dv/top/public.
$(BUILD)/top_%_public/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j $(JOBS) $(VFLAGS) --public-flat-rw -Mdir $(@D) -o Vtb \
	  -f rtl/sj_$*.f -f dv/top/files.f $(wildcard rtl/chk/*.sv) $(wildcard $(CURDIR)/dv/top/*.cpp) \
	  $(wildcard $(CURDIR)/dv/top/public/*.cpp) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# Top-level test of a build's synthesized netlist (GATE_BUILD, small unless set) in Icarus, from
# unknown state. The same testbench runs on the RTL in Verilator first, and the expected data comes
# from OpenSSL.
GATE_BUILD ?= small
GATE_NETLIST ?= $(BUILD)/synth/$(GATE_BUILD)/netlist.v
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_PARAMS_small = Lanes=1 NumSlots=32 NumCtx=64 NumNs=8
GATE_PARAMS_large = Lanes=2 NumSlots=256 NumCtx=256 NumNs=32
GATE_DIR = $(BUILD)/gate/$(GATE_BUILD)
.PHONY: gate
gate:
	@mkdir -p $(GATE_DIR)/rtl
	g++ -std=c++17 -O1 -Idv/model -o $(GATE_DIR)/vectors syn/tb/sj_top_gate_vectors.cpp -lcrypto
	$(GATE_DIR)/vectors $(GATE_DIR)/vectors.hex
	$(VERILATOR) --binary --timing -j $(JOBS) -Wno-fatal --timescale 1ns/10ps \
	  $(addprefix -G,$(GATE_PARAMS_$(GATE_BUILD))) \
	  -MAKEFLAGS "OPT_FAST=$(COPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COPT)" -Mdir $(GATE_DIR)/rtl -o Vtb \
	  --top-module sj_top_gate_tb -f rtl/sj_files.f syn/tb/sj_top_gate_tb.sv \
	  > $(GATE_DIR)/rtl/build.log 2>&1 || (tail -40 $(GATE_DIR)/rtl/build.log; exit 1)
	$(GATE_DIR)/rtl/Vtb +vectors=$(GATE_DIR)/vectors.hex > $(GATE_DIR)/rtl.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(GATE_DIR)/rtl.log; grep -q '^PASS' $(GATE_DIR)/rtl.log
	@[ -f $(GATE_NETLIST) ] || (echo "gate: no netlist $(GATE_NETLIST), run make synth"; exit 1)
	iverilog -g2012 -o $(GATE_DIR)/netlist.vvp -s sj_top_gate_tb -P sj_top_gate_tb.Netlist=1 \
	  $(addprefix -P sj_top_gate_tb.,$(filter Lanes=%,$(GATE_PARAMS_$(GATE_BUILD)))) rtl/sj_pkg.sv \
	  syn/tb/sj_top_gate_tb.sv $(GATE_NETLIST) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v \
	  syn/models/*.sv > $(GATE_DIR)/netlist.log 2>&1 || (tail -20 $(GATE_DIR)/netlist.log; exit 1)
	vvp -n $(GATE_DIR)/netlist.vvp +vectors=$(GATE_DIR)/vectors.hex >> $(GATE_DIR)/netlist.log 2>&1; \
	  grep -E '^(PASS|FAIL)' $(GATE_DIR)/netlist.log; grep -q '^PASS' $(GATE_DIR)/netlist.log
