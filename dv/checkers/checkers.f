-F common_chk.f
-F host_chk.f
-F flash_chk.f
-F bufrcv_chk.f
-F codec_chk.f
