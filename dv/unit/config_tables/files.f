+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/mo_config_check.sv
rtl/mo_config_calendar_check.sv
rtl/mo_config_calendar.sv
rtl/mo_config_tables.sv
dv/common/mo_tb_pkg.sv
