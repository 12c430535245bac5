# Lint, test and elaboration of the mem and lsx builds

BUILD ?= build
BUILDS := mem lsx

TOP_mem := mq_decoder_mem
TOP_lsx := mq_decoder_lsx
LIST_mem ?= rtl/mq_mem.f
LIST_lsx ?= rtl/mq_lsx.f
DEFINES_mem ?=
DEFINES_lsx ?=

WAIVERS := lint/waivers.vlt

VERILATOR_TEST_FLAGS := --cc --exe --build -j 0 --assert -Wall -O2 -CFLAGS -O2 \
	-CFLAGS -I$(CURDIR)/dv/unit --x-assign unique --x-initial unique $(MQ_VERILATOR_FLAGS)
TEST_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

FLOW_DIR := $(BUILD)/flow
FLOW_DIR_mem = $(FLOW_DIR)
FLOW_DIR_lsx = $(BUILD)/flow_lsx
FLOW_CONFIG_mem := syn/config.mk
FLOW_CONFIG_lsx := syn/config_lsx.mk
FLOW_ARGS ?=

.PHONY: lint test coverage mutants formal elab sram synth synth-unit area timing floorplan pnr gate gate-reset gate-test perf accuracy clean

# A build whose top module is not in its file list cannot be checked, so it fails.
define require_top
test -f $(LIST_$(1)) || { echo "$(1): file list $(LIST_$(1)) does not exist"; exit 1; }; \
grep -Eqs '^[[:space:]]*module[[:space:]]+$(TOP_$(1))\b' $$(grep -v '^+' $(LIST_$(1))) || \
	{ echo "$(1): top module $(TOP_$(1)) is not defined in any file of $(LIST_$(1))"; exit 1; }
endef

# Each build is checked even when the other one fails.
define each_build
status=0; for build in $(BUILDS); do $(MAKE) --no-print-directory $(1)-$$build || status=1; done; exit $$status
endef

# Lint
lint:
	@$(call each_build,lint)

lint-%:
	@$(call require_top,$*)
	@status=0; \
	verilator --lint-only --quiet -Wall $(WAIVERS) -f $(LIST_$*) --top-module $(TOP_$*) $(DEFINES_$*) || status=1; \
	slang -q -Wextra -Werror -f $(LIST_$*) --top $(TOP_$*) $(DEFINES_$*) || status=1; \
	if [ $$status -eq 0 ]; then echo "lint $*: clean"; else echo "lint $*: FAILED"; fi; \
	exit $$status

# Tests
test:
	@BUILD=$(BUILD) dv/run_tests.sh

.SECONDEXPANSION:
$(BUILD)/unit/%/tb: dv/unit/%/files.f $$(shell grep -v '^+' dv/unit/$$*/files.f) dv/unit/tb_util.h $(WAIVERS)
	@mkdir -p $(@D)
	verilator $(VERILATOR_TEST_FLAGS) --Mdir $(@D) --top-module $*_tb -o tb $(WAIVERS) -f $<

unit-%: $(BUILD)/unit/%/tb
	$< $(TEST_RUN_FLAGS)

# The union-find bench takes the whole RTL list and is built once per D_MAX.
UF_SOURCES = dv/unit/uf/files.f $(filter-out -f,$(shell cat dv/unit/uf/files.f)) \
	$(shell grep -v '^+' rtl/mq_mem.f) rtl/mq_defs.vh dv/unit/tb_util.h $(WAIVERS)

$(BUILD)/unit/uf_d%/tb: $$(UF_SOURCES)
	@mkdir -p $(@D)
	verilator $(VERILATOR_TEST_FLAGS) --Mdir $(@D) --top-module uf_tb -GD_MAX=$* -o tb $(WAIVERS) \
		-f dv/unit/uf/files.f

.PRECIOUS: $(BUILD)/unit/uf_d%/tb

