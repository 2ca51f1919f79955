// The overlap testbench on the cut wrapper, with the real walkers checked
// against their contract
module mo_timeline_cut_tb;

  mo_timeline_overlap_tb #(
    .RUNNING(1'b1),
    .CUT    (1'b1),
    .NAME   ("timeline_cut")
  ) u_tb ();

endmodule
