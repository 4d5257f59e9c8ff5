# Commands of the equivalence checker (eqcheck), against a reference of synthesis (gatesyn ref).

TEAM_TOOLS += eqcheck

# Units whose proof takes an x of the reference as a don't-care (golden_x: dont_care), each with
# its reason. A unit joins only where its findings name values that the RTL leaves open and the
# proof fails without. None does: ero_ctl has three such findings, from the read past the end of
# three sources in ero_ctl_log, and is proved with them held free.
EQUIV_DONT_CARE :=

# The proof of one unit's routed netlist: $(call EQUIV_RUN,unit,layout folder,stages folder,
# parameters). It reads the RTL as synthesis does, writes the verdict to equivalence.txt in the
# layout folder, and leaves the reference, the job and the checker's log in equivalence/ there.
EQUIV_THREADS ?= 3
EQUIV_BUDGET_S ?= 7200
EQUIV_MEMORY_GB ?= 12
EQUIV_RUN = $(PYTHON) tools/equiv_check.py --unit $(1) --layout $(2) --stages $(3) \
  --library-dir $(SYNTH_LIBRARY_DIR) $(addprefix --define ,$(SYNTH_DEFINES)) \
  $(addprefix --parameter ,$(4)) $(addprefix --cell-lib ,$(ASAP7_SLOW_LIBS)) \
  $(addprefix --macro-lib ,$(ASAP7_MACRO_LIBS)) \
  $(if $(filter $(1),$(EQUIV_DONT_CARE)),--dont-care) --threads $(EQUIV_THREADS) \
  --budget-s $(EQUIV_BUDGET_S) --memory-gb $(EQUIV_MEMORY_GB) \
  $(SYNTH_PACKAGES) $(SYNTH_RTL)/$(1).sv
