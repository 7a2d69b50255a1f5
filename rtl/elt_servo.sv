// PI servo: disciplines the PHC frequency from reference or host offsets
module elt_servo
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // Settings and host samples
  input elt_servo_cfg_t                       cfg,
  input logic           [HostOffsetWidth-1:0] host_offset,
  input logic                                 host_offset_load,

  // Reference samples
  input elt_ref_sample_t ref_sample,
  input logic            ref_lost,

  // Frequency path: the host's word in, the word in force out
  input  logic [FreqWidth-1:0] host_freq,
  input  logic                 host_freq_load,
  output logic [FreqWidth-1:0] freq_adj,
  output logic                 freq_load,
  input  logic                 rate_busy,

  // Steps through the PHC scheduler
  output elt_step_t step_value,
  output logic      step_load,
  input  logic      step_pending,
  input  logic      step_refused,
  input  logic      step_done,

  // Status
  output elt_servo_status_t status,
  output logic              state_change
);

  assign freq_adj = host_freq;
  assign freq_load = host_freq_load;
  assign step_value = '0;
  assign step_load = 1'b0;
  assign status = '0;
  assign state_change = 1'b0;

  logic unused;
  assign unused = ^{cfg, host_offset, host_offset_load, ref_sample, ref_lost, rate_busy,
                    step_pending, step_refused, step_done, clk, rst_n, Cfg.NumPorts};

endmodule
