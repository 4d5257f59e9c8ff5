# Build, lint and test targets. Commands of the simulator and of synthesis are in tools/flow.mk.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

include tools/flow.mk
include syn/asap7.mk
include dv/tests.mk
-include dv/murphi/murphi.mk
include formal/formal.mk

OPEN_TOOLS := verilator slang verible-verilog-format $(PYTHON) make
REGS_CC ?= gcc
REGS_TABLE = $(BUILD)/regs_table.txt

# SHIPPED BUILDS
# Each entry is top:file list. A build is checked once its top file is in its list, and the unit
# tops are checked alone against the whole design's list.
SHIPPED_BUILDS := ero_top:rtl/ero_top.f
UNIT_TOPS := ero_ram_sp ero_ram_1r1w ero_fifo ero_fifo_ram ero_rr_pick ero_crc ero_tx_sched ero_tx_build

build_top = $(firstword $(subst :, ,$(1)))
build_list = $(lastword $(subst :, ,$(1)))
is_listed = $(shell grep -qsx 'rtl/$(call build_top,$(1)).sv' $(call build_list,$(1)) && echo yes)
CHECKED_BUILDS := $(foreach b,$(SHIPPED_BUILDS),$(if $(call is_listed,$(b)),$(b)))
CHECKED_BUILDS += $(foreach t,$(UNIT_TOPS),$(t):rtl/ero_top.f)
WAITING_BUILDS := $(filter-out $(CHECKED_BUILDS),$(SHIPPED_BUILDS))

VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall rtl/lint.vlt
SLANG_FLAGS := -q -Wextra -Werror

# Every build is checked twice: with behavioral RAMs, and with the RAMs tiled from the ASAP7
# macros, whose simulation models stand in for them.
MACRO_MODELS := dv/macros/asap7_macros.sv
VERIBLE_FORMAT := verible-verilog-format --flagfile=.verible-format

# Units whose mutants run in make mutants; a unit joins once its own tests pass.
MUTANT_UNITS := crc rx_ingress rx_parse rx_buf place tx_sched tx_build tx_intake ctl
MUTANT_TABLE := dv/mutants.tsv
# Surviving rows proved equivalent by eqy, each with its setup in formal/eqy/ROW/
MUTANT_PROOFS := M013 M030

.PHONY: all lint test elab model mutants mutants-proofs coverage formal synth synth-unit pnr format \
  check-tools clean

all: lint test elab

check-tools:
	@missing=0; for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; missing=1; }; \
	done; exit $$missing

# LINT
# Each build is a target of its own, so that make -j lints them side by side.
LINT_BUILDS := $(foreach b,$(CHECKED_BUILDS),lint-$(call build_top,$(b)))
.PHONY: $(LINT_BUILDS)

lint: $(LINT_BUILDS)
	@$(foreach b,$(WAITING_BUILDS),echo "lint: $(b) skipped until its top is in its file list";)
	@echo "lint: $(words $(CHECKED_BUILDS)) builds clean"

$(LINT_BUILDS): lint-%: check-tools
	@list=$(call build_list,$(filter $*:%,$(CHECKED_BUILDS))); failed=0; \
	echo "lint $* ($$list)"; \
	verilator $(VERILATOR_LINT_FLAGS) --top-module $* -f $$list || failed=1; \
	slang $(SLANG_FLAGS) --top $* -f $$list || failed=1; \
	echo "lint $* ($$list, ASAP7 macros)"; \
	verilator $(VERILATOR_LINT_FLAGS) +define+ERO_ASAP7_MACROS $(MACRO_MODELS) \
	  --top-module $* -f $$list || failed=1; \
	slang $(SLANG_FLAGS) -DERO_ASAP7_MACROS $(MACRO_MODELS) --top $* -f $$list || failed=1; \
	if [ $$failed -ne 0 ]; then echo "lint $*: FAILED"; fi; exit $$failed

# TEST
# An entry may name the register table as @REGS_TABLE@ in its plusargs. TEST_ONLY (test names)
# and TEST_SEEDS (such as 1-24) narrow a run, for example to measure a figure over more seeds.
test: check-tools $(REGS_TABLE)
	$(PYTHON) scripts/run_tests.py --out $(BUILD)/test --known dv/known_issues.txt \
	  --jobs $(JOBS) $(if $(TEST_ONLY),--only $(TEST_ONLY)) $(if $(TEST_SEEDS),--seeds $(TEST_SEEDS)) \
	  $(subst @REGS_TABLE@,$(abspath $(REGS_TABLE)),$(TESTS))

