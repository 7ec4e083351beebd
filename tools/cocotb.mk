# Cocotb runs of the top-level testbench, on the simulator and on Verilator

# A failed cocotb test still exits 0 on both simulators, so the caller reads
# $(OUTDIR)/results.xml. TESTCASE selects test cases by a regular expression.

COCOTB_LIB_DIR = $(shell cocotb-config --lib-dir)
COCOTB_SHARE = $(shell cocotb-config --share)
COCOTB_VPI_ICARUS = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_USERS = $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)
VERILATOR_JOBS ?= 2
VERILATOR_COVERAGE ?=

# C++ optimization of Verilator models, used by the unit testbenches too. Most runs are short, so
# -O0 saves more compile time than the default -Os gains in run time. The suspect table testbench
# simulates over a million cycles, which take six times as long at -O0, so it keeps -Os.
VERILATOR_DEFAULT_OPT_TOPS := tb_suspect
VERILATOR_CXX_OPT ?= $(if $(filter $(VERILATOR_DEFAULT_OPT_TOPS),$(TOP)),, \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

# Environment of one cocotb run
TB_COCOTB_ENV = \
  COCOTB_TEST_MODULES=$(MODULE) \
  COCOTB_TOPLEVEL=$(TOP) \
  COCOTB_RANDOM_SEED=$(SEED) \
  $(if $(TESTCASE),COCOTB_TEST_FILTER='$(TESTCASE)') \
  COCOTB_RESULTS_FILE=$(abspath $(OUTDIR))/results.xml \
  PYGPI_PYTHON_BIN=$(shell cocotb-config --python-bin) \
  GPI_USERS="$(COCOTB_USERS)" \
  PYTHONPATH=$(abspath $(MODULE_DIR))$(if $(PYTHONPATH),:$(PYTHONPATH))

# Build folder shared by the runs of one testbench top, made by the *-build targets.
# Without it every run compiles on its own, into its output folder for Verilator.
SIM_BUILD_DIR ?=

# Simulator, four-state. Poppy keys its compile cache on the sources and the compile options,
# which leave out --seed, -vpi and plusargs, so every run of one top loads the image that the
# build left in the cache. A --two-state run looks up a key of its own and stores nothing, so
# the random-init runs still compile each on their own.
TB_COCOTB_POPPY_COMPILE = poppy sim -f $(MACRO_MODELS_F) -f $(FILELIST) --top $(TOP) --seed $(SEED) \
  --timescale 1ns/1ps $(if $(SIM_BUILD_DIR),--cache $(SIM_BUILD_DIR)/cache)
TB_COCOTB_POPPY = $(TB_COCOTB_POPPY_COMPILE) -vpi $(COCOTB_VPI_ICARUS)

# Simulator, with every register and memory of the design starting from random two-state values
TB_RANDOM_INIT_MODULE ?= kls_llc_small
TB_COCOTB_POPPY_RANDOM = $(TB_COCOTB_POPPY) --two-state=random:$(SEED) --two-state-module $(TB_RANDOM_INIT_MODULE)

# Verilator, built once per build folder
TB_VERILATOR_DIR = $(if $(SIM_BUILD_DIR),$(SIM_BUILD_DIR),$(OUTDIR))
TB_VERILATOR_BUILD = verilator -cc --exe --build -j $(VERILATOR_JOBS) $(VERILATOR_CXX_OPT) -Mdir $(TB_VERILATOR_DIR)/obj \
  --top-module $(TOP) --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -o Vtop \
  -Wno-fatal -Wno-lint -Wno-style --assert --x-assign unique --x-initial unique $(VERILATOR_COVERAGE) \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
  -f $(MACRO_MODELS_F) -f $(FILELIST) $(COCOTB_SHARE)/lib/verilator/verilator.cpp

.PHONY: sim-cocotb-tb sim-cocotb-random-init sim-cocotb-verilator sim-cocotb-tb-build sim-cocotb-verilator-build

# Compile into the cache only. The testbench top drives no clock, so without cocotb the run ends
# at time 0. Options such as -timeout would change the cache key and are left out.
sim-cocotb-tb-build:
	@test -n "$(SIM_BUILD_DIR)" || { echo "error: $@ needs SIM_BUILD_DIR" >&2; exit 1; }
	@mkdir -p $(SIM_BUILD_DIR)/cache
	@$(TB_COCOTB_POPPY_COMPILE)
	@ls $(SIM_BUILD_DIR)/cache/*.image > /dev/null 2>&1 || { echo "error: no image in $(SIM_BUILD_DIR)/cache" >&2; exit 1; }

sim-cocotb-verilator-build:
	@test -n "$(SIM_BUILD_DIR)" || { echo "error: $@ needs SIM_BUILD_DIR" >&2; exit 1; }
	@mkdir -p $(SIM_BUILD_DIR)
	@$(TB_VERILATOR_BUILD) > $(SIM_BUILD_DIR)/verilator.log 2>&1 || { tail -n 40 $(SIM_BUILD_DIR)/verilator.log; exit 1; }
	@tail -n 3 $(SIM_BUILD_DIR)/verilator.log

sim-cocotb-tb:
	@mkdir -p $(OUTDIR)
	@rm -f $(OUTDIR)/results.xml
	@$(TB_COCOTB_ENV) $(TB_COCOTB_POPPY)

sim-cocotb-random-init:
	@mkdir -p $(OUTDIR)
	@rm -f $(OUTDIR)/results.xml
	@$(TB_COCOTB_ENV) KLS_TB_RANDOM_INIT=1 $(TB_COCOTB_POPPY_RANDOM)

sim-cocotb-verilator:
	@mkdir -p $(OUTDIR)
	@rm -f $(OUTDIR)/results.xml
	@$(if $(SIM_BUILD_DIR),,$(TB_VERILATOR_BUILD) > $(OUTDIR)/build.log 2>&1 || { tail -n 40 $(OUTDIR)/build.log; exit 1; })
	@$(TB_COCOTB_ENV) $(TB_VERILATOR_DIR)/obj/Vtop +verilator+seed+$(SEED) +verilator+rand+reset+2 $(VERILATOR_PLUSARGS)
