module tb_recov_snapshot_cut_inside;

  // q = 33 lies inside a packet of five messages
  hfh_tb_snapshot_cut #(
      .Name    ("recov_snapshot_cut_inside"),
      .Snapshot(33)
  ) cut ();

endmodule
