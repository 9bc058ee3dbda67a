module hfh_ring_props #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter int unsigned PUBLISH_BOUND = 16,
    localparam int unsigned NumRings = CFG.num_rings + 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input hfh_pkg::hfh_ring_cfg_t                      ring_cfg_i      [NumRings],
    input logic                                        quiesce_i,
    input logic                                        pop_valid_i,
    input logic                   [hfh_pkg::RingW-1:0] pop_ring_i,
    input logic                                        pop_flit_valid_i,
    input hfh_pkg::hfh_flit_t                          pop_flit_i,
    input logic                                        request_valid_i,
    input hfh_pkg::hfh_flit_t                          request_flit_i,
    input logic                                        request_ready_o,
    input hfh_pkg::hfh_axi_req_t                       m_axi_o,
    input hfh_pkg::hfh_axi_rsp_t                       m_axi_i,
    input logic                   [              31:0] write_pointer_o [NumRings],
    input logic                                        error_o         [NumRings]
);

  hfh_ring_check #(
      .CFG(CFG),
      .PUBLISH_BOUND(PUBLISH_BOUND)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_cfg_i      (ring_cfg_i),
      .quiesce_i       (quiesce_i),
      .pop_valid_i     (pop_valid_i),
      .pop_ring_i      (pop_ring_i),
      .pop_flit_valid_i(pop_flit_valid_i),
      .pop_flit_i      (pop_flit_i),
      .request_valid_i (request_valid_i),
      .request_flit_i  (request_flit_i),
      .request_ready_o (request_ready_o),
      .m_axi_o         (m_axi_o),
      .m_axi_i         (m_axi_i),
      .write_pointer_o (write_pointer_o),
      .error_o         (error_o)
  );

  // publish
  ring_publish_covers_answered_bursts_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.publish_check |-> !u_check.publish_bad)
  else
    $error(
        "ring %0d writeback pointer %0d (%0d unwrapped) above the answered point %0d: %0d %s",
        u_check.w_head.ring,
        u_check.beat_pointer,
        u_check.publish_target,
        u_check.w_head.covered,
        u_check.data_count_q[u_check.w_head.ring],
        u_check.error_seen_q[u_check.w_head.ring] ? "bursts unanswered, error seen" :
            "bursts unanswered"
    );

  ring_publish_count_steps_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_check.publish_check |-> !u_check.count_bad);

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    ring_due_publish_issued_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_check.due[r] |-> ##[0:PUBLISH_BOUND] (u_check.writeback_valid[r] || !u_check.due[r]));
  end

endmodule

bind hfh_ring hfh_ring_props #(
    .CFG(CFG)
) u_ring_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ring_cfg_i      (ring_cfg_i),
    .quiesce_i       (quiesce_i),
    .pop_valid_i     (pop_valid_i),
    .pop_ring_i      (pop_ring_i),
    .pop_flit_valid_i(pop_flit_valid_i),
    .pop_flit_i      (pop_flit_i),
    .request_valid_i (request_valid_i),
    .request_flit_i  (request_flit_i),
    .request_ready_o (request_ready_o),
    .m_axi_o         (m_axi_o),
    .m_axi_i         (m_axi_i),
    .write_pointer_o (write_pointer_o),
    .error_o         (error_o)
);
