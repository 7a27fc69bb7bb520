-F common_chk.f
