# Commands of the simulator, synthesis, equivalence checker and router

SIM := poppy
SYNTH := gatesyn
EQUIV := eqcheck
ROUTER := laypnr

# Simulator, plain SystemVerilog testbench
SIM_SV_CMD = $(SIM) sim -f $(MACRO_MODELS_F) -f $(FILELIST) --top $(TOP) --seed $(SEED)

# Simulator, elaboration only
SIM_SV_BUILD_CMD = $(SIM) elab -f $(MACRO_MODELS_F) -f $(FILELIST) --top $(TOP)

# Synthesis front end: refuse latches, loops, undriven and multiply driven nets
# The macro models are read as trusted text and the macros stay black boxes.
elab_cmd = $(SYNTH) lint --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(SYN_MACROS)) \
  --top $(1) -f $(2)

# Synthesis of one build, macros as black boxes from their Liberty files
# Arguments: top, file list, SDC, output folder, and a folder for the inner stages if wanted
synth_cmd = \
  SYNTH_CELL_LIBS="$(SYN_SLOW_LIBS)" \
  SYNTH_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
  SYNTH_DONT_USE="$(SYN_DONT_USE)" \
  SYNTH_THREADS=$(JOBS) \
  SYNTH_KEEP_MODULES="$(SYN_KEEP_MODULES)" \
  SYNTH_KEEP_REGISTERS="$(SYN_KEEP_REGISTERS)" \
  SYNTH_STAGES="$(5)" \
  $(SYNTH) tools/synth.tcl $(1) $(2) $(3) $(4)

# Equivalence checker and router, for the layout flow
EQUIV_CMD = $(EQUIV) --config
ROUTER_EXE = $(shell command -v $(ROUTER))

# Versions for tools/README.rst
tool-versions:
	@for tool in $(SIM) $(SYNTH) $(EQUIV) $(ROUTER); do $$tool --version | head -n 1; done

# Layout of one unit by the stock flow, with the router as its OpenROAD
# Arguments: config, unit, netlist, macros, work folder, and a skew limit of the clock tree in ps
# if wanted
pnr_flow_cmd = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) UNIT=$(2) UNIT_NETLIST=$(abspath $(3)) UNIT_MACROS="$(4)" \
  WORK_HOME=$(abspath $(5)) OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) \
  $(if $(6),CTS_ARGS="$(ROUTER_CTS_ARGS) -max_skew $(6)") finish

# Clock tree options of the stock flow, which a skew limit extends
ROUTER_CTS_ARGS = -sink_clustering_enable -repair_clock_nets

# Equivalence of one routed unit against its RTL, on PNR_CORES threads
# Arguments: top, file list, routed netlist, work folder, cell libraries, and the synthesis stages
# of its netlist as hints if given
equiv_unit_cmd = EQUIV_STAGES="$(6)" EQUIV_THREADS=$(PNR_CORES) \
  tools/equiv_unit.sh $(1) $(2) $(3) $(4) $(5)

# Simulator, synthesized netlist with the ASAP7 cell models, every register from X
# Arguments: netlist, testbench files, top
GATESIM_CELL_MODELS = $(wildcard $(SYN_PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(SYN_PLATFORM_DIR)/verilog/stdcell/empty.v
gatesim_cmd = $(SIM) sim -nospecify $(1) $(GATESIM_CELL_MODELS) $(2) --top $(3) --seed 1
