// The overlap testbench with the scheduler running on a small calendar
module mo_timeline_overlap_calendar_tb;

  mo_timeline_overlap_tb #(
    .RUNNING(1'b1),
    .NAME   ("timeline_overlap_calendar")
  ) u_tb ();

endmodule
