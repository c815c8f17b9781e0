# =============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis
# =============================================================================
SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c
export TMPDIR   := /tmp
export TERM     ?= xterm
export PDK_ROOT ?= /opt/pdk

BUILDS       := large small
TOP          := sn_top
TOP_FILE     := rtl/top/sn_top.sv
JOBS         ?= $(shell nproc)
TEST_NAMES   := $(sort $(patsubst dv/tests/%.test,%,$(wildcard dv/tests/*.test)))

.PHONY: ci lint elab test mutants synth clean top-present

ci: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

top-present:
	@test -f $(TOP_FILE) || { echo "lint/elab: no $(TOP_FILE), nothing to check"; exit 1; }

lint-%: top-present
	@echo "lint $*: verilator -Wall --lint-only, top $(TOP)"
	verilator --lint-only -Wall lint/verilator.vlt -f rtl/sn_$*.f --top-module $(TOP)
	@echo "lint $*: slang -Wextra -Werror, top $(TOP)"
	slang -q -f lint/slang.f -f rtl/sn_$*.f --top $(TOP)
	@echo "lint $*: clean"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%: top-present
	@mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p "read_slang -D SYNTHESIS -f rtl/sn_$*.f --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  select -assert-none a:init; \
	  flatten; check -assert; write_rtlil build/elab/$*.il"
	@awk -f lint/undriven.awk build/elab/$*.il
	@echo "elab $*: read by read_slang, top $(TOP), no latch, no initial value,"
	@echo "elab $*: no combinational loop, no undriven or multiply driven net"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@rm -f $(foreach t,$(TEST_NAMES),build/tests/$(t)/status)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix suite-,$(TEST_NAMES)); true
	@dv/summary.sh $(TEST_NAMES)

suite-%:
	@dv/run_test.sh dv/tests/$*.test > /dev/null || true

test-%:
	dv/run_test.sh dv/tests/$*.test

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
synth: synth-large

synth-%: top-present
	@mkdir -p build/synth
	BUILD=$* yosys -l build/synth/$*.log -c syn/synth.tcl

clean:
	rm -rf build
