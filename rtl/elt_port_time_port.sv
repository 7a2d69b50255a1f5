// Port half of the port time unit: local time counter in the MAC clock
module elt_port_time_port
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  port_clk,
  input  logic                  port_rst_n,

  // Link to the core half (core clock)
  input  elt_pt_down_t          pt_down,
  output elt_pt_up_t            pt_up,
  input  logic                  locked_core,

  // Local time (port clock)
  output elt_port_time_t        local_time,
  output logic [EpochWidth-1:0] local_epoch,
  output logic                  local_locked
);

endmodule
