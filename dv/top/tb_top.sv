module tb_top;

  hfh_tb_harness h ();

  // test modules
  tb_gap_ab_loss gap_ab_loss ();
  tb_gap_drain_report_after_output gap_drain_report_after_output ();
  tb_gap_exhaust gap_exhaust ();
  tb_gap_review gap_review ();
  tb_recov_grown_gap_rerequest recov_grown_gap_rerequest ();
  tb_recov_lanes recov_lanes ();
  tb_recov_late_response_after_reuse recov_late_response_after_reuse ();
  tb_recov_retry recov_retry ();
  tb_recov_server_faults recov_server_faults ();
  tb_recov_session recov_session ();
  tb_recov_snapshot recov_snapshot ();
  tb_seq_corrupted_session_frame seq_corrupted_session_frame ();
  tb_seq_drain_stranded_append seq_drain_stranded_append ();
  tb_seq_forward_write_back seq_forward_write_back ();
  tb_seq_session_lagging_line seq_session_lagging_line ();
  tb_seq_start_across_session_change seq_start_across_session_change ();
  tb_top_ab_split top_ab_split ();
  tb_top_back_to_back top_back_to_back ();
  tb_top_config_change top_config_change ();
  tb_top_drain_append top_drain_append ();
  tb_top_drain_pause top_drain_pause ();
  tb_top_fairness top_fairness ();
  tb_top_heartbeat_gap top_heartbeat_gap ();
  tb_top_isolation top_isolation ();
  tb_top_latency top_latency ();
  tb_top_long_short top_long_short ();
  tb_top_multi top_multi ();
  tb_top_overload top_overload ();
  tb_top_packet_mode top_packet_mode ();
  tb_top_packet_seq top_packet_seq ();
  tb_top_quota_change top_quota_change ();
  tb_top_random top_random ();
  tb_top_recovery top_recovery ();
  tb_top_reset top_reset ();
  tb_top_reset_cells top_reset_cells ();
  tb_top_ring_end top_ring_end ();
  tb_top_session top_session ();
  tb_top_session_hold top_session_hold ();
  tb_top_session_straddle top_session_straddle ();
  tb_top_smoke top_smoke ();
  tb_top_urgent_overload top_urgent_overload ();

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=NAME given");
    case (test)
      "gap_ab_loss": ;
      "gap_drain_report_after_output": ;
      "gap_exhaust": ;
      "gap_review": ;
      "recov_grown_gap_rerequest": ;
      "recov_lanes": ;
      "recov_late_response_after_reuse": ;
      "recov_retry": ;
      "recov_server_faults": ;
      "recov_session": ;
      "recov_snapshot": ;
      "seq_corrupted_session_frame": ;
      "seq_drain_stranded_append": ;
      "seq_forward_write_back": ;
      "seq_session_lagging_line": ;
      "seq_start_across_session_change": ;
      "top_ab_split": ;
      "top_back_to_back": ;
      "top_config_change": ;
      "top_drain_append": ;
      "top_drain_pause": ;
      "top_fairness": ;
      "top_heartbeat_gap": ;
      "top_isolation": ;
      "top_latency": ;
      "top_long_short": ;
      "top_multi": ;
      "top_overload": ;
      "top_packet_mode": ;
      "top_packet_seq": ;
      "top_quota_change": ;
      "top_random": ;
      "top_recovery": ;
      "top_reset": ;
      "top_reset_cells": ;
      "top_ring_end": ;
      "top_session": ;
      "top_session_hold": ;
      "top_session_straddle": ;
      "top_smoke": ;
      "top_urgent_overload": ;
      default: $fatal(1, "no test named %s", test);
    endcase
  end

endmodule
