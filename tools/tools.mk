# -----------------------------------------------------------------------------
# tools.mk
# Commands, options and messages of the tools
# -----------------------------------------------------------------------------

# =============================================================================
# Executables
# =============================================================================
SIM_TOOL             := poppy
SYNTH_TOOL           := gatesyn
PNR_TOOL             := laypnr
EQUIV_TOOL           := eqcheck
VERILATOR            := verilator

TOOLS_FOR_CI         := $(SIM_TOOL) $(SYNTH_TOOL)

TOOLS_VERSIONS       =  $(SIM_TOOL) --version; \
                        $(SYNTH_TOOL) --version; \
                        $(PNR_TOOL) -version; \
                        $(EQUIV_TOOL) --version; \
                        $(VERILATOR) --version

# =============================================================================
# Simulator
# =============================================================================
# Runs in the test's own folder with TEST_DIR, TEST_SEED, TEST_DUT and
# TEST_PLUSARGS set.
# The design modules start from a random two-state value drawn from the seed,
# so a register that misses its reset shows up as a seed-dependent fail.
SIM_RANDOM_START     =  $(if $(filter-out none,$(TEST_DUT)), \
                        --two-state=random:$(TEST_SEED) \
                        $(foreach module,$(TEST_DUT),--two-state-module $(module)))

# A run ends at its tenth error, so a failing test does not use up its time.
SIM_RUN              =  $(SIM_TOOL) sim \
                        -f $(TEST_DIR)/files.f \
                        --top tb \
                        --seed $(TEST_SEED) \
                        --stop-after-errors 10 \
                        $(SIM_RANDOM_START) \
                        $(TEST_PLUSARGS)

# Compile without running, from the repository root with TEST_DIR set
SIM_COMPILE          =  $(SIM_TOOL) sim \
                        --lint-only \
                        -f $(TEST_DIR)/files.f \
                        --top tb

# Lines of the simulator's log that mean an error, a fatal or a failed assertion
SIM_FAIL_REGEX       := ^(ERROR|FATAL): |assertion failed|: error:

# Exit status of a run that ended on errors of the design or the testbench.
# Any other status is a crash of the simulator.
SIM_ERROR_STATUS     := 1

# =============================================================================
# Verilator run of one test
# =============================================================================
# Testbench warnings stay warnings here, because make lint covers the RTL.
VERILATOR_BUILD      =  $(VERILATOR) --binary --timing --assert \
                        --x-assign unique \
                        --x-initial unique \
                        -Wno-fatal \
                        -Wno-lint \
                        -Wno-style \
                        -f $(TEST_DIR)/files.f \
                        --top-module tb \
                        -Mdir obj \
                        -j $(JOBS)

VERILATOR_RUN        =  obj/Vtb \
                        +verilator+seed+$(TEST_SEED) \
                        +verilator+rand+reset+2 \
                        $(TEST_PLUSARGS)

VERILATOR_FAIL_REGEX := %(Error|Fatal)|Assertion failed

# =============================================================================
# Verilator coverage build and run of one test
# =============================================================================
# Runs from the repository root with TEST_DIR and COVERAGE_OBJ set. Every file
# is measured, and the report keeps the points of rtl/ alone.
COVERAGE_OPTIONS     := --coverage-line --coverage-user

COVERAGE_BUILD       =  $(VERILATOR) --binary --timing --assert \
                        --x-assign unique \
                        --x-initial unique \
                        -Wno-fatal \
                        -Wno-lint \
                        -Wno-style \
                        $(COVERAGE_OPTIONS) \
                        -f $(TEST_DIR)/files.f \
                        --top-module tb \
                        -Mdir $(COVERAGE_OBJ) \
                        -j $(COVERAGE_BUILD_JOBS) \
                        -MAKEFLAGS "$(COVERAGE_CXX_LEVELS)"

# The compiler's time on the top-level builds outweighs their runs, so the
# model is built without optimization. At the default -Os a top-level build
# took about five times as long.
COVERAGE_CXX_LEVELS  := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Runs in the test's own folder, which receives coverage.dat
COVERAGE_RUN         =  $(abspath $(COVERAGE_OBJ))/Vtb \
                        +verilator+seed+$(TEST_SEED) \
                        +verilator+rand+reset+2 \
                        +verilator+coverage+file+coverage.dat \
                        $(TEST_PLUSARGS)

COVERAGE_MERGE       =  verilator_coverage --write

# =============================================================================
# SymbiYosys job
# =============================================================================
# Yosys's abc can hang when TMPDIR is a long path, so it is set to /tmp.
FORMAL_RUN           =  TMPDIR=/tmp sby -f -j $(FORMAL_TASK_JOBS) \
                        --prefix $(FORMAL_DIR)/$(FORMAL_NAME)/$(FORMAL_NAME) \
                        $(FORMAL_FILE)

# Task names of the job, none for a job without tasks
FORMAL_TASKS         =  sby --dumptasks $(FORMAL_FILE)

# Lines of a task's status file that mean a pass
FORMAL_PASS_REGEX    := ^PASS

# =============================================================================
# Elaboration check by the synthesis tool
# =============================================================================
# Runs from the repository root with BUILD_LIST, TOP and ELAB_DIR set. Under
# --no-guess a macro of the file list that no source reads is an error too.
ELAB_RUN             =  $(SYNTH_TOOL) \
                        --no-guess \
                        --run-record $(ELAB_DIR)/run.json \
                        lint \
                        --top $(TOP) \
                        --rules chip \
                        --no-latches \
                        --lists $(ELAB_DIR)/ \
                        -f $(BUILD_LIST)

# The run record must say pass, and every log line must be one of these.
ELAB_PASS_TEXT       := "end": "pass"
ELAB_LOG_REGEX       := ^(generated-by: gatesyn [^ ]+ source=[0-9a-f]+ build=[a-z]+|Note: \[BASE-008\] inputs generated-by: unknown|Note: \[BASE-009\] generated-by: .*)$$

# Registers that take a start value from an initial block, one per line
ELAB_INIT_LIST       =  $(ELAB_DIR)/init.txt
