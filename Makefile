# -----------------------------------------------------------------------------
# Makefile
# Lint, test and elaboration of Dulnain-RNIC
# -----------------------------------------------------------------------------

SHELL                := /bin/bash
.SHELLFLAGS          := -eu -o pipefail -c
.DEFAULT_GOAL        := ci

JOBS                 ?= $(shell nproc)
BUILD                := build
TOP                  := dn_rnic
BUILDS               := dn_rnic dn_rnic_no_atomic dn_rnic_no_srq dn_rnic_no_rate_limit
CI_TARGETS           := lint test elab mutants mutants-eqy formal

TEST_LIST            := dv/tests.mk
KNOWN_ISSUES         := doc/known_issues.rst
KNOWN_LIST           := $(BUILD)/test/known_issues.txt
# Wall-clock limits in seconds. A two-engine test runs a few thousand cycles
# a second, and slower when every core is busy.
TEST_TIMEOUT         := 180
TOP_TEST_TIMEOUT     := 600
VERILATOR_TIMEOUT    := 1800

VENV                 := $(BUILD)/venv
PYTHON               := $(VENV)/bin/python
PYTHON_PACKAGES      := docutils==0.21.2 scapy==2.8.0

include tools/tools.mk
-include $(TEST_LIST)
include syn/synth.mk

.PHONY: ci lint elab test test-runs test-verilator coverage coverage-runs formal mutants mutant-test mutants-eqy model venv check-tools versions clean FORCE

# =============================================================================
# CI
# =============================================================================
# Targets run in order and the first failure stops the run.
ci:
	@for target in $(CI_TARGETS); do \
	    echo "==== make $$target"; \
	    $(MAKE) --no-print-directory $$target || { echo "ci: make $$target failed" >&2; exit 1; }; \
	done

check-tools:
	@for tool in $(TOOLS_FOR_CI) $(VERILATOR) slang $(IVERILOG) verible-verilog-format python3; do \
	    command -v $$tool > /dev/null || { echo "check-tools: $$tool is not on PATH" >&2; exit 1; }; \
	done

versions:
	@$(TOOLS_VERSIONS)
	@slang --version
	@$(IVERILOG) -V 2>&1 | head -n 1
	@verible-verilog-format --version
	@rumur --version
	@tshark --version | head -n 1