# REGISTER TABLE
# The register header compiled into a table of names, addresses, fields and reset values, which
# the reg_header test checks against the design. A header that does not compile leaves no table,
# and that test fails.
$(REGS_TABLE): dv/sw/regs_table.c $(wildcard sw/ero_regs.h) | $(BUILD)
	rm -f $@
	$(REGS_CC) -std=c99 -O1 -Wall -Wextra -pedantic -Werror -Isw -o $(BUILD)/regs_table \
	  dv/sw/regs_table.c && $(BUILD)/regs_table > $@.part && mv $@.part $@ \
	  || echo "register table not made: the reg_header test will fail"

# ELABORATION
# Synthesis reads each build and refuses latches, loops and undriven or multiply driven nets.
elab: check-tools
	@$(foreach b,$(WAITING_BUILDS),echo "elab: $(b) skipped until its top is in its file list";)
	@failed=0; for build in $(CHECKED_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "elab $$top ($$list)"; \
	  $(call SYNTH_LINT,$$top,$$list) > $(BUILD)/elab_$$top.log 2>&1 || \
	    { cat $(BUILD)/elab_$$top.log; failed=1; }; \
	  echo "elab $$top ($$list, ASAP7 macros)"; \
	  $(call SYNTH_LINT_MACROS,$$top,$$list,$(MACRO_MODELS)) > $(BUILD)/elab_$${top}_asap7.log 2>&1 || \
	    { cat $(BUILD)/elab_$${top}_asap7.log; failed=1; }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: $(words $(CHECKED_BUILDS)) builds clean"

elab lint test: | $(BUILD)
$(BUILD):
	mkdir -p $(BUILD)

# MURPHI MODELS
# dv/murphi/murphi.mk defines the model target when the models exist.
ifeq ($(wildcard dv/murphi/murphi.mk),)
model:
	@echo "model: dv/murphi/murphi.mk not found"; exit 1
endif

# MUTANTS
mutants: check-tools
	@$(if $(MUTANT_UNITS),$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) run \
	  --out $(BUILD)/mutants --jobs $(JOBS) --tests "$(TESTS)" $(MUTANT_UNITS), \
	  echo "mutants: no unit is listed in MUTANT_UNITS yet")

# Each proof compares rtl/ (gold) with a copy that has the row planted (gate). Only eqy's PASS
# passes, so a failed, undecided or timed-out proof fails the target.
mutants-proofs: check-tools
	@failed=0; for row in $(MUTANT_PROOFS); do \
	  dir=$(BUILD)/eqy/$$row; rm -rf $$dir; mkdir -p $$dir; \
	  $(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) plant $$row --out $$dir/gate || exit 1; \
	  ln -s $(abspath rtl) $$dir/gold; ln -s $(abspath formal/eqy/$$row) $$dir/harness; \
	  (cd $$dir && timeout 1800 eqy -f -j $(JOBS) harness/$$row.eqy) > $$dir/eqy.log 2>&1 || true; \
	  if grep -q "DONE (PASS, rc=0)" $$dir/eqy.log; then echo "mutants-proofs: $$row PASS"; \
	  else echo "mutants-proofs: $$row FAILED, see $$dir/eqy.log"; failed=1; fi; \
	done; exit $$failed

