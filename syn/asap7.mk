FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR := $(ASAP7_DIR)/lef

# The macros that the RAM wrappers tile
ASAP7_MACROS := fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
  fakeram7_128x64 fakeram7_2048x39 fakeram7_64x256 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LEF_DIR)/$(macro).lef)
ASAP7_REGFILES := $(filter fakeregfile_%,$(ASAP7_MACROS))

# Slow corner (SS, 0.63 V, 100 C) for setup, fast corner (FF, 0.77 V, 25 C) for hold. The
# macros have one corner only.
ASAP7_CELL_GROUPS := AO_RVT_%_nldm_211120.lib.gz INVBUF_RVT_%_nldm_220122.lib.gz \
  OA_RVT_%_nldm_211120.lib.gz SEQ_RVT_%_nldm_220123.lib SIMPLE_RVT_%_nldm_211120.lib.gz
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(subst %,SS,$(ASAP7_CELL_GROUPS)))
ASAP7_FAST_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(subst %,FF,$(ASAP7_CELL_GROUPS)))
ASAP7_LEFS := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef $(ASAP7_MACRO_LEFS)

# The platform's own list: the weakest drive strengths, scan flops and clock gates.
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
