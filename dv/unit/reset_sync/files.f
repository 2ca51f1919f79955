+incdir+dv/common
+incdir+rtl/pkg
rtl/lib/mo_reset_sync.sv
dv/unit/reset_sync/tb.sv
