# Cache build, lint and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

BUILD_DIR := build
BUILDS := small full
JOBS ?= $(shell nproc)
VERILATOR_JOBS ?= 2
LIB_ONLY ?=

LIB_FILELIST := rtl/lib/kls_lib.f
ELAB_LIB_TOPS := kls_secded_enc kls_secded_dec kls_ram_1rw kls_ram_1r1w kls_fifo kls_rst_sync kls_first_set
MACRO_MODELS_F := rtl/lib/macros/kls_macros.f
MACRO_MODELS := $(shell grep -v '^\s*\(#\|//\|$$\)' $(MACRO_MODELS_F))
VERILATOR_WAIVERS := rtl/lint/verilator.vlt

include syn/asap7.mk
include tools/tools.mk
include tools/cocotb.mk

.PHONY: all lint lint-lib elab test coverage formal model synth clean sim-sv sim-sv-verilator py-test \
  mutants sim-sv-build sim-sv-verilator-build pnr gatesim

all: lint elab test

# Lint
lint: lint-lib $(if $(LIB_ONLY),,$(addprefix lint-build-,$(BUILDS)))
	@echo "lint: passed$(if $(LIB_ONLY), (library only, builds not linted))"

lint-lib:
	@echo "lint: library (Verilator, slang)"
	@verilator --lint-only --quiet -Wall $(VERILATOR_WAIVERS) rtl/lint/verilator_lib.vlt \
	  -f $(MACRO_MODELS_F) -f $(LIB_FILELIST)
	@slang -Wextra -Werror -q -f $(MACRO_MODELS_F) -f $(LIB_FILELIST)

lint-build-%: check-build-%
	@echo "lint: kls_llc_$* (Verilator, slang)"
	@verilator --lint-only --quiet -Wall $(VERILATOR_WAIVERS) -f $(MACRO_MODELS_F) -f rtl/kls_llc_$*.f \
	  --top-module kls_llc_$*
	@slang -Wextra -Werror -q -f $(MACRO_MODELS_F) -f rtl/kls_llc_$*.f --top kls_llc_$*

check-build-%:
	@test -f rtl/kls_llc_$*.f || { echo "error: rtl/kls_llc_$*.f is missing" >&2; exit 1; }

# Synthesis front-end checks
elab: $(addprefix elab-lib-,$(ELAB_LIB_TOPS)) $(if $(LIB_ONLY),,$(addprefix elab-build-,$(BUILDS)))
	@echo "elab: passed$(if $(LIB_ONLY), (library only, builds not read))"

elab-lib-%:
	@echo "elab: $*"
	@mkdir -p $(BUILD_DIR)/elab
	@$(call elab_cmd,$*,$(LIB_FILELIST)) > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }

elab-build-%: check-build-%
	@echo "elab: kls_llc_$*"
	@mkdir -p $(BUILD_DIR)/elab
	@$(call elab_cmd,kls_llc_$*,rtl/kls_llc_$*.f) > $(BUILD_DIR)/elab/kls_llc_$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/kls_llc_$*.log; exit 1; }

# Tests
# TEST_REUSE names an output folder (build/coverage) whose passing runs of the same tests on this
# tree count for make test, so that CI runs the unit testbenches under Verilator once.
TEST_REUSE ?=

test:
	@python3 dv/run_tests.py --jobs $(JOBS) $(if $(TEST_REUSE),--reuse $(TEST_REUSE))

# Line, branch and cover-point coverage of the small build under Verilator
# Each run writes its own coverage file, because every run starts in the top folder.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_LIST := dv/coverage.list
COVERAGE_OPTIONS := --coverage-line --coverage-user
VERILATOR_PLUSARGS ?= $(if $(VERILATOR_COVERAGE),+verilator+coverage+file+$(OUTDIR)/coverage.dat)

# A failed run still leaves the others' figures in the report, and fails the target there.
coverage:
	@rm -rf $(COVERAGE_DIR)
	@status=0; \
	python3 dv/run_tests.py --list $(COVERAGE_LIST) --jobs $(JOBS) --out $(COVERAGE_DIR) \
	  --make-var "VERILATOR_COVERAGE=$(COVERAGE_OPTIONS)" || status=1; \
	python3 dv/cover/report.py --list $(COVERAGE_LIST) --runs $(COVERAGE_DIR) \
	  --exclusions dv/cover/exclusions.txt --plan doc/testplan.rst --minimum 90 \
	  --known-misses dv/cover/known_misses.txt || status=1; \
	exit $$status

