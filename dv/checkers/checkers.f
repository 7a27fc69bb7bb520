-F common_chk.f
-F host_chk.f
