# m058 against the original. The module has no state, so induction closes at
# once. Run from the mutant's copy with ORIGINAL_TREE set to the unmutated tree.
[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc yices

[script]
read_slang -I . mo_pkg.sv mo_dba_pkg.sv original.sv --top mo_dba_size
rename mo_dba_size mo_dba_size_original
read_slang -I . mo_pkg.sv mo_dba_pkg.sv mutant.sv --top mo_dba_size
rename mo_dba_size mo_dba_size_mutant
read_slang -I . mo_pkg.sv mo_dba_pkg.sv m058_miter.sv --top mo_m058_miter
prep -top mo_m058_miter

[files]
mo_assert.svh ../../../rtl/pkg/mo_assert.svh
mo_pkg.sv ../../../rtl/pkg/mo_pkg.sv
mo_dba_pkg.sv ../../../rtl/mo_dba_pkg.sv
original.sv $ORIGINAL_TREE/rtl/mo_dba_size.sv
mutant.sv ../../../rtl/mo_dba_size.sv
m058_miter.sv
