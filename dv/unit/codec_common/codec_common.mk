# Shared make definitions of the codec unit testbenches (included by their unit.mk files).
# CODEC_TB_VL: extra Verilator flags; CODEC_TB_MODEL: the reference model (package and C++).
# CODEC_TB_CHK: the bound checkers of the common cells (with their package) and of the register
# file, whose code-table port the tests use.
# CODEC_TB_RUN <binary> <cfg> <run flags> <test:seed>...
# runs every test and fails when any run fails or does not print its TEST PASSED line.
CODEC_TB_VL  := --timescale 1ns/1ps -Idv/unit/codec_common
CODEC_TB_RUN := bash dv/unit/codec_common/run_tests.sh
CODEC_TB_MODEL ?= dv/model/bnf_model_pkg.sv dv/model/bnf_codec_model.cpp dv/model/bnf_model_dpi.cpp
CODEC_TB_CHK := $(if $(wildcard dv/checkers/common_chk.f),-F dv/checkers/common_chk.f,\
                  $(wildcard dv/checkers/bnf_chk_pkg.sv)) \
                $(wildcard dv/checkers/bnf_regs*_chk.sv)
