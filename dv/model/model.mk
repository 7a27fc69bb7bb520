# Codec reference model tests (included by the top Makefile).
#
#   make test-codec_stats   decoding statistics of every resident code (the LDPC codec page,
#                           "Decoding performance"); fails below 99% or when soft decoding does
#                           not beat hard decoding on its channel. Each code is a test of its
#                           own (test-codec_stats-<cfg>-<code>, the program's --only option):
#                           its codewords come from a seed of their own, so the parts together
#                           run exactly the whole program's stimulus and checks
#   make test-codes_check   the committed code-table images match gen_codes.py and pass the
#                           girth, rank and H*c = 0 checks
#   make test-crc_zlib      the model's CRC-32, randomizer and error injector against zlib and
#                           an independent Python implementation
#   make test-model_xcheck  the model's encoder and decoders against an independent NumPy
#                           implementation of the LDPC codec page
#   make test-bch_model_vectors  the outer BCH code model (bnf_bch_model.cpp) against every field
#                           of the BCH unit testbench vectors (dv/tests/cases/bch_vectors_*.txt,
#                           from galois), and the Outer BCH code page's inversionless
#                           Berlekamp-Massey against the model's
#   make test-bch_model_xcheck   the outer BCH code model, through its DPI-C functions and the
#                           command-line program bch_model_cli, against galois: field, generator
#                           polynomials, parity, syndromes, locator, decode status and positions
#
# Each prints one line TEST PASSED: <name> or TEST FAILED: <name>: <why>, and fails the make
# target on failure (a build error or a crash is reported as a failure too).

MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
MODEL_SRCS     := $(MODEL_DIR)/bnf_codec_model.cpp $(MODEL_DIR)/bnf_model_dpi.cpp
PYTHON         ?= python3

# Runs a test command; adds a TEST FAILED line when it fails without printing one.
# $(1): test name, $(2): command.
model_run = out=$$($(2) 2>&1); rc=$$?; echo "$$out"; \
  if [ $$rc -ne 0 ] && ! grep -q '^TEST FAILED' <<< "$$out"; then \
    echo "TEST FAILED: $(1): exit code $$rc"; fi; \
  if [ $$rc -eq 0 ] && ! grep -q '^TEST PASSED: $(1)$$' <<< "$$out"; then \
    echo "TEST FAILED: $(1): no result line"; rc=1; fi; exit $$rc

# Builds $(2) from $(3) for test $(1), reporting a build error as a test failure.
model_build = mkdir -p $(dir $(2)) && \
  $(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(2) $(3) || \
  { echo "TEST FAILED: $(1): build failed"; exit 1; }

# the resident codes and the BCH-enabled code of each configuration: configuration-code
CODEC_STATS_PARTS := enterprise-0 enterprise-1 enterprise-2 enterprise-3 boot-0 boot-1 \
                     enterprise-bch boot-bch
CODEC_STATS_BIN   := $(MODEL_BUILD)/codec_stats
UNIT_TESTS += $(addprefix codec_stats-,$(CODEC_STATS_PARTS)) codes_check crc_zlib model_xcheck
UNIT_TESTS += bch_model_vectors bch_model_xcheck
PREBUILD   += $(CODEC_STATS_BIN)
$(foreach p,$(CODEC_STATS_PARTS),$(eval TEST_BIN_codec_stats-$(p) := $(CODEC_STATS_BIN)))

.PHONY: test-codec_stats $(addprefix test-codec_stats-,$(CODEC_STATS_PARTS)) test-codes_check \
  test-crc_zlib test-model_xcheck test-bch_model_vectors test-bch_model_xcheck

CODEC_STATS_SRCS  := $(MODEL_SRCS) $(MODEL_DIR)/bnf_bch_model.cpp $(MODEL_DIR)/bnf_bch_dpi.cpp
$(CODEC_STATS_BIN): $(MODEL_DIR)/codec_stats.cpp $(CODEC_STATS_SRCS) $(wildcard $(MODEL_DIR)/*.h)
	@$(call model_build,codec_stats,$(CODEC_STATS_BIN),$(MODEL_DIR)/codec_stats.cpp \
	  $(CODEC_STATS_SRCS))

test-codec_stats: $(addprefix test-codec_stats-,$(CODEC_STATS_PARTS))

$(addprefix test-codec_stats-,$(CODEC_STATS_PARTS)): test-codec_stats-%: $(CODEC_STATS_BIN)
	@$(call model_run,codec_stats,$(CODEC_STATS_BIN) --cases dv/tests/cases \
	  --only $(subst -,:,$*))

test-codes_check:
	@$(call model_run,codes_check,$(PYTHON) $(MODEL_DIR)/gen_codes.py --check)

test-crc_zlib:
	@$(call model_build,crc_zlib,$(MODEL_BUILD)/crc_zlib/libbnf_model.so,-shared -fPIC \
	  $(MODEL_SRCS))
	@$(call model_run,crc_zlib,$(PYTHON) $(MODEL_DIR)/crc_zlib_test.py \
	  $(MODEL_BUILD)/crc_zlib/libbnf_model.so)

test-model_xcheck:
	@$(call model_build,model_xcheck,$(MODEL_BUILD)/model_xcheck/libbnf_model.so,-shared -fPIC \
	  $(MODEL_SRCS))
	@$(call model_run,model_xcheck,$(PYTHON) $(MODEL_DIR)/model_xcheck.py \
	  $(MODEL_BUILD)/model_xcheck/libbnf_model.so)

# Outer BCH code model: the C++ model and its DPI-C functions (these use the bit workspaces of
# bnf_model_dpi.cpp).
BCH_MODEL_SRCS := $(MODEL_DIR)/bnf_bch_model.cpp $(MODEL_DIR)/bnf_bch_dpi.cpp $(MODEL_SRCS)
BCH_VECTOR_FILES := dv/tests/cases/bch_vectors_enterprise.txt dv/tests/cases/bch_vectors_boot.txt

test-bch_model_vectors:
	@$(call model_build,bch_model_vectors,$(MODEL_BUILD)/bch_model_vectors, \
	  $(MODEL_DIR)/bch_model_vectors.cpp $(BCH_MODEL_SRCS))
	@$(call model_run,bch_model_vectors,$(MODEL_BUILD)/bch_model_vectors $(BCH_VECTOR_FILES))

test-bch_model_xcheck:
	@$(call model_build,bch_model_xcheck,$(MODEL_BUILD)/bch_model_cli, \
	  $(MODEL_DIR)/bch_model_cli.cpp $(BCH_MODEL_SRCS))
	@$(call model_run,bch_model_xcheck,$(PYTHON) $(MODEL_DIR)/bch_model_xcheck.py \
	  $(MODEL_BUILD)/bch_model_cli)
