// top_smoke against the netlist, with the harness of dv/top under the name the test refers to
module tb_gate;

  hfh_tb_harness h ();
  tb_top_smoke top_smoke ();

endmodule
