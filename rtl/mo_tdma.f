+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_mpcp_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_crc32_pkg.sv
rtl/lib/mo_ram_sp.sv
rtl/lib/mo_fifo.sv
rtl/lib/mo_reset_sync.sv
rtl/mo_us_parser.sv
rtl/mo_ds_mux.sv
rtl/mo_time_base.sv
rtl/mo_ranging.sv
rtl/mo_timeline_pkg.sv
rtl/mo_timeline_length.sv
rtl/mo_timeline_trim.sv
rtl/mo_timeline_place_walker.sv
rtl/mo_timeline_release_walker.sv
rtl/mo_timeline_input.sv
rtl/mo_timeline_lead.sv
rtl/mo_timeline_place.sv
rtl/mo_timeline_output.sv
rtl/mo_timeline_release_path.sv
rtl/mo_timeline.sv
rtl/mo_statistics.sv
rtl/mo_config_check.sv
rtl/mo_config_calendar_check.sv
rtl/mo_config_calendar.sv
rtl/mo_config_tables.sv
rtl/mo_registers_axi.sv
rtl/mo_registers_events.sv
rtl/mo_registers_derive.sv
rtl/mo_registers.sv
rtl/mo_gate_builder_pkg.sv
rtl/mo_gate_builder_timed.sv
rtl/mo_gate_builder_store.sv
rtl/mo_gate_builder.sv
rtl/mo_burst_monitor_pkg.sv
rtl/mo_burst_monitor_list.sv
rtl/mo_burst_monitor_window.sv
rtl/mo_burst_monitor_slots.sv
rtl/mo_burst_monitor.sv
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
rtl/mo_registration_pkg.sv
rtl/mo_llid_pool.sv
rtl/mo_discovery.sv
rtl/mo_registration_requests.sv
rtl/mo_registration_inputs.sv
rtl/mo_registration_walk.sv
rtl/mo_registration_state.sv
rtl/mo_registration_outputs.sv
rtl/mo_registration.sv
rtl/mo_ofdma_rtt_arbiter.sv
rtl/mo_top.sv
