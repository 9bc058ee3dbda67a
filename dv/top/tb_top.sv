module tb_top;

  hfh_tb_harness h ();

  // test modules
  tb_gap_ab_loss gap_ab_loss ();
  tb_gap_exhaust gap_exhaust ();
  tb_gap_review gap_review ();
  tb_recov_lanes recov_lanes ();
  tb_recov_retry recov_retry ();
  tb_recov_session recov_session ();
  tb_recov_snapshot recov_snapshot ();
  tb_top_ab_split top_ab_split ();
  tb_top_heartbeat_gap top_heartbeat_gap ();
  tb_top_isolation top_isolation ();
  tb_top_latency top_latency ();
  tb_top_multi top_multi ();
  tb_top_packet_seq top_packet_seq ();
  tb_top_random top_random ();
  tb_top_recovery top_recovery ();
  tb_top_reset top_reset ();
  tb_top_ring_end top_ring_end ();
  tb_top_session top_session ();
  tb_top_session_hold top_session_hold ();
  tb_top_smoke top_smoke ();

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=NAME given");
    case (test)
      "gap_ab_loss": ;
      "gap_exhaust": ;
      "gap_review": ;
      "recov_lanes": ;
      "recov_retry": ;
      "recov_session": ;
      "recov_snapshot": ;
      "top_ab_split": ;
      "top_heartbeat_gap": ;
      "top_isolation": ;
      "top_latency": ;
      "top_multi": ;
      "top_packet_seq": ;
      "top_random": ;
      "top_recovery": ;
      "top_reset": ;
      "top_ring_end": ;
      "top_session": ;
      "top_session_hold": ;
      "top_smoke": ;
      default: $fatal(1, "no test named %s", test);
    endcase
  end

endmodule
