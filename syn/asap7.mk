# ASAP7 libraries and macros, shared by synthesis and layout

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# macros that the RAM wrappers instantiate under ERM_MACROS
ERM_MACRO_CELLS = fakeram7_256x256 fakeram_256x64 fakeram_512x8 \
                  fakeregfile_64x64 fakeregfile_32x46
ERM_MACRO_LIBS = $(foreach cell,$(ERM_MACRO_CELLS),$(ASAP7_LIB_DIR)/$(cell).lib)
ERM_MACRO_LEFS = $(foreach cell,$(ERM_MACRO_CELLS),$(ASAP7_DIR)/lef/$(cell).lef)

# slow corner standard cells (SS, 0.63 V, 100 C), regular Vt
ERM_WC_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                AO_RVT_SS_nldm_211120.lib.gz \
                INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz \
                SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz)

# cells that the platform keeps out of synthesis
ERM_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# simulation models of the standard cells, for the netlist tests
ERM_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
