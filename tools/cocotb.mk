# Cocotb runs of the top-level testbench, on the simulator and on Verilator

# A failed cocotb test still exits 0 on both simulators, so the caller reads
# $(OUTDIR)/results.xml. TESTCASE selects test cases by a regular expression.

COCOTB_LIB_DIR = $(shell cocotb-config --lib-dir)
COCOTB_SHARE = $(shell cocotb-config --share)
COCOTB_VPI_ICARUS = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_USERS = $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)
VERILATOR_JOBS ?= 2
VERILATOR_COVERAGE ?=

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

# Simulator, four-state
TB_COCOTB_POPPY = poppy sim -f $(MACRO_MODELS_F) -f $(FILELIST) --top $(TOP) --seed $(SEED) \
  --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS)

# Simulator, with every register and memory of the design starting from random two-state values
TB_RANDOM_INIT_MODULE ?= kls_llc_small
TB_COCOTB_POPPY_RANDOM = $(TB_COCOTB_POPPY) --two-state=random:$(SEED) --two-state-module $(TB_RANDOM_INIT_MODULE)

# Verilator, built once per output folder
TB_VERILATOR_BUILD = verilator -cc --exe --build -j $(VERILATOR_JOBS) -Mdir $(OUTDIR)/obj \
  --top-module $(TOP) --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -o Vtop \
  -Wno-fatal -Wno-lint -Wno-style --assert --x-assign unique --x-initial unique $(VERILATOR_COVERAGE) \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
  -f $(MACRO_MODELS_F) -f $(FILELIST) $(COCOTB_SHARE)/lib/verilator/verilator.cpp

.PHONY: sim-cocotb-tb sim-cocotb-random-init sim-cocotb-verilator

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
	@$(TB_VERILATOR_BUILD) > $(OUTDIR)/build.log 2>&1 || { tail -n 40 $(OUTDIR)/build.log; exit 1; }
	@$(TB_COCOTB_ENV) $(OUTDIR)/obj/Vtop +verilator+seed+$(SEED) +verilator+rand+reset+2
