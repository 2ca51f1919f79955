+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/mo_registers_axi.sv
rtl/mo_registers_events.sv
rtl/mo_registers_derive.sv
rtl/mo_registers.sv
dv/unit/reg_header/mo_regs_dpi.c
