+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_mpcp_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_fifo.sv
rtl/lib/mo_ram_sp.sv
rtl/mo_gate_builder_pkg.sv
rtl/mo_gate_builder_timed.sv
rtl/mo_gate_builder_store.sv
rtl/mo_gate_builder.sv
