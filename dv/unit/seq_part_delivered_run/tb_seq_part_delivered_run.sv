module tb_seq_part_delivered_run;

  tb_seq_judge #(.PartDeliveredOnly(1'b1)) judge ();

endmodule
