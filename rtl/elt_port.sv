// One port: port half of the time unit, TX stamping, one-step and RX stamping
module elt_port
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type axis_rx_t = elt_axis_rx_t,
  parameter type axis_rx_client_t = elt_axis_rx_client_t,
  parameter type decision_t = elt_decision_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                port_clk,
  input  logic                port_rst_n,

  // TX stream
  input  axis_tx_t            tx_client,
  output logic                tx_client_ready,
  output axis_tx_t            tx_mac,
  input  logic                tx_mac_ready,
  input  decision_t           decision,

  // RX stream
  input  axis_rx_t            rx_mac,
  output axis_rx_client_t     rx_client,

  // Settings (core clock)
  input  elt_port_cfg_t       port_cfg,
  input  logic                port_cfg_load,

  // Port time link (core clock)
  input  elt_pt_down_t        pt_down,
  output elt_pt_up_t          pt_up,
  input  logic                locked_core,

  // Event streams (port clock)
  output logic                event_rst_n,
  output elt_tx_event_t [1:0] tx_event,
  output elt_capture_t        tx_frontier,
  output elt_rx_event_t       rx_event,
  output elt_capture_t        rx_frontier
);

endmodule
