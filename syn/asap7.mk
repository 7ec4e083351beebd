# ASAP7 libraries and memory macros

FLOW_HOME ?= /opt/orfs/flow
SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM

# Slow corner cells, regular threshold voltage
SYN_SLOW_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Cells kept out of synthesis, as in the platform's own setup
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macros that the RAM wrappers can place, one simulation model each
SYN_MACROS := $(sort $(basename $(notdir $(wildcard rtl/lib/macros/fake*.sv))))
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS := $(foreach macro,$(SYN_MACROS),$(SYN_PLATFORM_DIR)/lef/$(macro).lef)
