include tools/tools.mk

PYTHON ?= python3
TEST_JOBS ?= 2
TEST_ARGS ?=
REQUIRE_TOP ?= 0
VERIBLE_FLAGS := --indentation_spaces=4

# SOURCES
# Every rtl/brq_*.v is in both builds, except brq_cd.v and brq_cd_*.v, which only the CD build has.
MACROS := $(sort $(wildcard rtl/macros/*.v))
RTL_ALL := $(sort $(wildcard rtl/brq_*.v))
RTL_CD_ONLY := $(filter rtl/brq_cd.v rtl/brq_cd_%.v,$(RTL_ALL))
RTL_BASE := $(filter-out $(RTL_CD_ONLY),$(RTL_ALL))
RTL_base := $(RTL_BASE)
RTL_cd := $(RTL_ALL)
CD_base := 0
CD_cd := 1
BUILDS := base cd

# UNITS
# The units are read from the instances in brq_top.v. A unit is checked on its own once its
# file exists, and the top once every unit exists.
UNITS := $(shell sed -nE 's/^[[:space:]]*(brq_[a-z0-9_]+)[[:space:]]+(\#|u_).*/\1/p' rtl/brq_top.v) brq_cd
PRESENT := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(unit).v),$(unit)))
MISSING := $(filter-out $(PRESENT) brq_cd,$(UNITS))

UNIT_LIBS := -y rtl -y rtl/macros
VERILATOR_LINT := verilator --lint-only -Wall --quiet lint/waivers.vlt +incdir+rtl
SLANG_LINT := slang -q -Wextra -Werror --std 1364-2005 +incdir+rtl

filelist_text = printf '%s\n' +incdir+rtl $(MACROS) $(RTL_$(1))

.PHONY: help lint test test-model elab filelists filelists-check waivers-check lint-header format format-check \
	versions clean top-incomplete synth synth-unit

help:
	@echo "make lint             Verible format check, Verilator and slang on every unit present and on both builds of the top"
	@echo "make test             model checks, then the cocotb suites of dv/suites.txt on the simulator (TEST_ARGS for the runner)"
	@echo "make test-model       the model checks against NumPy floating point alone"
	@echo "make mutants          every row of dv/mutants/mutants.tsv, MUTANT_JOBS at once (4), judged by dv/mutants/results.tsv"
	@echo "make formal           the formal proofs of dv/formal, each with its wall time"
	@echo "make ci               lint, elab, test and mutants in one pool of CI_JOBS workers, as CI runs them"
	@echo "make elab             synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make synth            synthesis of the base build at the slow corner, with a timing report in build/synth"
	@echo "make synth-unit UNIT=brq_fft   the same for one unit"
	@echo "make pnr              layout of every unit with its checks and equivalence, then make gates and make gates-cd"
	@echo "make pnr-fft          one layout (names in LAYOUT_UNITS)"
	@echo "make gates            the base netlist of make synth in the simulator: one job test and a reset check from X"
	@echo "make gates-cd         the same for the CD netlist of make synth-cd"
	@echo "make filelists        rewrite rtl/brq_base.f and rtl/brq_cd.f from the files in rtl/"
	@echo "make format           format the RTL with Verible"
	@echo "make format-check     list RTL files that Verible would change"
	@echo "make versions         versions of the tools in use"
	@echo "make test TEST_ARGS='dv/unit/fft -k reset'   one suite, tests whose names match"
	@echo "REQUIRE_TOP=1 makes a top that still lacks units an error instead of a notice."

# FILE LISTS
filelists:
	@$(call filelist_text,base) > rtl/brq_base.f
	@$(call filelist_text,cd) > rtl/brq_cd.f

filelists-check:
	@$(call filelist_text,base) | diff -u rtl/brq_base.f - || { echo "rtl/brq_base.f is out of date: run make filelists"; exit 1; }
	@$(call filelist_text,cd) | diff -u rtl/brq_cd.f - || { echo "rtl/brq_cd.f is out of date: run make filelists"; exit 1; }

