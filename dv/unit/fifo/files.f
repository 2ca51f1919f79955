+incdir+dv/common
+incdir+rtl/pkg
rtl/lib/mo_fifo.sv
dv/unit/fifo/tb.sv