# =============================================================================
# Lint
# =============================================================================
LINT_WAIVERS         := $(wildcard rtl/lint/*.vlt)
SLANG_OPTIONS        := rtl/lint/slang.f

# Strict Verilog-2005 parse and elaboration by Icarus, with no SystemVerilog
# extension. Debian's package, which .ci/run installs, is version 12 in
# /usr/bin, while a version 13 build in /usr/local/bin may come first on PATH.
# Lint calls the Debian one by its path, so a fresh machine and CI give the
# same verdict. Both versions pass the same lists with no message, and
# IVERILOG=iverilog on the command line selects the one on PATH.
IVERILOG             := /usr/bin/iverilog
IVERILOG_OPTIONS     := -g2005 -t null

# Icarus reads a nested -f list relative to the list that names it, while the
# build lists name theirs from the repository root, so each build list is
# flattened into one command file first.
IVERILOG_LIST        =  awk 'function expand(file, line, word, status) { \
                            while ((status = (getline line < file)) > 0) { \
                                if (line ~ /^[ \t]*-f[ \t]/) { split(line, word); expand(word[2]) } \
                                else print line \
                            } \
                            if (status < 0) { print "cannot read " file > "/dev/stderr"; exit 1 } \
                            close(file) \
                        } \
                        BEGIN { expand(ARGV[1]); exit }'

lint:
	@$(MAKE) --no-print-directory --output-sync=target -j$(JOBS) $(addprefix lint-,$(BUILDS))

lint-%: FORCE
	@test -f rtl/$*.f || { echo "lint: rtl/$*.f is missing" >&2; exit 1; }
	@mkdir -p $(BUILD)/lint/$*
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f rtl/$*.f \
	    > $(BUILD)/lint/$*/verilator.log 2>&1 \
	    || { cat $(BUILD)/lint/$*/verilator.log; echo "lint: $* fails Verilator" >&2; exit 1; }
	@slang --std 1364-2005 -Weverything -Werror --error-limit 0 --top $(TOP) \
	    -f $(SLANG_OPTIONS) -f rtl/$*.f \
	    > $(BUILD)/lint/$*/slang.log 2>&1 \
	    || { cat $(BUILD)/lint/$*/slang.log; echo "lint: $* fails slang" >&2; exit 1; }
	@$(IVERILOG_LIST) rtl/$*.f > $(BUILD)/lint/$*/iverilog.f
	@$(IVERILOG) $(IVERILOG_OPTIONS) -s $(TOP) -c $(BUILD)/lint/$*/iverilog.f \
	    > $(BUILD)/lint/$*/iverilog.log 2>&1 \
	    || { cat $(BUILD)/lint/$*/iverilog.log; echo "lint: $* fails the Verilog-2005 parse" >&2; exit 1; }
	@if [ -s $(BUILD)/lint/$*/iverilog.log ]; then \
	    cat $(BUILD)/lint/$*/iverilog.log; echo "lint: $* has Icarus warnings" >&2; exit 1; \
	fi
	@echo "lint: $* clean"

# =============================================================================
# Elaboration
# =============================================================================
elab:
	@$(MAKE) --no-print-directory --output-sync=target -j$(JOBS) $(addprefix elab-,$(BUILDS))

elab-%: BUILD_LIST = rtl/$*.f
elab-%: ELAB_DIR = $(BUILD)/elab/$*
elab-%: FORCE
	@test -f $(BUILD_LIST) || { echo "elab: $(BUILD_LIST) is missing" >&2; exit 1; }
	@rm -rf $(ELAB_DIR) && mkdir -p $(ELAB_DIR)
	@$(ELAB_RUN) > $(ELAB_DIR)/elab.log 2>&1 \
	    || { cat $(ELAB_DIR)/elab.log; echo "elab: $* refused" >&2; exit 1; }
	@grep -qF '$(ELAB_PASS_TEXT)' $(ELAB_DIR)/run.json \
	    || { echo "elab: $* run record does not say pass" >&2; exit 1; }
	@if grep -vE '$(ELAB_LOG_REGEX)' $(ELAB_DIR)/elab.log; then \
	    echo "elab: $* log holds the lines above, which the flow does not accept" >&2; exit 1; \
	fi
	@if [ ! -f $(ELAB_INIT_LIST) ] || [ -s $(ELAB_INIT_LIST) ]; then \
	    cat $(ELAB_INIT_LIST) 2>/dev/null; \
	    echo "elab: $* has registers with start values, or no list of them" >&2; exit 1; \
	fi
	@echo "elab: $* clean"

# =============================================================================
# Python packages
# =============================================================================
venv:
	@if [ "$$(cat $(VENV)/packages.txt 2>/dev/null)" != "$(PYTHON_PACKAGES)" ]; then \
	    rm -rf $(VENV); \
	    python3 -m venv $(VENV); \
	    $(VENV)/bin/pip install --quiet --disable-pip-version-check $(PYTHON_PACKAGES); \
	    echo "$(PYTHON_PACKAGES)" > $(VENV)/packages.txt; \
	fi

# =============================================================================
# Tests
# =============================================================================
TESTS                := $(UNIT_TESTS) $(TOP_TESTS)
test_dir             =  $(if $(filter $(1),$(UNIT_TESTS)),dv/unit/$(1),dv/tests/$(1))
test_dut             =  $(or $($(1).dut),$(if $(filter $(1),$(TOP_TESTS)),$(TOP)))
# Runs start in order of their time-outs, longest first, so that no long run
# is left to the end of a parallel make test.
LONG_LIMITS          := 1800 1200 900
TESTS_BY_LENGTH      := $(foreach limit,$(LONG_LIMITS),$(foreach test,$(TESTS),$(if $(filter $(limit),$($(test).timeout)),$(test)))) \
                        $(foreach test,$(TESTS),$(if $(filter $(LONG_LIMITS),$($(test).timeout)),,$(test)))
TEST_RUNS            := $(foreach test,$(TESTS_BY_LENGTH),$(addprefix $(test)-,$($(test).seeds)))
ALL_RUNS             := $(foreach test,$(UNIT_TESTS) $(TOP_TESTS),$(addprefix $(test)-,$($(test).seeds)))
TEST_RESULTS         := $(addprefix $(BUILD)/test/,$(addsuffix /result,$(TEST_RUNS)))

UNLISTED_TESTS       := $(filter-out $(UNIT_TESTS),$(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))) \
                        $(filter-out $(TOP_TESTS),$(patsubst dv/tests/%/files.f,%,$(wildcard dv/tests/*/files.f)))
UNSEEDED_TESTS       := $(foreach test,$(TESTS),$(if $($(test).seeds),,$(test)))
NO_DUT_TESTS         := $(foreach test,$(UNIT_TESTS),$(if $($(test).dut),,$(test)))
TWICE_TESTS          := $(shell printf '%s\n' $(TESTS) | sort | uniq -d)
TEST_MODULES         := $(foreach test,$(TESTS),$(addprefix $(test):,$(filter-out none,$(call test_dut,$(test)))))

define TEST_RULE
$(BUILD)/test/$(1)-$(2)/result: TEST_NAME = $(1)
$(BUILD)/test/$(1)-$(2)/result: TEST_SEED = $(2)
$(BUILD)/test/$(1)-$(2)/result: TEST_DIR = $(call test_dir,$(1))
$(BUILD)/test/$(1)-$(2)/result: TEST_DUT = $(call test_dut,$(1))
$(BUILD)/test/$(1)-$(2)/result: TEST_PLUSARGS = $$($(1).plusargs)
$(BUILD)/test/$(1)-$(2)/result: export TEST_CHECK = $$($(1).check)
$(BUILD)/test/$(1)-$(2)/result: RUN_TIMEOUT = $(or $($(1).timeout),$(if $(filter $(1),$(TOP_TESTS)),$(TOP_TEST_TIMEOUT),$(TEST_TIMEOUT)))
endef
$(foreach test,$(TESTS),$(foreach seed,$($(test).seeds),$(eval $(call TEST_RULE,$(test),$(seed)))))

test: venv
	@test -f $(TEST_LIST) || { echo "test: $(TEST_LIST) is missing" >&2; exit 1; }
	@test -n "$(strip $(TESTS))" || { echo "test: $(TEST_LIST) lists no test" >&2; exit 1; }
	@test -z "$(strip $(TWICE_TESTS))" || { echo "test: listed twice: $(TWICE_TESTS)" >&2; exit 1; }
	@test -z "$(strip $(UNSEEDED_TESTS))" || { echo "test: no seeds for $(UNSEEDED_TESTS)" >&2; exit 1; }
	@test -z "$(strip $(NO_DUT_TESTS))" || { echo "test: no design module for $(NO_DUT_TESTS)" >&2; exit 1; }
	@test -z "$(strip $(UNLISTED_TESTS))" || { echo "test: not in $(TEST_LIST): $(UNLISTED_TESTS)" >&2; exit 1; }
	@for pair in $(TEST_MODULES); do \
	    grep -rqE "^\s*module\s+$${pair#*:}\b" rtl \
	        || { echo "test: $${pair%%:*} names $${pair#*:}, which no file under rtl declares" >&2; exit 1; }; \
	done
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/summary.txt
	@$(PYTHON) dv/known_issues.py $(KNOWN_ISSUES) $(UNIT_TESTS) $(TOP_TESTS) $(ALL_RUNS) > $(KNOWN_LIST)
	@$(MAKE) --no-print-directory -j$(JOBS) test-runs
	@passed=0; failed=0; expected=0; \
	for run in $(TEST_RUNS); do \
	    verdict=$$(cat $(BUILD)/test/$$run/result 2>/dev/null || echo NONE); \
	    case $$verdict in \
	        PASS) passed=$$((passed + 1)) ;; \
	        XFAIL) passed=$$((passed + 1)); expected=$$((expected + 1)) ;; \
	        *) failed=$$((failed + 1)) ;; \
	    esac; \
	done; \
	if [ $$expected -gt 0 ]; then \
	    echo "$$expected runs failed as $(KNOWN_ISSUES) expects (XFAIL) and count as passed"; \
	fi; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test/summary.txt; \
	test $$failed -eq 0

test-runs: $(TEST_RESULTS)

$(TEST_RESULTS): FORCE
	@TEST_TIMEOUT=$(RUN_TIMEOUT) \
	    SIM_FAIL_REGEX='$(SIM_FAIL_REGEX)' \
	    SIM_ERROR_STATUS='$(SIM_ERROR_STATUS)' \
	    KNOWN_LIST=$(abspath $(KNOWN_LIST)) \
	    PATH=$(abspath $(VENV))/bin:$$PATH \
	    dv/run_test.sh $(TEST_NAME) $(TEST_SEED) $(TEST_DIR) $(@D) -- $(SIM_RUN)

# One test under Verilator, with the first listed seed unless SEED is given
test-verilator: TEST_NAME = $(NAME)
test-verilator: TEST_SEED = $(or $(SEED),$(firstword $($(NAME).seeds)))
test-verilator: TEST_DIR = $(call test_dir,$(NAME))
test-verilator: TEST_PLUSARGS = $($(NAME).plusargs)
test-verilator:
	@test -n "$(NAME)" || { echo "test-verilator: give NAME=test" >&2; exit 1; }
	@test -n "$(filter $(NAME),$(TESTS))" || { echo "test-verilator: $(NAME) is not in $(TEST_LIST)" >&2; exit 1; }
	@TEST_TIMEOUT=$(VERILATOR_TIMEOUT) \
	    SIM_FAIL_REGEX='$(VERILATOR_FAIL_REGEX)' \
	    KNOWN_LIST=/dev/null \
	    dv/run_test.sh $(TEST_NAME) $(TEST_SEED) $(TEST_DIR) $(BUILD)/verilator/$(NAME)-$(TEST_SEED) -- \
	    bash -c '$(VERILATOR_BUILD) > build.log 2>&1 && $(VERILATOR_RUN)'
	@grep -qx PASS $(BUILD)/verilator/$(NAME)-$(TEST_SEED)/result

# =============================================================================
# Mutants
# =============================================================================
# Units whose own tests pass; their rows of dv/mutants/table.tsv run in CI.
MUTANT_UNITS         := csr db qpc wqe key sched pbuf dma build rxp resp rel cqe

mutants: venv
	@$(PYTHON) dv/mutants/mutants.py run $(MUTANT_UNITS)

# Every seed of one test, run in a mutated copy of the repository
mutant-test: TEST_DIR = $(call test_dir,$(NAME))
mutant-test:
	@test -n "$(filter $(NAME),$(TESTS))" || { echo "mutant-test: $(NAME) is not in $(TEST_LIST)" >&2; exit 1; }
	@mkdir -p $(BUILD)/test
	@$(SIM_COMPILE) > $(BUILD)/test/compile.log 2>&1 || { echo mutant-build-error; exit 3; }
	@: > $(KNOWN_LIST)
	@$(MAKE) --no-print-directory -j$(JOBS) $(foreach seed,$($(NAME).seeds),$(BUILD)/test/$(NAME)-$(seed)/result)
	@for seed in $($(NAME).seeds); do grep -qx PASS $(BUILD)/test/$(NAME)-$$seed/result || exit 1; done

# Equivalence proofs of mutants, one folder each under dv/mutants/eqy. A proof
# runs in a folder that sees the repository as repo/ and the row's mutated file
# under mutant/, and only a proof that ends in a pass counts.
MUTANT_PROOFS        := $(sort $(notdir $(wildcard dv/mutants/eqy/M*)))
MUTANT_PROOF_DIR     := $(BUILD)/mutants/eqy

mutants-eqy: venv
	@test -n "$(MUTANT_PROOFS)" || { echo "mutants-eqy: no proof in dv/mutants/eqy" >&2; exit 1; }
	@failed=0; \
	for proof in $(MUTANT_PROOFS); do \
	    folder=$(MUTANT_PROOF_DIR)/$$proof; \
	    rm -rf $$folder; \
	    mkdir -p $$folder; \
	    ln -s $(CURDIR) $$folder/repo; \
	    if $(PYTHON) dv/mutants/eqy/mutate.py $$proof $$folder/mutant > $$folder/mutate.log 2>&1 && \
	       ( cd $$folder && TMPDIR=/tmp eqy -j $(JOBS) -f $(CURDIR)/dv/mutants/eqy/$$proof/$$proof.eqy -d job ) > $$folder/eqy.log 2>&1 && \
	       test -f $$folder/job/PASS; then \
	        echo "$$proof equivalent"; \
	    else \
	        echo "$$proof not proved ($$folder)"; \
	        failed=$$((failed + 1)); \
	    fi; \
	done; \
	test $$failed -eq 0

# =============================================================================
# Coverage, outside CI while it misses its goals or its time
# =============================================================================
# One Verilator build per test serves all of its seeds. A run that fails, or
# gives no data, fails the target, and its data is left out of the merge. An
# RTL file that no build of a passing run reads fails it too.
COVERAGE_DIR         := $(BUILD)/coverage
COVERAGE_EXCLUSIONS  := dv/coverage/exclusions.txt
COVERAGE_TIMEOUT     := 900
COVERAGE_LINE_GOAL   := 90
COVERAGE_BRANCH_GOAL := 90
COVERAGE_BUILD_JOBS  := 1

# COVERAGE_TESTS narrows a run, for example to $(UNIT_TESTS). Top-level runs
# go first, as their builds take longest.
COVERAGE_TESTS       := $(TESTS)
COVERAGE_RUNS        := $(foreach test,$(filter $(TOP_TESTS),$(COVERAGE_TESTS)) $(filter-out $(TOP_TESTS),$(COVERAGE_TESTS)), \
                        $(addprefix $(test)-,$($(test).seeds)))
COVERAGE_RESULTS     := $(addprefix $(COVERAGE_DIR)/run/,$(addsuffix /result,$(COVERAGE_RUNS)))

define COVERAGE_BUILD_RULE
$(COVERAGE_DIR)/obj/$(1)/Vtb: TEST_DIR = $(call test_dir,$(1))
$(COVERAGE_DIR)/obj/$(1)/Vtb: COVERAGE_OBJ = $(COVERAGE_DIR)/obj/$(1)
endef

define COVERAGE_RUN_RULE
$(COVERAGE_DIR)/run/$(1)-$(2)/result: $(COVERAGE_DIR)/obj/$(1)/Vtb
$(COVERAGE_DIR)/run/$(1)-$(2)/result: TEST_NAME = $(1)
$(COVERAGE_DIR)/run/$(1)-$(2)/result: TEST_SEED = $(2)
$(COVERAGE_DIR)/run/$(1)-$(2)/result: TEST_DIR = $(call test_dir,$(1))
$(COVERAGE_DIR)/run/$(1)-$(2)/result: TEST_PLUSARGS = $$($(1).plusargs)
$(COVERAGE_DIR)/run/$(1)-$(2)/result: export TEST_CHECK = $$($(1).check)
$(COVERAGE_DIR)/run/$(1)-$(2)/result: COVERAGE_OBJ = $(COVERAGE_DIR)/obj/$(1)
endef
$(foreach test,$(TESTS),$(eval $(call COVERAGE_BUILD_RULE,$(test))))
$(foreach test,$(TESTS),$(foreach seed,$($(test).seeds),$(eval $(call COVERAGE_RUN_RULE,$(test),$(seed)))))

coverage: venv
	@test -n "$(strip $(TESTS))" || { echo "coverage: $(TEST_LIST) lists no test" >&2; exit 1; }
	@test -f $(COVERAGE_EXCLUSIONS) || { echo "coverage: $(COVERAGE_EXCLUSIONS) is missing" >&2; exit 1; }
	@test -z "$(filter-out $(TESTS),$(COVERAGE_TESTS))" \
	    || { echo "coverage: not in $(TEST_LIST): $(filter-out $(TESTS),$(COVERAGE_TESTS))" >&2; exit 1; }
	@rm -rf $(COVERAGE_DIR)/run $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/report.txt
	@mkdir -p $(COVERAGE_DIR)/run
	@date +%s > $(COVERAGE_DIR)/start
	@$(MAKE) --no-print-directory -k -j$(JOBS) coverage-runs || true
	@: > $(COVERAGE_DIR)/report.txt; \
	merged=(); sources=(); failed=0; \
	for run in $(COVERAGE_RUNS); do \
	    verdict=$$(cat $(COVERAGE_DIR)/run/$$run/result 2>/dev/null || echo "NONE (no build)"); \
	    if [ "$$verdict" = PASS ] && [ -s $(COVERAGE_DIR)/run/$$run/coverage.dat ]; then \
	        merged+=($(COVERAGE_DIR)/run/$$run/coverage.dat); \
	        sources+=($(COVERAGE_DIR)/obj/$${run%-*}/Vtb__verFiles.dat); \
	    else \
	        failed=$$((failed + 1)); \
	        echo "coverage: $$run $$verdict, left out of the merge" | tee -a $(COVERAGE_DIR)/report.txt; \
	    fi; \
	done; \
	test $${#merged[@]} -gt 0 || { echo "coverage: no run passed" >&2; exit 1; }; \
	$(COVERAGE_MERGE) $(COVERAGE_DIR)/merged.dat "$${merged[@]}" > $(COVERAGE_DIR)/merge.log 2>&1 \
	    || { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed" >&2; exit 1; }; \
	echo "$${#merged[@]} runs merged, $$failed failed" | tee -a $(COVERAGE_DIR)/report.txt; \
	status=0; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_EXCLUSIONS) \
	    $(COVERAGE_LINE_GOAL) $(COVERAGE_BRANCH_GOAL) $$(printf '%s\n' "$${sources[@]}" | sort -u) \
	    | tee -a $(COVERAGE_DIR)/report.txt || status=1; \
	echo "coverage: $(words $(COVERAGE_RUNS)) runs in $$(( $$(date +%s) - $$(cat $(COVERAGE_DIR)/start) )) s" \
	    | tee -a $(COVERAGE_DIR)/report.txt; \
	test $$status -eq 0 && test $$failed -eq 0

coverage-runs: $(COVERAGE_RESULTS)

$(COVERAGE_DIR)/obj/%/Vtb: FORCE
	@mkdir -p $(@D)
	@$(COVERAGE_BUILD) > $(@D)/build.log 2>&1 \
	    || { tail -n 20 $(@D)/build.log; echo "coverage: $* does not build under Verilator" >&2; exit 1; }

$(COVERAGE_RESULTS): FORCE
	@test -n "$(TEST_SEED)" || { echo "coverage: $@ has no test rule" >&2; exit 1; }
	@TEST_TIMEOUT=$(COVERAGE_TIMEOUT) \
	    SIM_FAIL_REGEX='$(VERILATOR_FAIL_REGEX)' \
	    KNOWN_LIST=/dev/null \
	    PATH=$(abspath $(VENV))/bin:$$PATH \
	    dv/run_test.sh $(TEST_NAME) $(TEST_SEED) $(TEST_DIR) $(@D) -- $(COVERAGE_RUN)

# =============================================================================
# Formal proofs
# =============================================================================
# Every folder of dv/formal with a .sby file is one job. Jobs run one after
# another by default, and a job's tasks FORMAL_TASK_JOBS at a time. A task
# passes only when its status file says so. A full run took 394 s, most of it
# in the bitmap and payload buffer jobs.
FORMAL_DIR           := $(BUILD)/formal
FORMAL_TIMEOUT       := 1800
FORMAL_JOBS          := 1
FORMAL_TASK_JOBS     := 2
FORMAL_NAMES         := $(sort $(patsubst dv/formal/%/,%,$(dir $(wildcard dv/formal/*/*.sby))))

