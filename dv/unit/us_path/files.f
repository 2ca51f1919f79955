+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/pkg/mo_mpcp_pkg.sv
dv/common/mo_tb_pkg.sv
rtl/lib/mo_crc32_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/mo_registration_pkg.sv
rtl/mo_us_parser.sv
rtl/mo_llid_pool.sv
rtl/mo_discovery.sv
rtl/mo_registration_requests.sv
rtl/mo_registration_inputs.sv
rtl/mo_registration_walk.sv
rtl/mo_registration_state.sv
rtl/mo_registration_outputs.sv
rtl/mo_registration.sv
rtl/mo_ranging.sv
