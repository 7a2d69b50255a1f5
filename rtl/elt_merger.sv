// Audit merger: event FIFOs, ordered release, compaction, gaps and exclusion
module elt_merger
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Port side (each in its own port clock)
  input  logic [Cfg.NumPorts-1:0]             port_clk,
  input  logic [Cfg.NumPorts-1:0]             event_rst_n,
  input  elt_tx_event_t [Cfg.NumPorts-1:0][1:0] tx_event,
  input  elt_capture_t [Cfg.NumPorts-1:0]     tx_frontier,
  input  elt_rx_event_t [Cfg.NumPorts-1:0]    rx_event,
  input  elt_capture_t [Cfg.NumPorts-1:0]     rx_frontier,

  // Port state (core clock)
  input  logic [Cfg.NumPorts-1:0]             port_acquired,
  input  logic [Cfg.NumPorts-1:0]             port_timeout,
  input  logic [Cfg.NumPorts-1:0]             port_in_reset,
  input  logic [Cfg.NumPorts-1:0]             port_enable,

  // PHC
  input  logic [EpochWidth-1:0]               phc_epoch,
  input  logic [SecWidth-1:0]                 phc_sec,
  input  logic [SecWidth-1:0]                 prev_sec_offset,
  input  logic                                step_pending,

  // Records to the log buffer
  output elt_log_rec_t                        log_rec,
  input  logic                                log_ready,

  // Two-step completions
  output elt_ts_cpl_t                         ts_cpl,

  // Status
  output logic [Cfg.NumPorts-1:0]             port_included,
  output logic [2*Cfg.NumPorts-1:0]           stream_included,
  output logic [31:0]                         lost_count,
  output logic                                gap_written
);

endmodule
