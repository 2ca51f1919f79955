+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
dv/common/mo_tb_pkg.sv
rtl/pkg/mo_mpcp_pkg.sv
rtl/lib/mo_crc32_pkg.sv
rtl/lib/mo_fifo.sv
rtl/mo_ds_mux.sv
