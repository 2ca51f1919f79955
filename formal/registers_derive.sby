[tasks]
proof

[options]
proof: mode prove
proof: depth 4
proof: timeout 120
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_reg_pkg.sv mo_config_check.sv mo_registers_derive.sv registers_derive.sv --top mo_registers_derive_order
prep -top mo_registers_derive_order

[files]
../rtl/pkg/mo_assert.svh
../rtl/pkg/mo_pkg.sv
../rtl/pkg/mo_reg_pkg.sv
../rtl/mo_config_check.sv
../rtl/mo_registers_derive.sv
registers_derive.sv
