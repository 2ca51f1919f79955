// SVA of the dba_service proof in Verilator, on the testbench the DBA proofs with refill share
`include "dba_watch_tb.sv"

module mo_dba_service_tb;

  mo_dba_watch_tb #(
    .NAME("dba_service")
  ) u_run ();

endmodule
