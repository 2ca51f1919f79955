+incdir+dv/common
+incdir+rtl/pkg
rtl/lib/mo_crc32_pkg.sv
rtl/lib/mo_crc32.sv
dv/unit/crc32/tb.sv
