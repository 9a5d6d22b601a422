# ============================================================================
# Makefile : lint, test, coverage, elab, mutants, model, formal, synth, pnr and gate targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS      := large small
TOP_RTL     := rtl/hx_xeng.v
BUILD_DIR   := build
PYTHON      ?= python3
TEST_ARGS   ?=

# syn/config.mk is evaluated by a make of its own, without the caller's
# flags. It is named through CONFIG_MAKE because a recipe line that names
# MAKE runs even under make -n.
CONFIG_MAKE := $(MAKE)

RTL_FILES     = $(sort $(wildcard rtl/*.v))
CHECKER_FILES = $(sort $(wildcard dv/checkers/*.sv))
MODEL_FILES   = $(sort $(wildcard dv/protocol/*.m))
FORMAL_FILES  = $(sort $(wildcard dv/formal/*.sby))

# Stop unless every named tool is on PATH
define require
	@for tool in $(1); do \
	  command -v $$tool >/dev/null || { echo "$@: $$tool not found on PATH"; exit 1; }; \
	done
endef

# Stop unless the top level exists, so a missing top never passes
define require_top
	@test -f $(TOP_RTL) || { echo "$@: $(TOP_RTL) is missing, so the shipped builds cannot be checked"; exit 1; }
endef

.PHONY: ci ci-side lint test coverage elab mutants model formal synth pnr gate gate-test gate-reset clean

# ----------------------------------------------------------------------------
# CI
# ----------------------------------------------------------------------------
# Every stage runs and reports, and make ci fails at the end if any stage
# failed. elab and formal run side by side at nice 19 beside the test stage,
# so they take only the cores that the test stage leaves idle, and go back to
# normal priority when it ends. What is left of them then shares the cores
# with coverage and the mutants, and their output is printed last.
# A mutant test uses well under a tenth of its wall-clock limit, so sharing
# the cores does not put a limit at risk.
ci:
	@mkdir -p $(BUILD_DIR)/ci; rm -f $(BUILD_DIR)/ci/*.status; failed=""; \
	stage() { \
	  local start=$$(date +%s); \
	  echo "==== make $$1$${2:-}"; \
	  if $(MAKE) --no-print-directory $$1; then \
	    echo "==== make $$1 passed in $$(($$(date +%s) - start)) s"; \
	  else \
	    echo "==== make $$1 failed in $$(($$(date +%s) - start)) s"; failed="$$failed $$1"; \
	  fi; \
	}; \
	stage lint; \
	setsid $(MAKE) --no-print-directory ci-side > /dev/null 2>&1 & \
	side=$$!; \
	stage test " (make elab and make formal run beside it at nice 19)"; \
	echo 0 > /proc/$$side/autogroup 2> /dev/null || true; \
	renice -n 0 -g $$side > /dev/null 2>&1 || true; \
	stage coverage; \
	stage mutants " (what is left of make elab and make formal runs beside it)"; \
	wait $$side || true; \
	for target in elab formal; do \
	  echo "==== make $$target"; \
	  cat $(BUILD_DIR)/ci/$$target.log 2>/dev/null || echo "$$target: no log"; \
	  read status seconds 2>/dev/null < $(BUILD_DIR)/ci/$$target.status || { status=missing; seconds=0; }; \
	  if [ "$$status" = 0 ]; then \
	    echo "==== make $$target passed in $$seconds s"; \
	  else \
	    echo "==== make $$target failed ($$status)"; failed="$$failed $$target"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "==== make ci failed:$$failed"; exit 1; fi; \
	echo "==== make ci passed"

# The side stages get a session of their own, because the kernel's autogroup
# scheduling shares the cores between sessions before it looks at nice values.
# Both run at once, so that what is left of them when the test stage ends
# takes two cores and not one.
ci-side:
	@echo 19 > /proc/self/autogroup 2> /dev/null || true; \
	renice -n 19 -p $$$$ > /dev/null 2>&1 || true; \
	for target in elab formal; do \
	  { start=$$(date +%s); status=0; \
	    $(MAKE) --no-print-directory $$target > $(BUILD_DIR)/ci/$$target.log 2>&1 || status=$$?; \
	    echo "$$status $$(($$(date +%s) - start))" > $(BUILD_DIR)/ci/$$target.status; } & \
	done; \
	wait

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(call require,verilator slang verible-verilog-format cc)
	$(call require_top)
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint: register headers against sw/regmap.tsv"
	@$(PYTHON) sw/gen_regs.py --check
	@echo "lint: rtl/hx_beam_phasor.v against sw/gen_phasor.py"
	@$(PYTHON) sw/gen_phasor.py --check
	@{ echo '#include "hx_xeng_regs.h"'; \
	  for field in IDENT MAJOR MINOR; do \
	    echo "unsigned int id_$$field = (HX_ID_RESET & HX_ID_$${field}_MASK) >> HX_ID_$${field}_SHIFT;"; \
	  done; } > $(BUILD_DIR)/lint/regs_check.c
	@cc -std=c99 -pedantic -Wall -Wextra -Werror -Isw -c -o $(BUILD_DIR)/lint/regs_check.o $(BUILD_DIR)/lint/regs_check.c
	@echo "lint: sw/hx_xeng_regs.h compiles with cc -std=c99 -pedantic -Werror"
	@awk '/lint_off/ && !/\/\/ *[A-Za-z]/ { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } \
	  END { exit bad }' lint/hx_xeng.vlt
	@awk '/^-Wno-/ && !/\/\/ *[A-Za-z]/ { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } \
	  END { exit bad }' lint/slang.f
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall --default-language 1364-2005 lint/hx_xeng.vlt \
	    -f rtl/hx_xeng_$$build.f --top-module hx_xeng 2>&1 | tee $(BUILD_DIR)/lint/verilator_$$build.log; \
	  echo "lint: slang, $$build build"; \
	  sed 's|//.*||' lint/slang.f > $(BUILD_DIR)/lint/slang.args; \
	  slang -f $(BUILD_DIR)/lint/slang.args -f rtl/hx_xeng_$$build.f --top hx_xeng -q \
	    2>&1 | tee $(BUILD_DIR)/lint/slang_$$build.log; \
	done
	@echo "lint: verible format of $(words $(RTL_FILES) $(CHECKER_FILES)) files"
	@bad=0; for file in $(RTL_FILES) $(CHECKER_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "$$file: not formatted"; bad=1; }; \
	done; exit $$bad
	@echo "lint: passed"

# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
test:
	$(call require,verilator)
	$(PYTHON) dv/run_tests.py --coverage --json $(BUILD_DIR)/test/results.json $(TEST_ARGS)

# ----------------------------------------------------------------------------
# Coverage of the last make test
# ----------------------------------------------------------------------------
coverage:
	$(call require,verilator_coverage)
	$(PYTHON) dv/coverage.py

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# The macro models read are those of MACROS in syn/config.mk, as the flow
# evaluates it for the build, so that elab fails where synthesis would.
elab:
	$(call require,yosys)
	$(call require_top)
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  macros=$$(env -u MAKEFLAGS -u MAKELEVEL $(CONFIG_MAKE) --no-print-directory -s -f syn/config.mk \
	    DESIGN=hx_xeng BUILD=$$build --eval 'flow-macros: ; @echo $$(MACROS)' flow-macros) || \
	    { echo "elab: MACROS of syn/config.mk could not be read"; exit 1; }; \
	  test -n "$$macros" || { echo "elab: MACROS of syn/config.mk is empty"; exit 1; }; \
	  status=0; \
	  HX_BUILD=$$build HX_MACROS="$$macros" HX_ELAB_DIR=$(BUILD_DIR)/elab \
	    yosys -q -l $(BUILD_DIR)/elab/$$build.log -c syn/elab.tcl >/dev/null 2>&1 || status=$$?; \
	  grep -E '^(elab:|hx_xeng/|Warning:|ERROR:)' $(BUILD_DIR)/elab/$$build.log || true; \
	  if [ $$status -ne 0 ]; then echo "elab: $$build failed, see $(BUILD_DIR)/elab/$$build.log"; exit 1; fi; \
	done

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(call require,verilator)
	$(PYTHON) dv/mutants/run.py

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# rumur comes from the distribution. Without root or apt the install fails and
# the require below stops the target.
model:
	@mkdir -p $(BUILD_DIR)
	@command -v rumur >/dev/null || { \
	  echo "model: rumur not found, installing it with apt-get"; \
	  { apt-get update && apt-get install -y rumur; } > $(BUILD_DIR)/model-install.log 2>&1 || \
	    echo "model: apt-get install rumur failed, see $(BUILD_DIR)/model-install.log"; \
	}
	$(call require,rumur cc timeout)
	@test -n "$(MODEL_FILES)" || { echo "model: no dv/protocol/*.m to check"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	@for model in $(MODEL_FILES); do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --threads $(MODEL_THREADS) --output $(BUILD_DIR)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$name $(BUILD_DIR)/model/$$name.c -lpthread; \
	  status=0; start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$$name > $(BUILD_DIR)/model/$$name.log 2>&1 || status=$$?; \
	  seconds=$$(($$(date +%s) - start)); \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' $(BUILD_DIR)/model/$$name.log); \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $$name stopped after $(MODEL_TIMEOUT) s"; exit 1; \
	  fi; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD_DIR)/model/$$name.log; then \
	    grep -m3 -E 'failed|deadlock|rror' $(BUILD_DIR)/model/$$name.log || true; \
	    echo "model: $$name failed, see $(BUILD_DIR)/model/$$name.log"; exit 1; \
	  fi; \
	  echo "model: $$name passed, $${states:-unknown} states in $$seconds s"; \
	done

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
formal:
	$(call require,sby yosys)
	@test -n "$(FORMAL_FILES)" || { echo "formal: no dv/formal/*.sby to run"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@for job in $(FORMAL_FILES); do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$name"; \
	  status=0; \
	  rm -rf $(BUILD_DIR)/formal/$$name; \
	  mkdir -p $(BUILD_DIR)/formal/$$name; \
	  sby -f --prefix $(BUILD_DIR)/formal/$$name/run $$job > $(BUILD_DIR)/formal/$$name.log 2>&1 || status=$$?; \
	  tasks=$$(dirname $$(ls $(BUILD_DIR)/formal/$$name/*/config.sby 2>/dev/null) 2>/dev/null || true); \
	  test -n "$$tasks" || { echo "formal: $$name produced no task folder"; exit 1; }; \
	  for task in $$tasks; do \
	    result=$$(cat $$task/status 2>/dev/null || echo "NO STATUS"); \
	    echo "formal: $$(basename $$task): $$result"; \
	    case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	  done; \
	  if [ $$status -ne 0 ]; then echo "formal: $$name failed, see $(BUILD_DIR)/formal/$$name.log"; exit 1; fi; \
	done

