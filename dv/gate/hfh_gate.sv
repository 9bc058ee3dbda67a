// Stands in for rtl/hfh.sv in the gate-level build, with its parameters and ports, around the
// netlist, whose top module the build renames to hfh_gate_netlist. The type parameters must be
// the hfh_pkg types the netlist was synthesized with. The netlist flattens an unpacked array port
// with element 0 in the most significant bits.
module hfh #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type axi_req_t = hfh_pkg::hfh_axi_req_t,
    parameter type axi_rsp_t = hfh_pkg::hfh_axi_rsp_t,
    parameter type lite_req_t = hfh_pkg::hfh_lite_req_t,
    parameter type lite_rsp_t = hfh_pkg::hfh_lite_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic               [63:0] time_i,
    input  hfh_pkg::hfh_axis_t        mac_axis_i       [4],
    output logic                      mac_tready_o     [4],
    input  hfh_pkg::hfh_axis_t        recovery_axis_i,
    output logic                      recovery_tready_o,
    output axi_req_t                  m_axi_o,
    input  axi_rsp_t                  m_axi_i,
    input  lite_req_t                 s_lite_i,
    output lite_rsp_t                 s_lite_o,
    output logic               [16:0] irq_o
);

  localparam int Ports = 4;
  localparam int AxisW = $bits(hfh_pkg::hfh_axis_t);

  logic [Ports*AxisW-1:0] mac_axis;
  logic [      Ports-1:0] mac_tready;

  for (genvar p = 0; p < Ports; p++) begin : gen_ports
    assign mac_axis[(Ports-1-p)*AxisW+:AxisW] = mac_axis_i[p];
    assign mac_tready_o[p] = mac_tready[Ports-1-p];
  end

  hfh_gate_netlist u_netlist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .mac_axis_i       (mac_axis),
      .mac_tready_o     (mac_tready),
      .recovery_axis_i  (recovery_axis_i),
      .recovery_tready_o(recovery_tready_o),
      .m_axi_o          (m_axi_o),
      .m_axi_i          (m_axi_i),
      .s_lite_i         (s_lite_i),
      .s_lite_o         (s_lite_o),
      .irq_o            (irq_o)
  );

endmodule