# SYNTHESIS
# make synth builds the whole engine and make synth-unit UNIT=name one unit, both at full size at
# the slow corner, with the RAMs on the ASAP7 macros. Modules are found in $(SYNTH_RTL) by their
# names, and SYNTH_RTL may name a copy of rtl/ taken while the design changes.
SYNTH_RTL ?= rtl
SYNTH_DIR := $(BUILD)/synth
SYNTH_LIBRARY_DIR := $(SYNTH_RTL)
SYNTH_DEFINES := ERO_ASAP7_MACROS
SYNTH_LIBS := $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
SYNTH_LEFS := $(ASAP7_LEFS)
SYNTH_DONT_USE := $(ASAP7_DONT_USE)
SYNTH_SDC := syn/ero_synth.sdc
SYNTH_PACKAGES := $(SYNTH_RTL)/ero_pkg.sv \
  $(filter-out $(SYNTH_RTL)/ero_pkg.sv,$(wildcard $(SYNTH_RTL)/*_pkg.sv))
# The units that the top instantiates keep their borders, so each gets its own figures.
TOP_UNITS = $(shell sed -nE 's/^  (ero_[a-z0-9_]+) .*/\1/p' $(SYNTH_RTL)/ero_top.sv | sort -u)

# Parameters of units built alone, where their defaults are not those of the engine
SYNTH_PARAMS_ero_rr_pick := N=1024
SYNTH_PARAMS_ero_fifo := WIDTH=512 DEPTH=4

synth: check-tools
	@mkdir -p $(SYNTH_DIR)/ero_top
	@echo "synthesis of ero_top ($(SYNTH_RTL)) into $(SYNTH_DIR)/ero_top"
	@$(call SYNTH_RUN,ero_top,$(SYNTH_PACKAGES) $(SYNTH_RTL)/ero_top.sv,,$(TOP_UNITS),$(SYNTH_DIR)/ero_top) \
	  || { tail -n 30 $(SYNTH_DIR)/ero_top/synth.log; exit 1; }
	@$(call SYNTH_SUMMARY,$(SYNTH_DIR)/ero_top)

synth-unit: UNIT_DIR = $(SYNTH_DIR)/$(UNIT)
synth-unit: check-tools
	@test -n "$(UNIT)" -a -f $(SYNTH_RTL)/$(UNIT).sv || \
	  { echo "synth-unit: give UNIT=name of $(SYNTH_RTL)/name.sv"; exit 1; }
	@mkdir -p $(UNIT_DIR)
	@echo "synthesis of $(UNIT) ($(SYNTH_RTL)) into $(UNIT_DIR)"
	@$(call SYNTH_RUN,$(UNIT),$(SYNTH_PACKAGES) $(SYNTH_RTL)/$(UNIT).sv,$(SYNTH_PARAMS_$(UNIT)),,$(UNIT_DIR)) \
	  || { tail -n 30 $(UNIT_DIR)/synth.log; exit 1; }
	@$(call SYNTH_SUMMARY,$(UNIT_DIR))

# LAYOUT
# make pnr synthesizes each unit of the top alone at full size, as make synth-unit does, and lays it
# out with the stock flow from syn/config.mk and the constraints of make synth. A unit passes with
# every net routed, no DRC violation of the router, no electrical violation and no negative setup
# or hold slack at either corner (scripts/pnr_summary.py). PNR_JOBS units run at once, sharing the
# cores, and PNR_UNITS may name some of them.
PNR_UNITS ?= $(TOP_UNITS)
PNR_DIR := $(BUILD)/pnr
PNR_JOBS ?= 2
PNR_CORES = $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_TARGETS = $(addprefix pnr-,$(PNR_UNITS))
.PHONY: $(PNR_TARGETS)

pnr: check-tools
	@failed=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_TARGETS) || failed=1; \
	for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; cat $(PNR_DIR)/$$unit/summary.txt 2> /dev/null || echo "no layout summary"; \
	done; \
	if [ $$failed -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi; \
	echo "pnr: $(words $(PNR_UNITS)) units met"

$(PNR_TARGETS): pnr-%: check-tools
	@$(MAKE) --no-print-directory synth-unit UNIT=$*
	@rm -rf $(PNR_DIR)/$*; mkdir -p $(PNR_DIR)/$*/lef
	@for macro in $(ASAP7_REGFILES); do \
	  awk -f syn/regfile_lef.awk $(ASAP7_LEF_DIR)/$$macro.lef > $(PNR_DIR)/$*/lef/$$macro.lef; \
	done
	@echo "layout of $* into $(PNR_DIR)/$*"
	@$(call PNR_RUN,$*,$(SYNTH_DIR)/$*/$*.v,$(PNR_DIR)/$*,$(PNR_CORES)) \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "layout of $*: the flow failed"; exit 1; }
	@$(PYTHON) scripts/pnr_summary.py $(PNR_DIR)/$* $*
	@$(MAKE) --no-print-directory pnr-eq-$*

# EQUIVALENCE
# make pnr-eq-UNIT proves the unit's routed netlist equal to its RTL, read with the RAMs on the
# ASAP7 macros, which are compared at their pins. The synthesis of make pnr also writes its inner
# stages, which guide the equivalence checker and do not change the netlist. Anything but a proof
# fails, and the verdict is left in one line of BUILD/pnr/UNIT/equivalence.txt.
include tools/equiv.mk
PNR_EQ_TARGETS = $(addprefix pnr-eq-,$(PNR_UNITS))
.PHONY: $(PNR_EQ_TARGETS)

$(PNR_TARGETS): export SYNTH_STAGES = $(SYNTH_DIR)/$*/stages

$(PNR_EQ_TARGETS): pnr-eq-%: check-tools
	@echo "equivalence of $* ($(PNR_DIR)/$*)"
	@$(call EQUIV_RUN,$*,$(PNR_DIR)/$*,$(SYNTH_DIR)/$*/stages,$(SYNTH_PARAMS_$*))

# NETLIST SIMULATION
# make pnr-gls synthesizes the whole engine at full size (make synth) and runs the loopback test on
# its netlist in the simulator, from X, with the scoreboard and every testbench check on. The cells
# are the platform's models without timing and the RAMs are the macro models. tb_top fails the run
# if a control output is unknown as reset ends or a cycle later. Before the run, lint checks the
# testbench's instance against the netlist's ports, and every clock pin must be on i_clk, because a
# buffered clock could race its data in a run without delays. GLS_SYNTH=no takes the netlist of the
# last make synth. pnr-gls is added to PNR_TARGETS below the pnr-% rule, which is for units only.
GLS_DIR = $(BUILD)/gls
GLS_NETLIST = $(SYNTH_DIR)/ero_top/ero_top.v
GLS_SYNTH ?= yes
GLS_CELL_MODELS := $(addprefix $(ASAP7_DIR)/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GLS_TEST = gls_tx_loop:tb_top:$(GLS_DIR)/tb_top_netlist.f:1:+test=tx_loop
PNR_TARGETS += pnr-gls
.PHONY: pnr-gls

pnr-gls: check-tools
	@failed=0; \
	if [ "$(GLS_SYNTH)" = yes ]; then \
	  rm -f $(GLS_NETLIST); $(MAKE) --no-print-directory synth || failed=1; \
	fi; \
	test -s $(GLS_NETLIST) || { echo "pnr-gls: no netlist $(GLS_NETLIST)"; exit 1; }; \
	for model in $(GLS_CELL_MODELS); do \
	  test -f $$model || { echo "pnr-gls: no cell model $$model"; exit 1; }; \
	done; \
	stray=$$(grep -oE '\.(CLK|clk|rclk|wclk)\([^)]*\)' $(GLS_NETLIST) | \
	  { grep -v '(i_clk)' || true; }); \
	test -z "$$stray" || \
	  { echo "pnr-gls: clock pins off i_clk: $$(echo $$stray | head -c 200)"; exit 1; }; \
	mkdir -p $(GLS_DIR); \
	$(PYTHON) scripts/netlist_ports.py $(GLS_NETLIST) ero_top $(GLS_DIR)/ero_top_ports.v; \
	verilator --lint-only --timing --top-module tb_top -f dv/tb/tb_top_netlist.f \
	  $(GLS_DIR)/ero_top_ports.v || { echo "pnr-gls: tb_top does not fit the netlist"; exit 1; }; \
	printf '%s\n' "-f dv/tb/tb_top_netlist.f" "$(SIM_NETLIST_OPTIONS)" $(GLS_CELL_MODELS) \
	  $(abspath $(GLS_NETLIST)) > $(GLS_DIR)/tb_top_netlist.f; \
	$(PYTHON) scripts/run_tests.py --out $(GLS_DIR)/test --simulators sim --jobs 1 \
	  "$(GLS_TEST)" || failed=1; \
	if [ $$failed -ne 0 ]; then echo "pnr-gls: FAILED"; exit 1; fi; \
	echo "pnr-gls: the netlist passed tx_loop and left reset with every control output known"

# NOT SET UP YET
coverage:
	@echo "$@: not set up yet"; exit 1

# CAPTURE CHECK
# A loopback run dumps each connection's rx stimulus and tx segments, and tshark's NVMe/TCP
# dissector decodes them from pcap files with both digest checks on. PCAP_PYTHON must have scapy.
PCAP_PYTHON ?= $(PYTHON)
PCAP_DIR = $(BUILD)/pcap
PCAP_TEST = pcap:tb_top:dv/tb/tb_top_small.f:1:+test=tx_loop,+dump=$(PCAP_DIR)/dump

.PHONY: pcap
pcap: check-tools
	rm -rf $(PCAP_DIR)
	mkdir -p $(PCAP_DIR)/dump
	$(PYTHON) scripts/run_tests.py --out $(PCAP_DIR)/test --simulators sim "$(PCAP_TEST)"
	$(PCAP_PYTHON) scripts/pcap_check.py $(PCAP_DIR)/dump

# FORMAT
format:
	$(VERIBLE_FORMAT) --inplace $(wildcard rtl/*.sv) $(shell find dv -name '*.sv' -o -name '*.svh')

clean:
	rm -rf $(BUILD)
