# ASAP7 libraries for synthesis at the slow corner (SS, 0.63 V, 100 C, RVT)

ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_PLATFORM)/lib/NLDM

SYN_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# The RAM wrappers pick these shapes. The macros have one timing model for all
# corners, and they are read after the cells, whose file sets the time unit.
SYN_MACRO_LIBS := \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeram7_128x64.lib \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# Same exclusions as the platform: the smallest drive strengths, scan flops and
# integrated clock gates
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
