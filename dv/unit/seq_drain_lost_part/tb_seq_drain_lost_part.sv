module tb_seq_drain_lost_part;

  tb_seq_judge #(.DrainLostPartOnly(1'b1)) judge ();

endmodule
