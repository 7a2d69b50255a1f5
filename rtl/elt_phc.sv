// PTP hardware clock: accumulator, rate unit, scheduled step, slew and epoch
module elt_phc
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // Host and servo commands
  input  logic [AddendWidth-1:0]          addend_base,
  input  logic [FreqWidth-1:0]            freq_adj,
  input  logic                            freq_load,
  input  elt_step_t                       step_value,
  input  logic                            step_load,
  input  logic [SecWidth-1:0]             set_sec,
  input  logic [NsWidth-1:0]              set_ns,
  input  logic                            set_load,
  input  elt_step_t                       servo_step,
  input  logic                            servo_step_load,
  input  logic [31:0]                     slew_offset,
  input  logic [9:0]                      slew_rate,
  input  logic                            slew_load,

  // Time
  output elt_time_t                       time_now,
  output elt_time_t                       time_next,
  output logic [EpochWidth-1:0]           epoch,
  output logic [SecWidth-1:0]             prev_sec_offset,
  output logic [AddendWidth-1:0]          addend_current,

  // Status
  output logic                            step_pending,
  output logic                            step_refused,
  output logic                            step_done,
  output logic                            slew_active,
  output logic                            rate_busy,

  // Rate announcement for the port feed-forward
  output logic signed [RateWidth-1:0]     rate_offset,
  output logic                            rate_change,

  // Step broadcast and echo
  output elt_step_cmd_t                   step_cmd,
  output logic                            step_cmd_valid,
  input  logic [Cfg.NumPorts-1:0]         step_echo,
  input  logic [Cfg.NumPorts-1:0]         port_included
);

endmodule
