module tb_top;

  hfh_tb_harness h ();

  // test modules
  tb_top_ab_split top_ab_split ();
  tb_top_heartbeat_gap top_heartbeat_gap ();
  tb_top_latency top_latency ();
  tb_top_multi top_multi ();
  tb_top_reset top_reset ();
  tb_top_ring_end top_ring_end ();
  tb_top_smoke top_smoke ();

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=NAME given");
    case (test)
      "top_ab_split": ;
      "top_heartbeat_gap": ;
      "top_latency": ;
      "top_multi": ;
      "top_reset": ;
      "top_ring_end": ;
      "top_smoke": ;
      default: $fatal(1, "no test named %s", test);
    endcase
  end

endmodule
