# ORFS design configuration of Basalt-NFC on ASAP7 (DESIGN_CONFIG of $(FLOW_HOME)/Makefile).
#
# One configuration and one SDC (syn/bnf_top.sdc) serve the whole design and every unit:
#   BNF_UNIT  top module to synthesize: bnf_top (default) or a module that bnf_top instantiates
#             (bnf_chseq, bnf_ldpc_ms, ...)
#   BNF_CFG   configuration, rtl/include/bnf_cfg_$(BNF_CFG).vh (default enterprise)
# The parameters of a unit are the ones bnf_top passes to its instance, with the values they
# take in bnf_top at the configuration: each `.P (expr)` of the instance's parameter list becomes
# P = the value of expr (syn/unit_params.py). syn/synth.mk runs this per unit.

BNF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BNF_UNIT ?= bnf_top
BNF_CFG  ?= enterprise

export PLATFORM         = asap7
export DESIGN_NAME      = $(BNF_UNIT)
export DESIGN_NICKNAME  = $(BNF_UNIT)

# ---- Sources: rtl/bnf.f expanded (nested -F lists, +incdir+ relative to each list) ----
bnf_flist_sh = f() { local d; d=$$(dirname "$$1"); \
  sed -e 's:\s*//.*$$::' "$$1" | while read -r a b; do \
    case "$$a" in \
      "") ;; \
      -F|-f) f "$$d/$$b" ;; \
      +incdir+*) echo "+I$$d/$${a\#+incdir+}" ;; \
      *) echo "$$d/$$a" ;; \
    esac; done; }; f $(BNF_ROOT)/rtl/bnf.f
BNF_FLIST := $(shell bash -c '$(bnf_flist_sh)')
ifeq ($(strip $(BNF_FLIST)),)
  $(error syn/config.mk: rtl/bnf.f expanded to no files)
endif

export VERILOG_FILES        = $(abspath $(filter-out +I%,$(BNF_FLIST)))
export VERILOG_INCLUDE_DIRS = $(BNF_ROOT)/rtl/include \
                              $(abspath $(patsubst +I%,%,$(filter +I%,$(BNF_FLIST))))
# The RAM wrappers tile ASAP7 fakeram7 / fakeregfile macros for arrays over 4,096 bits.
export VERILOG_DEFINES      = -D BNF_ASAP7
export SDC_FILE             = $(BNF_ROOT)/syn/bnf_top.sdc

# ---- Parameters (-G overrides of the top module; slang takes them from VERILOG_TOP_PARAMS) ----
# syn/unit_params.py evaluates each `.P (expr)` of the unit's instance in bnf_top as bnf_top
# does: the configuration's values, then bnf_top's localparams (WORD_W, SLOT_W, CNT_W, ...), so
# a unit gets numbers only, never a name of bnf_top that its own scope does not have.
BNF_CFG_FILE := $(BNF_ROOT)/rtl/include/bnf_cfg_$(BNF_CFG).vh
BNF_PARAMS := $(shell python3 $(BNF_ROOT)/syn/unit_params.py --cfg $(BNF_CFG_FILE) \
                $(BNF_UNIT) || echo BNF_PARAMS_FAILED)
ifneq ($(filter BNF_PARAMS_FAILED,$(BNF_PARAMS)),)
  $(error syn/config.mk: no parameters for $(BNF_UNIT) at $(BNF_CFG) (syn/unit_params.py))
endif
export VERILOG_TOP_PARAMS = $(strip $(BNF_PARAMS))

# ---- Synthesis ----
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# Full adders are not mapped to the platform's adder cells.
export ADDER_MAP_FILE     =

# ---- Macros: every fakeram7 / fakeregfile type the RAM wrappers can pick ----
BNF_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(BNF_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BNF_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# ---- Corners ----
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Layout (used from floorplan on; syn/pnr.mk runs it per unit) ----
# The die is sized from the synthesized area (standard cells and macros) at BNF_CORE_UTIL
# percent, square, with a 2 um margin for the power ring; a unit may set its own utilization
# in BNF_UTIL_<unit>.
BNF_CORE_UTIL ?= 40
# bnf_rst_sync (a few cells) gets a die of about 8 um square: at 40 % its die holds no row
# that the detailed placer can use beside the tap cells.
BNF_UTIL_bnf_rst_sync ?= 2
export CORE_UTILIZATION  = $(or $(BNF_UTIL_$(BNF_UNIT)),$(BNF_CORE_UTIL))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
