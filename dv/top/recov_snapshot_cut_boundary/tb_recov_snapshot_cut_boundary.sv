module tb_recov_snapshot_cut_boundary;

  // q = 35 ends a packet of five messages
  hfh_tb_snapshot_cut #(
      .Name    ("recov_snapshot_cut_boundary"),
      .Snapshot(35)
  ) cut ();

endmodule