# LINT
# Waivers live in lint/waivers.vlt, each under a comment line that gives its reason.
waivers-check:
	@awk '/lint_off/ && previous !~ /^\/\/ / { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } \
		{ previous = $$0 } END { exit bad }' lint/waivers.vlt
	@! grep -n 'lint_off' $(RTL_ALL) $(MACROS) /dev/null | sed 's/$$/  (move this waiver to lint\/waivers.vlt)/' | grep .

lint: filelists-check waivers-check format-check lint-header $(addprefix lint-,$(PRESENT)) \
	$(if $(MISSING),top-incomplete,$(addprefix lint-top-,$(BUILDS)))
	@echo "lint passed: $(PRESENT) $(if $(MISSING),(top not linted),top-base top-cd)"

lint-header:
	gcc -x c -fsyntax-only -Wall -Wextra -Werror -pedantic -std=c99 sw/brq_regs.h

lint-brq_%:
	$(VERILATOR_LINT) $(UNIT_LIBS) rtl/brq_$*.v --top-module brq_$*
	$(SLANG_LINT) $(UNIT_LIBS) rtl/brq_$*.v --top brq_$*
	@if grep -q 'parameter CD_BUILD' rtl/brq_$*.v; then \
		echo "$(VERILATOR_LINT) $(UNIT_LIBS) rtl/brq_$*.v --top-module brq_$* -GCD_BUILD=1"; \
		$(VERILATOR_LINT) $(UNIT_LIBS) rtl/brq_$*.v --top-module brq_$* -GCD_BUILD=1 && \
		$(SLANG_LINT) $(UNIT_LIBS) rtl/brq_$*.v --top brq_$* -G CD_BUILD=1; \
	fi

lint-top-%:
	$(VERILATOR_LINT) -f rtl/brq_$*.f --top-module brq_top -GCD_BUILD=$(CD_$*)
	$(SLANG_LINT) -f rtl/brq_$*.f --top brq_top -G CD_BUILD=$(CD_$*)

top-incomplete:
	@echo "NOTICE: brq_top not checked, units missing: $(MISSING)"
	@test "$(REQUIRE_TOP)" != 1

# ELABORATION
elab: $(addprefix elab-,$(PRESENT)) $(if $(MISSING),top-incomplete,$(addprefix elab-top-,$(BUILDS)))
	@echo "elab passed: $(PRESENT) $(if $(MISSING),(top not elaborated),top-base top-cd)"

elab-brq_%:
	$(call syn_lint,brq_$*,,rtl,$(MACROS),-y rtl rtl/brq_$*.v)

elab-top-%:
	$(call syn_lint,brq_top,CD_BUILD=$(CD_$*),rtl,$(MACROS),$(RTL_$*))

# TESTS
test: test-model
	$(PYTHON) dv/run_tests.py -j $(TEST_JOBS) $(TEST_ARGS)

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests

# NETLIST TESTS
# The synthesized netlist of each build runs the testbench of dv/top with the platform's cell
# models and the RAM models of rtl/macros (suite dv/gates). A netlist older than its sources is
# synthesized again first.
ASAP7_CELL_MODELS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_base := $(SYNTH_OUT)/brq_top/brq_top.v
NETLIST_cd := $(SYNTH_OUT)/brq_top_cd/brq_top.v
NETLIST_ENV := ASAP7_CELL_MODELS=$(ASAP7_CELL_MODELS) BRQ_NETLIST_BASE=$(abspath $(NETLIST_base)) \
	BRQ_NETLIST_CD=$(abspath $(NETLIST_cd))

.PHONY: gates gates-cd
gates: $(NETLIST_base)
	$(NETLIST_ENV) $(PYTHON) dv/run_tests.py 'dv/gates[base]' $(TEST_ARGS)

gates-cd: $(NETLIST_cd)
	$(NETLIST_ENV) $(PYTHON) dv/run_tests.py 'dv/gates[cd]' $(TEST_ARGS)

