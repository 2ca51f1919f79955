+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/pkg/mo_reg_pkg.sv
rtl/lib/mo_fifo.sv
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
