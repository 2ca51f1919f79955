+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/mo_ofdma_pkg.sv
rtl/lib/mo_fifo.sv
rtl/lib/mo_ram_sp.sv
rtl/mo_dba_pkg.sv
rtl/mo_dba_request.sv
rtl/mo_dba_split.sv
rtl/mo_ofdma_sizer.sv
rtl/mo_ofdma_members.sv
rtl/mo_ofdma_allocator.sv
