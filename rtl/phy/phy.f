bnf_phy_engine.v
bnf_phy_wpath.v
bnf_phy_rpath.v
bnf_phy_core.v
bnf_phy_adapter.v
