+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/mo_dba_pkg.sv
rtl/mo_dba_sweep.sv
rtl/mo_dba_split.sv
rtl/mo_dba_output.sv
rtl/mo_dba_request.sv
rtl/mo_dba_refill.sv
rtl/mo_dba_size.sv
rtl/mo_dba_pool.sv
rtl/mo_dba_finder.sv
rtl/mo_dba_decide.sv
rtl/mo_dba.sv
dv/unit/dba_cases/tb.sv