$(NETLIST_base): $(RTL_base) $(MACROS) rtl/brq_defs.vh $(SYNTH_SDC)
	$(MAKE) --no-print-directory synth

$(NETLIST_cd): $(RTL_cd) $(MACROS) rtl/brq_defs.vh $(SYNTH_SDC)
	$(MAKE) --no-print-directory synth-cd

# MUTANTS
# Every row runs its test on a mutated copy in MUTANT_BUILD, and passes when it is killed,
# proved equivalent by the proof that dv/mutants/results.tsv records, or waived there. A row
# recorded as killed runs its recorded test case alone first, once that case has passed alone
# on the unchanged tree, and its whole test only if the case passes. A failed whole test
# counts as a kill only once the same test has passed on the unchanged tree. A row recorded
# as equivalent runs its proof alone, and fails when the proof fails.
MUTANT_JOBS ?= 4
MUTANT_BUILD ?= $(CURDIR)/build/mutants

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS) --build $(MUTANT_BUILD) --baseline \
		--results dv/mutants/results.tsv

# FORMAL
# Each dv/formal/*.sby is one proof, run on one core in FORMAL_BUILD, and its wall time is
# printed. A proof passes when it ends in PASS within the timeout of its .sby file. A proof
# listed in dv/known_failures.txt as formal::NAME must instead end in FAIL with a
# counterexample, and fails the target once it passes. An error or a timeout always fails.
FORMAL_BUILD ?= $(CURDIR)/build/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal passed: $(FORMAL_PROOFS)"

formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@known=$$(awk '$$1 == "formal::$*" { $$1 = ""; print substr($$0, 2) }' dv/known_failures.txt); \
	start=$$(date +%s); \
	( cd dv/formal && sby -f -d $(FORMAL_BUILD)/$* $*.sby ) > $(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$*.log; then \
		if [ -n "$$known" ]; then \
			echo "ERROR: formal $* passed in $$seconds s but is listed as a known failure: remove it from the list"; \
			exit 1; \
		fi; \
		echo "formal $*: PASS in $$seconds s"; \
	elif [ -n "$$known" ] && grep -q 'DONE (FAIL, rc=2)' $(FORMAL_BUILD)/$*.log; then \
		grep 'failed assertion' $(FORMAL_BUILD)/$*.log; \
		echo "formal $*: known failure in $$seconds s ($$known)"; \
	else \
		grep -E 'summary:|ERROR' $(FORMAL_BUILD)/$*.log | tail -n 20; \
		echo "ERROR: formal $* did not pass (exit $$status) after $$seconds s, log in $(FORMAL_BUILD)/$*.log"; \
		exit 1; \
	fi

# CI
# Lint, elaboration, the model checks, the cocotb builds and the mutants share one pool of
# CI_JOBS workers, and the costliest task that is ready starts first. The figures given with
# the make targets are CPU seconds of a run, used for that order only.
CI_JOBS ?= $(TEST_JOBS)

.PHONY: ci
ci:
	$(PYTHON) dv/run_tests.py -j $(CI_JOBS) --mutants --mutant-build $(MUTANT_BUILD) \
		--make 10 'test-model PYTHON=$(PYTHON)' --make 75 'lint REQUIRE_TOP=$(REQUIRE_TOP)' \
		--make 10 'elab REQUIRE_TOP=$(REQUIRE_TOP)' --make 135 'formal'

# FORMAT
format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(RTL_ALL) $(MACROS)

format-check:
	@status=0; for file in $(RTL_ALL) $(MACROS); do \
		verible-verilog-format $(VERIBLE_FLAGS) --verify $$file > /dev/null 2>&1 \
			|| { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

versions:
	@$(tool_versions)
	@verilator --version; slang --version; verible-verilog-format --version | head -1
	@$(PYTHON) -c "import cocotb; print('cocotb', cocotb.__version__)"

clean:
	rm -rf build