# One test, as the test runner calls it
sim-sv:
	@$(SIM_SV_CMD)

sim-sv-verilator:
	@verilator --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
	  -j $(VERILATOR_JOBS) $(VERILATOR_CXX_OPT) -f $(MACRO_MODELS_F) -f $(FILELIST) --top-module $(TOP) \
	  $(VERILATOR_COVERAGE) --Mdir $(OUTDIR)/obj -o sim > $(OUTDIR)/build.log 2>&1 \
	  || { cat $(OUTDIR)/build.log; exit 1; }
	@$(OUTDIR)/obj/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 $(VERILATOR_PLUSARGS)

py-test:
	@python3 -m pytest -q -p no:cacheprovider $(FILELIST)


# Units whose mutant rows run, extended in the landing where a unit's own tests first pass
MUTANT_UNITS := lib ingress tag_pipe partition tracker data_array line_buf mem_port directory pool rsp_out stash \
  delete maint regs wb_bound err_queue
MUTANT_TABLE ?= dv/mutants/mutants.tsv

# Planted test bugs, run on copies under build/mutants
mutants:
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" --jobs $(JOBS)

# Build only, for the mutant runner
sim-sv-build:
	@$(SIM_SV_BUILD_CMD)

sim-sv-verilator-build:
	@verilator --lint-only --timing -Wno-fatal -f $(MACRO_MODELS_F) -f $(FILELIST) --top-module $(TOP)

# Formal proofs at small sizes, each job in its own folder under build/formal
FORMAL_DIR := dv/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))

formal:
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(JOBS) at a time"
	@mkdir -p $(BUILD_DIR)/formal
	@rm -f $(BUILD_DIR)/formal/*.result
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@python3 $(FORMAL_DIR)/summary.py $(FORMAL_DIR) $(BUILD_DIR)/formal $(FORMAL_PROOFS)

formal-%:
	@python3 $(FORMAL_DIR)/prove.py $(FORMAL_DIR)/$*.sby $(BUILD_DIR)/formal

# Protocol models, outside CI
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "error: model/model.mk is missing" >&2
	@exit 1
endif

# Full-build synthesis, outside CI
# The slices are kept as modules and built once, because the flat build of eight slices ran out
# of memory.
SYN_KEEP_MODULES := kls_slice

synth: check-build-full
	@mkdir -p $(BUILD_DIR)/synth
	@echo "synth: kls_llc_full, log in $(BUILD_DIR)/synth/kls_llc_full.log"
	@$(call synth_cmd,kls_llc_full,rtl/kls_llc_full.f,syn/kls_llc.sdc,$(BUILD_DIR)/synth) \
	  > $(BUILD_DIR)/synth/kls_llc_full.log 2>&1 || { tail -n 40 $(BUILD_DIR)/synth/kls_llc_full.log; exit 1; }
	@grep "^synth:" $(BUILD_DIR)/synth/kls_llc_full.log

# Layout unit by unit, outside CI
# Each unit is synthesized alone from a wrapper that sets the full-build parameters, placed and
# routed in its own work folder, and its routed netlist is proved against the RTL. The whole cache
# is too large for one layout at full size, so kls_llc_reduced lays out the top with its slices and
# cores at reduced sizes. Synthesis keeps its inner stages, which guide the equivalence checker's
# search and are not taken as proof.
# UNIT_MACROS_<unit> names the memory macros of a unit, which synthesis leaves as black boxes and
# the equivalence check compares at their pins.
PNR_UNITS ?= \
  kls_line_buf_full \
  kls_llc_reduced \
  kls_data_array_full \
  kls_regs_full \
  kls_tracker_full \
  kls_data_buf_full \
  kls_tag_arrays_full \
  kls_tag_decide_full \
  kls_ingress_full \
  kls_mem_port_full \
  kls_directory_full \
  kls_rsp_out_full \
  kls_partition_full \
  kls_err_queue_full \
  kls_suspect_full \
  kls_pool_credit_full \
  kls_pool_port_full \
  kls_io_rsp_full \
  kls_wb_bound_full \
  kls_tag_hazard_full \
  kls_delete_full \
  kls_stash_full \
  kls_dir_decide_full \
  kls_maint_full \
  kls_io_wdata_full \

UNIT_MACROS_kls_pool_port_full := fakeregfile_128x64
UNIT_MACROS_kls_data_array_full := fakeram7_2048x39
UNIT_MACROS_kls_tag_arrays_full := fakeregfile_128x64
UNIT_MACROS_kls_data_buf_full := fakeregfile_64x64
UNIT_MACROS_kls_llc_reduced := fakeram7_128x64 fakeregfile_32x46

# Skew limits of the clock tree, in ps
# UNIT_CLOCK_SKEW_<unit> bounds the skew that the tree builder may spend on timing. Left free in the
# data buffer, it spread the clock over 185 to 480 ps after the clock port, which left more hold to
# pad at the input ports than the hold repair could insert.
UNIT_CLOCK_SKEW_kls_data_buf_full := 50

# Units whose synthesis keeps every register of the source
# The data buffer's proof found no partner for the merged bits of its line counters, so its
# registers are kept and pair by name. Its proof still gives no answer within its budget.
UNIT_KEEP_REGISTERS_kls_data_buf_full := 1
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 2
# Units laid out at once, each on PNR_CORES cores
# They are started by xargs rather than make -j, because the stock flow's stages must run one at a
# time and would take make's job slots as leave to run side by side.
PNR_JOBS ?= 3
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/kls_unit.sdc

pnr:
	@status=0; \
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I UNIT $(MAKE) --no-print-directory pnr-unit-UNIT \
	  || status=1; \
	python3 syn/pnr/report.py --dir $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-unit-%: JOBS := $(PNR_CORES)
pnr-unit-%: SYN_KEEP_MODULES :=
pnr-unit-%: SYN_KEEP_REGISTERS = $(UNIT_KEEP_REGISTERS_$*)
pnr-unit-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr: $* synthesis, log in $(PNR_DIR)/$*/synth.log"
	@$(call synth_cmd,$*,syn/pnr/$*.f,$(PNR_SDC),$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/synth/stages) \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/synth.log; exit 1; }
	@grep "^synth:.*worst \(setup\|recovery\) slack" $(PNR_DIR)/$*/synth.log
	@echo "pnr: $* place and route, log in $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	$(call pnr_flow_cmd,$(PNR_CONFIG),$*,$(PNR_DIR)/$*/synth/$*.v,$(UNIT_MACROS_$*),$(PNR_DIR)/$*,$(UNIT_CLOCK_SKEW_$*)) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/flow_seconds; \
	echo "pnr: $* place and route done in $$(cat $(PNR_DIR)/$*/flow_seconds) s"
	@$(call equiv_unit_cmd,$*,syn/pnr/$*.f,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/equiv,$(SYN_SLOW_LIBS) \
	  $(foreach macro,$(UNIT_MACROS_$*),$(SYN_LIB_DIR)/$(macro).lib),$(PNR_DIR)/$*/synth/stages)