unit-uf-d%: $(BUILD)/unit/uf_d%/tb
	$< $(TEST_RUN_FLAGS)

# Mutation runs of dv/mutants/mutants.tsv, each on its own copy of rtl/
mutants:
	@BUILD=$(BUILD) dv/mutants/run.sh

# Proofs of dv/formal/*.sby, each with its cover task
formal:
	@BUILD=$(BUILD) dv/formal/run.sh

# Line and branch coverage of rtl/ over dv/tests.list, built apart from the test builds
coverage:
	@dv/coverage/run.sh $(BUILD)/coverage

# Elaboration
elab:
	@$(call each_build,elab)

elab-%:
	@$(call require_top,$*)
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/$*.log \
		-p "read_slang -f $(LIST_$*) --top $(TOP_$*) $(DEFINES_$*); hierarchy -check -top $(TOP_$*); script syn/elab.ys" || \
		{ grep -i ': error' $(BUILD)/elab/$*.log; echo "elab $*: FAILED, log in $(BUILD)/elab/$*.log"; exit 1; }
	@echo "elab $*: no latch, combinational loop, undriven or multiply driven net"

# SRAM bits of the RAM wrappers, and the macros that syn/mq_ram_*_macro.v maps each one to. The
# macro cells are the ones those files instantiate, read as black boxes from the platform's liberty.
MACRO_SOURCES := syn/mq_ram_1r1w_macro.v syn/mq_ram_sp_macro.v
MACRO_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_CELLS = $(sort $(shell grep -Eho '^ *fake[a-z0-9_]+' $(MACRO_SOURCES)))

sram:
	@$(call each_build,sram)

sram-%:
	@$(call require_top,$*)
	@test -n "$(MACRO_CELLS)" || { echo "sram $*: no macro cell found in $(MACRO_SOURCES)"; exit 1; }
	@for cell in $(MACRO_CELLS); do test -f $(MACRO_LIB_DIR)/$$cell.lib || \
		{ echo "sram $*: $(MACRO_LIB_DIR)/$$cell.lib does not exist (set FLOW_HOME or MACRO_LIB_DIR)"; exit 1; }; done
	@mkdir -p $(BUILD)/sram
	@yosys -q -l $(BUILD)/sram/$*.log \
		-p "read_slang -f $(LIST_$*) --top $(TOP_$*) --keep-hierarchy $(DEFINES_$*); hierarchy -check -top $(TOP_$*); write_json $(BUILD)/sram/$*.json" || \
		{ grep -i ': error' $(BUILD)/sram/$*.log; echo "sram $*: FAILED, log in $(BUILD)/sram/$*.log"; exit 1; }
	@yosys -q -l $(BUILD)/sram/$*_macros.log \
		-p "read_liberty -lib $(addprefix $(MACRO_LIB_DIR)/,$(addsuffix .lib,$(MACRO_CELLS))); read_slang -f $(LIST_$*) --top $(TOP_$*) $(DEFINES_$*) -DMQ_MACROS $(MACRO_SOURCES); hierarchy -check -top $(TOP_$*); flatten; write_json $(BUILD)/sram/$*_mapped.json; opt_clean -purge; write_json $(BUILD)/sram/$*_kept.json" || \
		{ grep -i ': error' $(BUILD)/sram/$*_macros.log; echo "sram $*: FAILED, log in $(BUILD)/sram/$*_macros.log"; exit 1; }
	@python3 syn/sram_report.py $(BUILD)/sram/$*.json $(BUILD)/sram/$*_mapped.json $(BUILD)/sram/$*_kept.json $(TOP_$*)

# OpenROAD flow of one build in its own folder: $(1) the build, $(2) the flow target. The flow
# runs with -j1, because its synthesis rule names two targets and a parallel make runs Yosys
# twice at once into the same files. Its tools take their own threads.
define run_flow
@$(call require_top,$(1))
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
@mkdir -p $(FLOW_DIR_$(1))
$(MAKE) -j1 -C $(FLOW_DIR_$(1)) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(FLOW_CONFIG_$(1)) $(FLOW_ARGS) $(2)
endef

