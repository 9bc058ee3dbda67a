module tb_seq_second_copy_reserved;

  // The channel has 256 reserved cells and no cap, so line B's copies fit beside the rest of line
  // A's cut packet within the reservation. Recovery NONE on channel 48, recovery REQUEST with
  // RETRIES 1 on channel 49.
  hfh_tb_cut_copy #(
      .Name      ("seq_second_copy_reserved"),
      .Ring      (9),
      .UdpBase   (36900),
      .GroupOctet(25),
      .Session   (64'h5245_5345_5256_0000),
      .NoRecovery(48),
      .Requested (49),
      .ReserveKib(16),
      .CapKib    (0)
  ) cut ();

endmodule