# Gate-level simulation from X, outside CI
# The unit is synthesized as for its layout, and its netlist leaves reset in the simulator with
# every register unknown at the start.
GATESIM_UNIT := kls_err_queue_full
GATESIM_DIR := $(BUILD_DIR)/gatesim

gatesim: JOBS := $(PNR_CORES)
gatesim: SYN_KEEP_MODULES :=
gatesim:
	@rm -rf $(GATESIM_DIR)
	@mkdir -p $(GATESIM_DIR)/synth
	@echo "gatesim: $(GATESIM_UNIT) synthesis, log in $(GATESIM_DIR)/synth.log"
	@$(call synth_cmd,$(GATESIM_UNIT),syn/pnr/$(GATESIM_UNIT).f,$(PNR_SDC),$(GATESIM_DIR)/synth) \
	  > $(GATESIM_DIR)/synth.log 2>&1 || { tail -n 40 $(GATESIM_DIR)/synth.log; exit 1; }
	@echo "gatesim: $(GATESIM_UNIT) netlist in the simulator, log in $(GATESIM_DIR)/sim.log"
	@$(call gatesim_cmd,$(GATESIM_DIR)/synth/$(GATESIM_UNIT).v,rtl/kls_pkg.sv dv/gate/kls_err_queue_gate_tb.sv,kls_err_queue_gate_tb) \
	  > $(GATESIM_DIR)/sim.log 2>&1 || { cat $(GATESIM_DIR)/sim.log; exit 1; }
	@grep "^gatesim:" $(GATESIM_DIR)/sim.log
	@grep -q "^gatesim: $(GATESIM_UNIT) passed" $(GATESIM_DIR)/sim.log

clean:
	rm -rf $(BUILD_DIR)