# Synthesis of both builds, then standard cells per unit with the hierarchy kept. The
# unit table goes to units.log in the build's flow folder, and syn/synth_report.py
# prints the builds side by side.
synth: synth-mem synth-lsx
	@python3 syn/synth_report.py mem=$(FLOW_DIR_mem) lsx=$(FLOW_DIR_lsx)

synth-%:
	$(call run_flow,$*,synth)
	$(call run_flow,$*,run-yosys RUN_YOSYS_ARGS="-q -c $(CURDIR)/syn/units.tcl") > $(FLOW_DIR_$*)/units.log || \
		{ cat $(FLOW_DIR_$*)/units.log; echo "synth $*: the unit table failed, log in $(FLOW_DIR_$*)/units.log"; exit 1; }
	@python3 syn/synth_report.py $*=$(FLOW_DIR_$*)

# Standard cells of one unit of the mem build at D_MAX = 17 by instance, with every module kept
# and the mapping of make synth (syn/area.tcl). AREA_TOP names the unit's module, and AREA_FLAT=1
# flattens it as make synth does.
AREA_TOP ?= mq_growth
AREA_FLAT ?= 0
AREA_DIR = $(BUILD)/flow_area
AREA_RESULTS = $(AREA_DIR)/results/asap7/$(AREA_TOP)/base

area:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(AREA_DIR)
	$(MAKE) -C $(AREA_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		DESIGN_NAME=$(AREA_TOP) results/asap7/$(AREA_TOP)/base/1_1_yosys_canonicalize.rtlil
	$(MAKE) -C $(AREA_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		DESIGN_NAME=$(AREA_TOP) AREA_FLAT=$(AREA_FLAT) run-yosys RUN_YOSYS_ARGS="-q -c $(CURDIR)/syn/area.tcl" > $(AREA_DIR)/area.log || \
		{ cat $(AREA_DIR)/area.log; echo "area: the mapping failed, log in $(AREA_DIR)/area.log"; exit 1; }
	@python3 syn/area_report.py $(AREA_RESULTS)/area.json $(AREA_TOP) | tee $(AREA_DIR)/area.txt

# Standard cells of one instance of mq_decoder (UNIT=csr, for example), mapped as syn/units.tcl maps
# them but without the flow's full synthesis. SYNTH_BUILD picks the build, and UNIT_FLAT=0 keeps the
# unit's own instances apart for a breakdown.
UNIT ?=
SYNTH_BUILD ?= mem
UNIT_FLAT ?= 1

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT to an instance name of mq_decoder"; exit 1; }
	$(call run_flow,$(SYNTH_BUILD),do-yosys-canonicalize) > $(FLOW_DIR_$(SYNTH_BUILD))/unit_read.log 2>&1 || \
		{ tail -n 20 $(FLOW_DIR_$(SYNTH_BUILD))/unit_read.log; echo "synth-unit: FAILED to read the design"; exit 1; }
	$(call run_flow,$(SYNTH_BUILD),run-yosys RUN_YOSYS_ARGS="-q -c $(CURDIR)/syn/unit.tcl" MQ_UNIT=$(UNIT) MQ_UNIT_FLAT=$(UNIT_FLAT))

# Setup timing of each build's full-size synthesis result before placement, at the WC corner
# (syn/timing.tcl). The netlist has no buffers on its macro pins and reset yet, so the resizer's
# pre-placement buffering runs first. It splits nets by gain and resizes nothing, so logic depth
# stays as synthesized, but wires are not counted, which makes the slack optimistic. The report
# lists every end within a tenth of the period with its units and logic depth. It needs make
# synth first and fails on negative slack.
SYNTH_RESULT = $(FLOW_DIR_$(1))/results/asap7/$(TOP_$(1))/base

timing:
	@$(call each_build,timing)

timing-%:
	@test -f $(call SYNTH_RESULT,$*)/1_synth.odb || \
		{ echo "timing $*: no synthesis result in $(call SYNTH_RESULT,$*), run make synth-$* first"; exit 1; }
	@$(call run_flow,$*,run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_timing) > $(FLOW_DIR_$*)/timing.log 2>&1 || \
		{ tail -n 20 $(FLOW_DIR_$*)/timing.log; echo "timing $*: FAILED, log in $(FLOW_DIR_$*)/timing.log"; exit 1; }
	@report=$(FLOW_DIR_$*)/reports/asap7/$(TOP_$*)/base/1_timing.rpt; \
	summary=$$(grep -E '^corner WC setup worst slack' $$report) || \
		{ echo "timing $*: FAILED, no summary line in $$report"; exit 1; }; \
	echo "timing $*: $$summary"; \
	slack=$$(echo "$$summary" | awk '{ print $$6 }'); \
	echo "$$slack" | grep -Eq '^[0-9]+(\.[0-9]+)?$$' || \
		{ sed -n '/^Startpoint/,/slack/p' $$report; echo "timing $*: FAILED, worst path above, report in $$report"; exit 1; }

# Floorplan with timing before placement, mem build at full size
floorplan:
	$(call run_flow,mem,floorplan)

# Layout of both builds at reduced size (syn/config_pnr*.mk), each in its own folder, then
# syn/pnr_report.py reads the flow's reports and fails on a missing figure or a violation.
FLOW_DIR_pnr_mem = $(BUILD)/pnr_mem
FLOW_DIR_pnr_lsx = $(BUILD)/pnr_lsx
FLOW_CONFIG_pnr_mem := syn/config_pnr.mk
FLOW_CONFIG_pnr_lsx := syn/config_pnr_lsx.mk
TOP_pnr_mem := $(TOP_mem)
TOP_pnr_lsx := $(TOP_lsx)
LIST_pnr_mem := $(LIST_mem)
LIST_pnr_lsx := $(LIST_lsx)

pnr: pnr-mem pnr-lsx

pnr-%:
	$(call run_flow,pnr_$*,finish)
	$(call run_flow,pnr_$*,run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners)
	@python3 syn/pnr_report.py $(FLOW_DIR_pnr_$*)

# Gate-level check of the full-size mem netlist (not in CI, needs make synth-mem). Icarus Verilog
# takes it out of reset from X with the platform's cell models, then one top-level test runs in
# the Verilator harness. Verilator ignores specify blocks, which drive the clock and data of the
# platform's flip-flop models, so that build takes the flip-flops of dv/gate/mq_flop_models.v.
GATE_NETLIST ?= $(call SYNTH_RESULT,mem)/1_2_yosys.v
GATE_TEST ?= top_random_d3_x_cc
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)
GATE_BUILD_JOBS ?= 0
GATE_VERILATOR_FLAGS ?= --output-split-cfuncs 1000
GATE_MODELS := dv/gate/mq_fakeram_model.v dv/gate/mq_fakeregfile_model.v dv/gate/mq_macro_shells.v
GATE_VERILATOR_MODELS := dv/gate/mq_flop_models.v dv/gate/mq_gate_dpi.sv

gate: gate-reset gate-test

gate-reset:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth-mem first"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gate: no cell models in $(CELL_MODEL_DIR) (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -o $(BUILD)/gate/reset.vvp -s mq_gate_reset_tb $(CELL_MODELS) $(GATE_MODELS) $(GATE_NETLIST) \
		dv/gate/mq_gate_reset_tb.v > $(BUILD)/gate/reset_build.log 2>&1 || \
		{ grep -v '^.*: sorry: ifnone' $(BUILD)/gate/reset_build.log | tail -n 20; echo "FAIL gate_reset: build failed"; exit 1; }
	@vvp -n $(BUILD)/gate/reset.vvp > $(BUILD)/gate/reset.log 2>&1; tail -n 3 $(BUILD)/gate/reset.log
	@grep -q '^PASS gate_reset$$' $(BUILD)/gate/reset.log

gate-test:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth-mem first"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gate: no cell models in $(CELL_MODEL_DIR) (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@printf '%s\n' $(filter-out $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_SEQ_*.v),$(CELL_MODELS)) \
		$(addprefix $(CURDIR)/,$(GATE_MODELS) $(GATE_VERILATOR_MODELS)) $(abspath $(GATE_NETLIST)) > $(BUILD)/gate/netlist.new
	@cmp -s $(BUILD)/gate/netlist.new $(BUILD)/gate/netlist.f || mv $(BUILD)/gate/netlist.new $(BUILD)/gate/netlist.f
	@stale=0; for source in $(GATE_NETLIST) $(GATE_MODELS) $(GATE_VERILATOR_MODELS) $(BUILD)/gate/netlist.f; do \
		[ $$source -nt $(BUILD)/gate/obj_mem/mq_tb ] && stale=1; done; \
	[ $$stale -eq 0 ] || dv/harness/build.sh $(TOP_mem) $(BUILD)/gate/obj_mem $(BUILD)/gate/netlist.f \
		--build-jobs $(GATE_BUILD_JOBS) $(GATE_VERILATOR_FLAGS) > $(BUILD)/gate/obj_mem.log 2>&1 || \
		{ tail -n 20 $(BUILD)/gate/obj_mem.log; echo "FAIL $(GATE_TEST): gate-level build failed"; exit 1; }
	@command=$$(awk '$$1 == "$(GATE_TEST)" { $$1 = ""; $$2 = ""; print }' dv/tests.list); \
	test -n "$$command" || { echo "gate: $(GATE_TEST) is not in dv/tests.list"; exit 1; }; \
	case $$command in *run_top.sh\ mem\ *) ;; *) echo "gate: $(GATE_TEST) is no test of the mem build"; exit 1 ;; esac; \
	FILE_LIST=$(BUILD)/gate/netlist.f MQ_HARNESS_DIR=$(BUILD)/gate \
		bash -c "$$command" 2>&1 | tee $(BUILD)/gate/$(GATE_TEST).log; \
	grep -q '^PASS $(GATE_TEST)$$' $(BUILD)/gate/$(GATE_TEST).log

