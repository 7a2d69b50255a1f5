// elt_tsu with the RTL's parameters around the synthesized netlist
module elt_tsu
  import elt_pkg::*;
#(
    parameter elt_cfg_t Cfg = BuildCfg,
    parameter type apb_req_t = elt_apb_req_t,
    parameter type apb_rsp_t = elt_apb_rsp_t,
    parameter type axi_req_t = elt_axi_req_t,
    parameter type axi_rsp_t = elt_axi_rsp_t,
    parameter type axis_tx_t = elt_axis_tx_t,
    parameter type axis_rx_t = elt_axis_rx_t,
    parameter type axis_rx_client_t = elt_axis_rx_client_t,
    parameter type decision_t = elt_decision_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  apb_req_t                           apb_req,
    output apb_rsp_t                           apb_rsp,
    output logic                               irq,
    output axi_req_t                           axi_req,
    input  axi_rsp_t                           axi_rsp,
    input  logic                               ref_in,
    output logic                               pps_out,
    input  logic            [Cfg.NumPorts-1:0] port_clk,
    input  logic            [Cfg.NumPorts-1:0] port_rst_n,
    input  axis_tx_t        [Cfg.NumPorts-1:0] tx_client,
    output logic            [Cfg.NumPorts-1:0] tx_client_ready,
    output axis_tx_t        [Cfg.NumPorts-1:0] tx_mac,
    input  logic            [Cfg.NumPorts-1:0] tx_mac_ready,
    input  decision_t       [Cfg.NumPorts-1:0] decision,
    input  axis_rx_t        [Cfg.NumPorts-1:0] rx_mac,
    output axis_rx_client_t [Cfg.NumPorts-1:0] rx_client
);

  // The netlist is of one build only
  initial begin
    if (Cfg != BuildCfg) begin
      $fatal(1, "the netlist is of the build configuration only");
    end
  end

  elt_tsu_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .irq            (irq),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .ref_in         (ref_in),
      .pps_out        (pps_out),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .tx_client      (tx_client),
      .tx_client_ready(tx_client_ready),
      .tx_mac         (tx_mac),
      .tx_mac_ready   (tx_mac_ready),
      .decision       (decision),
      .rx_mac         (rx_mac),
      .rx_client      (rx_client)
  );

endmodule
