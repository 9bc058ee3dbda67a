module tb_seq_recovered_packet;

  tb_seq_judge #(.RecoveredPacketOnly(1'b1)) judge ();

endmodule
