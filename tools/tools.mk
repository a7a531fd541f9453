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

# synthesis at the slow corner with the project constraints, any module of the
# file list as top, with netlist, timing and cell reports in SYNTH_DIR
SYNTH_MEMORY_BITS ?= 4096
SYNTH_GOAL ?= balanced
SYNTH_CMD = gatesyn tools/synth.tcl $(SYNTH_TOP) $(SYNTH_DIR) rtl/slv_top.f \
  syn/constraints.sdc $(NPROC) $(SYNTH_MEMORY_BITS) $(SYNTH_GOAL) $(ASAP7_SLOW_LIBS)

TOOLS_VERSION_CMD = gatesyn --version; poppy --version; eqcheck --version; laypnr -version

# synthesis for layout, the stock flow of OpenROAD-flow-scripts on laypnr and
# eqcheck of the routed netlist against the RTL, for one unit into PNR_DIR/unit
# on as many cores as the second argument gives
NUM_CORES ?= 4

# units whose equivalence check starts from the reset
export PNR_EQ_FROM_RESET ?= slv_qr
PNR_CMD = tools/pnr.sh $(1) $(PNR_DIR)/$(1) $(2) $(SYNTH_MEMORY_BITS) $(SYNTH_GOAL) $(ASAP7_SLOW_LIBS)

# team tools that CI needs on the path
TEAM_TOOLS_CI = gatesyn

# synthesis of slv_top with the modules of GATESIM_KEEP kept and each built
# once, so that the lanes share one module: a lighter netlist for make gatesim
GATESIM_KEEP ?= slv_lane
GATESIM_SYNTH_DIR ?= $(BUILD)/synth-gatesim
GATESIM_SYNTH_CMD = gatesyn tools/gatesim_synth.tcl '$(GATESIM_KEEP)' slv_top $(GATESIM_SYNTH_DIR) rtl/slv_top.f \
  syn/constraints.sdc $(NPROC) $(SYNTH_MEMORY_BITS) $(SYNTH_GOAL) $(ASAP7_SLOW_LIBS)

# four-state simulation: the RTL and a netlist, by default that of make synth,
# each started from X with the reset check and the replayed top-level tests,
# into GATESIM_DIR
GATESIM_NETLIST ?= $(SYNTH_DIR)/slv_top.v
GATESIM_DIR ?= $(BUILD)/gatesim
GATESIM_THREADS ?= 2
GATESIM_CMD = tools/gatesim.sh $(GATESIM_NETLIST) $(GATESIM_DIR)/netlist $(GATESIM_THREADS) reset replay replay-symbol replay-irc
GATESIM_RTL_CMD = tools/gatesim.sh rtl $(GATESIM_DIR)/rtl $(GATESIM_THREADS)
