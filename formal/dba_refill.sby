[tasks]
proof

[options]
proof: mode prove
proof: depth 4
proof: timeout 600
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_dba_pkg.sv mo_dba_refill.sv dba_refill.sv --top mo_dba_refill_contract
prep -top mo_dba_refill_contract

[files]
../rtl/pkg/mo_assert.svh
../rtl/pkg/mo_pkg.sv
../rtl/mo_dba_pkg.sv
../rtl/mo_dba_refill.sv
dba_refill_reference.svh
dba_refill.sv
