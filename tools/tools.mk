# commands of the synthesis, simulation and equivalence tools used by the Makefile

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# structural checks of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top slv_top --rules chip --no-latches --portable -F rtl/slv_top.f -F rtl/slv_macros.f

# synthesis at the slow corner with the project constraints
SYNTH_CMD = gatesyn --top $(SYNTH_TOP) $(foreach lib,$(ASAP7_SLOW_LIBS),--lib $(lib)) \
  --sdc syn/constraints.sdc --same-polarity --threads $(NPROC) \
  --stat $(SYNTH_DIR)/$(SYNTH_TOP).stat -o $(SYNTH_DIR)/$(SYNTH_TOP).v -F rtl/slv_top.f

TOOLS_VERSION_CMD = gatesyn --version; poppy --version; eqcheck --version; laypnr -version
