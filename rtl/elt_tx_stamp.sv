// TX stamp unit: SOF and decision events on the MAC-side handshake
module elt_tx_stamp
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type decision_t = elt_decision_t
) (
  input  logic                    port_clk,
  input  logic                    port_rst_n,

  // Settings (port clock, quasi-static)
  input  elt_port_cfg_t           port_cfg,

  // Local time
  input  elt_port_time_t          local_time,
  input  logic [EpochWidth-1:0]   local_epoch,
  input  logic                    local_locked,

  // Stream, observed at the MAC side
  input  axis_tx_t                tx_mac,
  input  logic                    tx_mac_ready,
  input  decision_t               decision,

  // Events, slot 0 decision, slot 1 SOF
  output elt_tx_event_t [1:0]     tx_event,
  output elt_capture_t            tx_frontier,
  output logic [HighSecWidth-1:0] egress_high_sec
);

endmodule
