# Commands of the simulator (poppy) and of synthesis (gatesyn).

TEAM_TOOLS := poppy gatesyn laypnr

# SIMULATOR
# Templates for scripts/run_tests.py, which fills in {files}, {top}, {dir} (the build folder),
# {seed}, {plusargs} and {module}, and runs each with bash. A build compiles into a cache in its
# folder and stops at time 0, and every run of that build takes the compiled image from there.
# The stop at time 0 exits 1, as a refused compile does, so the image in the cache is the verdict.
# The cache keys on which options are given but not on their values, so the runs pass -timeout as
# well, with a limit far beyond any testbench watchdog.
SIM_BUILD_CMD := rm -rf {dir}/cache && poppy sim -f {files} --top {top} --cache {dir}/cache \
  -timeout 0; ls {dir}/cache/*.image
SIM_RUN_CMD := poppy sim -f {files} --top {top} --cache {dir}/cache -timeout 1000000000000000 \
  --seed {seed} +seed={seed} {plusargs}

# Random start: every instance of {module} runs in two states from values drawn with the seed.
# Such a run compiles on its own and is never cached, so its build step only elaborates.
SIM_RANDOM_START := --two-state=random:{seed} --two-state-module {module}
SIM_RANDOM_BUILD_CMD := poppy elab -f {files} --top {top} $(SIM_RANDOM_START)
SIM_RANDOM_RUN_CMD := poppy sim -f {files} --top {top} --seed {seed} +seed={seed} {plusargs} \
  $(SIM_RANDOM_START)
export SIM_BUILD_CMD SIM_RUN_CMD SIM_RANDOM_BUILD_CMD SIM_RANDOM_RUN_CMD

# Options of a netlist's build and run: the cell models' specify blocks off (no delays and no
# timing checks), and at most SIM_NETLIST_THREADS threads.
SIM_NETLIST_THREADS ?= 2
SIM_NETLIST_OPTIONS = -nospecify --threads $(SIM_NETLIST_THREADS) \
  --build-threads $(SIM_NETLIST_THREADS)

# SYNTHESIS
# Lint of one build: $(call SYNTH_LINT,top,file list). It refuses latches, combinational loops
# and undriven or multiply driven nets.
SYNTH_LINT = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# The same with the RAMs on ASAP7 macros: $(call SYNTH_LINT_MACROS,top,file list,macro models).
# The models are trusted and stand in for the macros.
SYNTH_LINT_MACROS = gatesyn lint --top $(1) --rules chip --no-latches -D ERO_ASAP7_MACROS \
  --ours $(3) -f $(2)

# Full synthesis of one top: $(call SYNTH_RUN,top,sources,parameters,kept modules,folder). The
# script takes its settings from the environment and leaves its reports and log in the folder.
SYNTH_THREADS ?= 2
SYNTH_RUN = SYNTH_TOP='$(1)' SYNTH_SOURCES='$(2)' SYNTH_PARAMS='$(3)' SYNTH_KEEP='$(4)' \
  SYNTH_OUT='$(5)' SYNTH_LIBRARY_DIR='$(SYNTH_LIBRARY_DIR)' SYNTH_DEFINES='$(SYNTH_DEFINES)' \
  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_SDC='$(SYNTH_SDC)' SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_STAGES='$(SYNTH_STAGES)' \
  gatesyn --run-record $(5)/run.json tools/synth.tcl > $(5)/synth.log 2>&1

# The timing summary of such a folder: $(call SYNTH_SUMMARY,folder). It fails on a missing or
# unreadable report, and on negative slack.
SYNTH_SUMMARY = $(PYTHON) tools/synth_summary.py $(1)

# LAYOUT
# The stock flow of OpenROAD-flow-scripts on laypnr, from a netlist of synthesis:
# $(call PNR_RUN,unit,netlist,folder,cores). The flow's log is left in the folder.
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(2)) \
  WORK_HOME=$(abspath $(3)) NUM_CORES=$(4) OPENROAD_EXE=$$(command -v laypnr) \
  > $(3)/flow.log 2>&1
