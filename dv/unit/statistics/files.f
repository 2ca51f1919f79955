+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/mo_statistics.sv
