// Core halves of the port time units with one shared arithmetic datapath
module elt_port_time_core
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input  logic                              clk,
  input  logic                              rst_n,

  // PHC
  input  elt_time_t                         phc_time,
  input  logic [EpochWidth-1:0]             phc_epoch,
  input  logic signed [RateWidth-1:0]       rate_offset,
  input  logic                              rate_change,
  input  elt_step_cmd_t                     step_cmd,
  input  logic                              step_cmd_valid,
  input  logic                              step_pending,
  output logic [Cfg.NumPorts-1:0]           step_echo,

  // Settings
  input  logic [Cfg.NumPorts-1:0]           port_enable,
  input  logic [31:0]                       timeout_bound,

  // Links to the port halves
  output elt_pt_down_t [Cfg.NumPorts-1:0]   pt_down,
  input  elt_pt_up_t [Cfg.NumPorts-1:0]     pt_up,

  // Port state
  output logic [Cfg.NumPorts-1:0]           port_acquired,
  output logic [Cfg.NumPorts-1:0]           port_locked,
  output logic [Cfg.NumPorts-1:0]           port_timeout,
  output logic [Cfg.NumPorts-1:0][31:0]     port_phase_error
);

endmodule
