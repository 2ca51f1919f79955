+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/mo_ranging.sv
