[tasks]
proof

[options]
proof: mode prove
proof: depth 2
proof: timeout 1200
multiclock off

[engines]
proof: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D DBA_STAGE=4 -I . mo_pkg.sv mo_reg_pkg.sv dba_ram_watch.sv mo_fifo.sv mo_dba_pkg.sv mo_dba_sweep.sv mo_dba_split.sv mo_dba_output.sv mo_dba_request.sv dba_refill_cut.sv mo_dba_size.sv mo_dba_pool.sv mo_dba_finder.sv mo_dba_decide.sv mo_dba.sv dba_watch.sv --top mo_dba_watch
setundef -undriven -anyseq
prep -top mo_dba_watch

[files]
../../rtl/pkg/mo_assert.svh
../../rtl/pkg/mo_pkg.sv
../../rtl/pkg/mo_reg_pkg.sv
../../rtl/lib/mo_ram_sp.sv
../../rtl/lib/mo_fifo.sv
../../rtl/mo_dba_pkg.sv
../../rtl/mo_dba_sweep.sv
../../rtl/mo_dba_split.sv
../../rtl/mo_dba_output.sv
../../rtl/mo_dba_request.sv
../../rtl/mo_dba_refill.sv
../../rtl/mo_dba_size.sv
../../rtl/mo_dba_pool.sv
../../rtl/mo_dba_finder.sv
../../rtl/mo_dba_decide.sv
../../rtl/mo_dba.sv
../dba_refill_reference.svh
../dba_ram_watch.sv
../dba_refill_cut.sv
../dba_watch.sv
