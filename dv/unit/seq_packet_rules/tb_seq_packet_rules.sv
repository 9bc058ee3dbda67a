module tb_seq_packet_rules;

  tb_seq_judge #(.PacketRulesOnly(1'b1)) judge ();

endmodule
