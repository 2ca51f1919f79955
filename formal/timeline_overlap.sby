[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 16
proof: timeout 900
cover: mode cover
cover: depth 24
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_reg_pkg.sv mo_fifo.sv mo_timeline_pkg.sv mo_timeline_length.sv mo_timeline_trim.sv mo_timeline_place_walker.sv mo_timeline_release_walker.sv mo_timeline_input.sv mo_timeline_lead.sv mo_timeline_place.sv mo_timeline_output.sv mo_timeline_release_path.sv mo_timeline.sv timeline_contract.sv timeline_overlap.sv --top mo_timeline_overlap
prep -top mo_timeline_overlap

[files]
../rtl/pkg/mo_assert.svh
../rtl/pkg/mo_pkg.sv
../rtl/pkg/mo_reg_pkg.sv
../rtl/lib/mo_fifo.sv
../rtl/mo_timeline_pkg.sv
../rtl/mo_timeline_length.sv
../rtl/mo_timeline_trim.sv
../rtl/mo_timeline_place_walker.sv
../rtl/mo_timeline_release_walker.sv
../rtl/mo_timeline_input.sv
../rtl/mo_timeline_lead.sv
../rtl/mo_timeline_place.sv
../rtl/mo_timeline_output.sv
../rtl/mo_timeline_release_path.sv
../rtl/mo_timeline.sv
timeline_contract.sv
timeline_overlap.sv