# ----------------------------------------------------------------------------
# Synthesis and layout (outside CI)
# ----------------------------------------------------------------------------
FLOW_HOME   ?= /opt/orfs/flow
SYN_DIR     := $(BUILD_DIR)/syn
DESIGN      ?= hx_tile
UNIT        ?=
BUILD       ?= small
TILE_DIM    ?= 4
BEAMS       ?= 4
NUM_CORES   ?= 4

# Yosys abc hangs with a long TMPDIR and TERM unset, so both are pinned here.
ORFS = TMPDIR=/tmp TERM=$${TERM:-dumb} $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYN_DIR) NUM_CORES=$(NUM_CORES) \
  TILE_DIM=$(TILE_DIM) BEAMS=$(BEAMS)

# Results folder of design $(1) in build $(2), as syn/config.mk names it
flow_name = $(shell env -u MAKEFLAGS -u MAKELEVEL $(CONFIG_MAKE) --no-print-directory -s \
  -f syn/config.mk DESIGN=$(1) BUILD=$(2) TILE_DIM=$(TILE_DIM) BEAMS=$(BEAMS) \
  --eval 'flow-name: ; @echo $$(DESIGN_NICKNAME)' flow-name)

# A unit is synthesized in BUILD, and the whole block in each of BUILDS
SYNTH_RUNS = $(if $(filter-out hx_xeng,$(UNIT)),$(UNIT):$(BUILD),$(addprefix hx_xeng:,$(BUILDS)))

