module tb_seq_order;

  tb_seq_judge judge ();

endmodule
