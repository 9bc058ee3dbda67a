module m10_view
  import hfh_pkg::*;
#(
    localparam int unsigned AllocW = $clog2(HFH_CFG.queue_beats + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      write_i,
    input  hfh_flit_t                 write_flit_i,
    input  logic                      write_urgent_i,
    input  logic                      write_gap_i,
    input  logic      [PositionW-1:0] write_gap_first_i,
    input  logic                      write_gap_urgent_i,
    input  logic      [         16:0] write_bytes_i,
    input  logic      [   AllocW-1:0] reserve_i,
    input  logic      [   AllocW-1:0] release_i,
    output logic      [   AllocW-1:0] alloc_o,
    input  logic                      pop_i,
    output hfh_flit_t                 read_flit_o,
    output logic                      read_gap_o,
    output logic      [PositionW-1:0] read_gap_first_o,
    output logic                      read_gap_urgent_o,
    output logic      [          7:0] items_o,
    output logic      [         16:0] head_bytes_o,
    output logic                      present_o,
    output logic                      more_o,
    output logic                      next_valid_o,
    output logic      [         16:0] next_bytes_seen_o,
    output logic                      urgent_o,
    output logic                      backlog_o
);

  logic [16:0] next_bytes;

  hfh_fanout_queue u_queue (
      .clk_i,
      .rst_ni,
      .flush_i,
      .write_i,
      .write_flit_i,
      .write_urgent_i,
      .write_gap_i,
      .write_gap_first_i,
      .write_gap_urgent_i,
      .write_bytes_i,
      .reserve_i,
      .release_i,
      .alloc_o,
      .pop_i,
      .read_flit_o,
      .read_gap_o,
      .read_gap_first_o,
      .read_gap_urgent_o,
      .items_o,
      .head_bytes_o,
      .present_o,
      .more_o,
      .next_valid_o,
      .next_bytes_o(next_bytes),
      .urgent_o,
      .backlog_o
  );

  // next_bytes_o counts only while next_valid_o is high
  assign next_bytes_seen_o = next_valid_o ? next_bytes : '0;

endmodule
