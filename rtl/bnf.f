// Basalt-NFC RTL file list (use with -F; paths are relative to this file).
-F common/common.f
-F top/top.f
