[tasks]
proof
induction
reach

[options]
proof: mode bmc
proof: depth 10
proof: timeout 600
induction: mode prove
induction: depth 10
induction: timeout 900
reach: mode cover
reach: depth 24
reach: timeout 900
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_reg_pkg.sv mo_fifo.sv mo_timeline_pkg.sv mo_timeline_length.sv mo_timeline_trim.sv mo_timeline_place_walker.sv mo_timeline_release_walker.sv mo_timeline_input.sv mo_timeline_lead.sv mo_timeline_place.sv mo_timeline_output.sv mo_timeline_release_path.sv mo_timeline.sv timeline_contract.sv timeline_overlap.sv --top mo_timeline_overlap -G RUNNING=1 -G CUT=1
hierarchy -top mo_timeline_overlap
cutpoint w:u_timeline.head_valid w:u_timeline.head_frontier w:u_timeline.head_start w:u_timeline.head_end w:u_timeline.release_valid w:u_timeline.release_llid w:u_timeline.release_bytes w:u_timeline.release_arrival w:u_timeline.place_period w:u_timeline.switch_valid w:u_timeline.switch_period w:u_timeline.switch_bank w:u_timeline.switch_taken w:u_timeline.cal_release_bank_o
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
timeline_overlap_tb.sv
