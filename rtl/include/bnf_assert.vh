// Elaboration-time parameter check.
//
// `BNF_ELAB_CHECK(label, cond) fails elaboration when cond is false: the generate block named
// label then instantiates the module bnf_elab_check_failed, which does not exist, so every tool
// stops with an error that names the failed check by its label. Use a label of the form
// g_chk_<what>, unique within the module.
`ifndef BNF_ASSERT_VH
`define BNF_ASSERT_VH

`define BNF_ELAB_CHECK(label, cond) \
  generate \
    if (!(cond)) begin : label \
      bnf_elab_check_failed u_elab_check_failed (); \
    end \
  endgenerate

`endif