formal:
	@test -n "$(FORMAL_NAMES)" || { echo "formal: no .sby file under dv/formal" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_NAMES)) || status=1; \
	echo "formal: $(words $(FORMAL_NAMES)) jobs in $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0

formal-%: FORMAL_NAME = $*
formal-%: FORMAL_FILE = $(wildcard dv/formal/$*/*.sby)
formal-%: FORCE
	@test $(words $(FORMAL_FILE)) -eq 1 || { echo "formal: dv/formal/$* needs exactly one .sby file" >&2; exit 1; }
	@if grep -qE '^\s*([a-z_0-9]+:\s*)?mode\s+bmc' $(FORMAL_FILE) \
	    && ! grep -qE '^\s*([a-z_0-9]+:\s*)?depth\s+[0-9]+' $(FORMAL_FILE); then \
	    echo "formal: $* is a bounded check that states no depth" >&2; exit 1; \
	fi
	@mkdir -p $(FORMAL_DIR)/$*
	@start=$$(date +%s); \
	timeout --kill-after=10 $(FORMAL_TIMEOUT) bash -c '$(FORMAL_RUN)' > $(FORMAL_DIR)/$*/sby.log 2>&1; \
	exit_code=$$?; \
	status=$$exit_code; \
	names=$$($(FORMAL_TASKS)) || status=1; \
	tasks=$(FORMAL_DIR)/$*/$*; \
	[ -z "$$names" ] || tasks=$$(printf '$(FORMAL_DIR)/$*/$*_%s ' $$names); \
	for task in $$tasks; do \
	    verdict=$$(cat $$task/status 2>/dev/null || echo "NONE"); \
	    grep -qE '$(FORMAL_PASS_REGEX)' <<< "$$verdict" || status=1; \
	    printf '%-36s %s\n' "$${task##*/}" "$$verdict"; \
	done; \
	[ $$exit_code -ne 124 ] || echo "formal: $* timed out after $(FORMAL_TIMEOUT) s" >&2; \
	echo "formal: $* $$( [ $$status -eq 0 ] && echo PASS || echo FAIL ) in $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0

# =============================================================================
# Protocol models, outside CI
# =============================================================================
ifneq ($(wildcard dv/murphi/model.mk),)
include dv/murphi/model.mk
else
model:
	@echo "model: dv/murphi/model.mk is missing" >&2; exit 1
endif

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/verilator $(BUILD)/coverage $(BUILD)/formal

FORCE:
