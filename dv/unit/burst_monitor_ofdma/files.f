+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_mpcp_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/mo_burst_monitor_pkg.sv
rtl/mo_burst_monitor_list.sv
rtl/mo_burst_monitor_window.sv
rtl/mo_burst_monitor_slots.sv
rtl/mo_burst_monitor.sv