synth:
	$(call require,yosys openroad)
	$(call require_top)
	@mkdir -p $(SYN_DIR)
	@$(PYTHON) syn/report.py script synth > $(SYN_DIR)/synth_corners.tcl
	@for target in $(foreach run,$(SYNTH_RUNS),$(run):$(call flow_name,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))))); do \
	  design=$${target%%:*}; rest=$${target#*:}; build=$${rest%%:*}; name=$${rest#*:}; \
	  test -n "$$name" || { echo "synth: syn/config.mk names no results folder for $$design"; exit 1; }; \
	  echo "synth: $$name"; \
	  log=$(SYN_DIR)/$$name.log; \
	  { $(ORFS) DESIGN=$$design BUILD=$$build synth && \
	    $(ORFS) DESIGN=$$design BUILD=$$build run RUN_SCRIPT=$(CURDIR)/$(SYN_DIR)/synth_corners.tcl \
	      RUN_LOG_NAME_STEM=1_corners; } > $$log 2>&1 || \
	    { tail -20 $$log; echo "synth: $$name failed, see $$log"; exit 1; }; \
	  $(PYTHON) syn/report.py summary synth $(SYN_DIR) $$name; \
	done

pnr:
	$(call require,yosys openroad klayout)
	@mkdir -p $(SYN_DIR)
	@name=$(call flow_name,$(DESIGN),$(BUILD)); \
	test -n "$$name" || { echo "pnr: syn/config.mk names no results folder for $(DESIGN)"; exit 1; }; \
	echo "pnr: $$name"; \
	log=$(SYN_DIR)/$$name.log; \
	$(PYTHON) syn/report.py script finish > $(SYN_DIR)/finish_corners.tcl; \
	{ $(ORFS) DESIGN=$(DESIGN) BUILD=$(BUILD) finish && \
	  $(ORFS) DESIGN=$(DESIGN) BUILD=$(BUILD) run RUN_SCRIPT=$(CURDIR)/$(SYN_DIR)/finish_corners.tcl \
	    RUN_LOG_NAME_STEM=6_corners; } > $$log 2>&1 || \
	  { tail -20 $$log; echo "pnr: $$name failed, see $$log"; exit 1; }; \
	$(PYTHON) syn/report.py summary finish $(SYN_DIR) $$name

# ----------------------------------------------------------------------------
# Gate-level checks (outside CI)
# ----------------------------------------------------------------------------
GATE_DIR     := $(BUILD_DIR)/gate
GATE_NETLIST ?= $(SYN_DIR)/results/asap7/hx_xeng_small/base/1_2_yosys.v
GATE_JOBS    ?= 2
CELL_MODELS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
MACRO_MODELS  = $(sort $(wildcard syn/macros/*.v))

# Stop unless the small build's netlist and the ASAP7 cell models exist
define require_netlist
	@test -f $(GATE_NETLIST) || { echo "$@: $(GATE_NETLIST) is missing, run make synth BUILDS=small"; exit 1; }
	@test $(words $(CELL_MODELS)) -eq 5 || { echo "$@: ASAP7 cell models missing under $(FLOW_HOME)"; exit 1; }
endef

gate: gate-test gate-reset

gate-test:
	$(call require,verilator)
	$(call require_netlist)
	$(PYTHON) dv/gate/run_gate.py --netlist $(GATE_NETLIST) --flow-home $(FLOW_HOME) \
	  --build-dir $(GATE_DIR) --make-jobs $(GATE_JOBS)

# Icarus starts every flop and macro word at X, which is the point of the check
gate-reset:
	$(call require,iverilog vvp)
	$(call require_netlist)
	@mkdir -p $(GATE_DIR)
	@iverilog -g2005 -D HX_BUILD_SMALL -I rtl -s hx_xeng_reset_x_tb -o $(GATE_DIR)/reset_x.vvp \
	  dv/gate/hx_xeng_reset_x_tb.v $(GATE_NETLIST) $(CELL_MODELS) $(MACRO_MODELS) \
	  > $(GATE_DIR)/reset_x_build.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/reset_x_build.log; echo "$@: iverilog failed"; exit 1; }
	@vvp -n $(GATE_DIR)/reset_x.vvp 2>&1 | tee $(GATE_DIR)/reset_x.log
	@grep -q '^hx_xeng_reset_x_tb: pass' $(GATE_DIR)/reset_x.log || { echo "$@: failed"; exit 1; }

# ----------------------------------------------------------------------------
# Clean
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)/ci $(BUILD_DIR)/lint $(BUILD_DIR)/test $(BUILD_DIR)/coverage $(BUILD_DIR)/verilator_runtime $(BUILD_DIR)/ccache $(BUILD_DIR)/elab $(BUILD_DIR)/mutants \
	  $(BUILD_DIR)/model $(BUILD_DIR)/formal $(BUILD_DIR)/gate
