[tasks]
proof
cover

[options]
proof: mode bmc
proof: depth 25
proof: timeout 1200
cover: mode cover
cover: depth 26
multiclock off

[engines]
proof: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . mo_pkg.sv mo_reg_pkg.sv mo_ram_sp.sv mo_fifo.sv mo_dba_pkg.sv mo_dba_sweep.sv mo_dba_split.sv mo_dba_output.sv mo_dba_request.sv mo_dba_refill.sv mo_dba_size.sv mo_dba_pool.sv mo_dba_finder.sv mo_dba_decide.sv mo_dba.sv dba_grant.sv --top mo_dba_grant
prep -top mo_dba_grant
# The DBA's netlist keeps some x constants after techmap, which the AIGER
# writer refuses. They become free inputs, so the check covers every value
# they could take.
flatten
memory_map -formal
techmap
setundef -anyseq

[files]
../rtl/pkg/mo_assert.svh
../rtl/pkg/mo_pkg.sv
../rtl/pkg/mo_reg_pkg.sv
../rtl/lib/mo_ram_sp.sv
../rtl/lib/mo_fifo.sv
../rtl/mo_dba_pkg.sv
../rtl/mo_dba_sweep.sv
../rtl/mo_dba_split.sv
../rtl/mo_dba_output.sv
../rtl/mo_dba_request.sv
../rtl/mo_dba_refill.sv
../rtl/mo_dba_size.sv
../rtl/mo_dba_pool.sv
../rtl/mo_dba_finder.sv
../rtl/mo_dba_decide.sv
../rtl/mo_dba.sv
dba_grant.sv
