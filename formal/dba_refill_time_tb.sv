// SVA of the dba_refill_time proof in Verilator, on the testbench the DBA proofs with refill share
`include "dba_watch_tb.sv"

module mo_dba_refill_time_tb;

  mo_dba_watch_tb #(
    .NAME("dba_refill_time")
  ) u_run ();

endmodule
