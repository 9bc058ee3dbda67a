module tb_seq_cut_copy_other_line;

  // recovery NONE on channel 44, recovery REQUEST with RETRIES 1 on channel 45
  hfh_tb_cut_copy #(
      .Name      ("seq_cut_copy_other_line"),
      .Ring      (7),
      .UdpBase   (36700),
      .GroupOctet(23),
      .Session   (64'h4355_5443_4f50_0000),
      .NoRecovery(44),
      .Requested (45),
      .ReserveKib(16),
      .CapKib    (128)
  ) cut ();

endmodule
