// Reference input capture and periodic output against the PHC
module elt_ref_io
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // Pins
  input  logic ref_in,
  output logic pps_out,

  // Settings
  input elt_ref_cfg_t cfg,

  // PHC
  input elt_time_t                  phc_time,
  input elt_time_t                  phc_time_next,
  input logic      [EpochWidth-1:0] phc_epoch,

  // Servo
  input  elt_servo_state_e servo_state,
  output elt_ref_sample_t  sample,

  // Status
  output elt_ref_status_t status
);

  assign pps_out = 1'b0;
  assign sample = '0;
  assign status = '0;

  logic unused;
  assign unused = ^{ref_in, cfg, phc_time, phc_time_next, phc_epoch, servo_state, clk, rst_n, Cfg.NumPorts};

endmodule