clean:
	rm -rf $(BUILD)

# The customer's performance run at d = 17 (not in CI): one round every 533 cycles, circuit noise at
# p = 0.1 %, noise weights, 10,000 rounds. PERF_ARGS="--total-rounds 500" gives a short run.
PERF_ARGS ?=

perf:
	@mkdir -p $(BUILD)/perf
	@{ dv/harness/run_top.sh mem --name perf_d17 --test perf --seed 7 --d 17 --basis 0 --noise circuit \
		--p 0.001 --weights noise --period 533 --total-rounds 10000 --stall-limit 20000000 \
		--watchdog 0xFFFFFF $(PERF_ARGS) 2>&1; echo $$? > $(BUILD)/perf/status; } | tee $(BUILD)/perf/perf_d17.log
	@exit $$(cat $(BUILD)/perf/status)

# Logical error per round with 4-bit and real weights on the reference model (not in CI). The
# run is sized for about 30,000 CPU seconds, some two hours on its default of four threads
# (ACCURACY_ARGS="--threads 8" takes eight cores). ACCURACY_ARGS="--scale 0.1" gives a quick run.
accuracy:
	@mkdir -p $(BUILD)/accuracy
	g++ -std=c++17 -O2 -Wall -Wextra -Werror -pthread -o $(BUILD)/accuracy/accuracy \
		dv/model/tests/accuracy.cpp dv/model/*.cpp dv/sampler/*.cpp
	$(BUILD)/accuracy/accuracy $(ACCURACY_ARGS)
