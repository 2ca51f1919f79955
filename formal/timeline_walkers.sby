[tasks]
proof
reach

[options]
proof: mode bmc
proof: depth 8
proof: timeout 600
reach: mode cover
reach: depth 12
reach: timeout 600
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_reg_pkg.sv mo_timeline_pkg.sv mo_timeline_length.sv mo_timeline_place_walker.sv mo_timeline_release_walker.sv timeline_contract.sv timeline_walkers.sv --top mo_timeline_walkers
prep -top mo_timeline_walkers

[files]
../rtl/pkg/mo_assert.svh
../rtl/pkg/mo_pkg.sv
../rtl/pkg/mo_reg_pkg.sv
../rtl/mo_timeline_pkg.sv
../rtl/mo_timeline_length.sv
../rtl/mo_timeline_place_walker.sv
../rtl/mo_timeline_release_walker.sv
timeline_contract.sv
timeline_walkers.sv
