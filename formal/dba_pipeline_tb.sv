// SVA of the dba_pipeline proof in Verilator, on the testbench the DBA proofs with refill share
`include "dba_watch_tb.sv"

module mo_dba_pipeline_tb;

  mo_dba_watch_tb #(
    .NAME("dba_pipeline")
  ) u_run ();

endmodule
