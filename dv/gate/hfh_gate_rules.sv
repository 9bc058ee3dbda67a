// Prints the x-start roles of the ports of hfh for dv/gate/xstart_ports.pl, with the widths and
// field masks taken from hfh_pkg.
module tb_gate_rules;
  import hfh_pkg::*;

  localparam int Ports = 4;

  // The handshake inputs follow the block's reset, which is ARESETn of both AXI interfaces, so
  // the valid inputs are low in reset and every ready input is known after it. Payloads stay x.
  initial begin
    hfh_axis_t beat;
    logic [Ports*$bits(hfh_axis_t)-1:0] beats;
    hfh_axi_req_t master_out;
    hfh_axi_rsp_t master_idle;
    hfh_axi_rsp_t master_ready;
    hfh_lite_req_t lite_idle;
    hfh_lite_req_t lite_ready;
    hfh_lite_rsp_t lite_out;

    beat = '0;
    beat.tvalid = 1'b1;
    beats = {Ports{beat}};

    master_out = '0;
    master_out.aw_valid = 1'b1;
    master_out.w_valid = 1'b1;
    master_out.b_ready = 1'b1;
    master_idle = '0;
    master_idle.b_valid = 1'b1;
    master_ready = '0;
    master_ready.aw_ready = 1'b1;
    master_ready.w_ready = 1'b1;

    lite_idle = '0;
    lite_idle.aw_valid = 1'b1;
    lite_idle.w_valid = 1'b1;
    lite_idle.ar_valid = 1'b1;
    lite_ready = '0;
    lite_ready.b_ready = 1'b1;
    lite_ready.r_ready = 1'b1;
    lite_out = '0;
    lite_out.aw_ready = 1'b1;
    lite_out.w_ready = 1'b1;
    lite_out.b_valid = 1'b1;
    lite_out.b_resp = '1;
    lite_out.ar_ready = 1'b1;
    lite_out.r_valid = 1'b1;
    lite_out.r_resp = '1;

    $display("clk_i 1 clock");
    $display("rst_ni 1 reset");
    $display("time_i %0d data", TimeW);
    $display("mac_axis_i %0d idle %h", $bits(beats), beats);
    $display("mac_tready_o %0d check", Ports);
    $display("recovery_axis_i %0d idle %h", $bits(beat), beat);
    $display("recovery_tready_o 1 check");
    $display("m_axi_o %0d check %h", $bits(master_out), master_out);
    $display("m_axi_i %0d idle %h", $bits(master_idle), master_idle);
    $display("m_axi_i %0d ready %h", $bits(master_ready), master_ready);
    $display("s_lite_i %0d idle %h", $bits(lite_idle), lite_idle);
    $display("s_lite_i %0d ready %h", $bits(lite_ready), lite_ready);
    $display("s_lite_o %0d check %h", $bits(lite_out), lite_out);
    $display("irq_o %0d check", RequestRing + 1);
    $finish;
  end

endmodule
