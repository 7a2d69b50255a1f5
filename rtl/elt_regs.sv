// APB4 register block: map, time shadows, commands, W1C status and irq
module elt_regs
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type apb_req_t = elt_apb_req_t,
  parameter type apb_rsp_t = elt_apb_rsp_t
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // APB4
  input  apb_req_t                            apb_req,
  output apb_rsp_t                            apb_rsp,
  output logic                                irq,

  // PHC
  input  elt_time_t                           phc_time,
  input  logic [EpochWidth-1:0]               phc_epoch,
  input  logic [AddendWidth-1:0]              phc_addend,
  input  logic                                phc_step_pending,
  input  logic                                phc_step_refused,
  input  logic                                phc_step_done,
  input  logic                                phc_slew_active,
  input  logic                                phc_rate_busy,
  output logic [AddendWidth-1:0]              addend_base,
  output logic [FreqWidth-1:0]                freq_adj,
  output logic                                freq_load,
  output elt_step_t                           step_value,
  output logic                                step_load,
  output logic [SecWidth-1:0]                 set_sec,
  output logic [NsWidth-1:0]                  set_ns,
  output logic                                set_load,
  output logic [31:0]                         slew_offset,
  output logic [9:0]                          slew_rate,
  output logic                                slew_load,

  // Ports
  output elt_port_cfg_t [Cfg.NumPorts-1:0]    port_cfg,
  output logic [Cfg.NumPorts-1:0]             port_cfg_load,
  output logic [31:0]                         timeout_bound,
  input  logic [Cfg.NumPorts-1:0]             port_acquired,
  input  logic [Cfg.NumPorts-1:0]             port_locked,
  input  logic [Cfg.NumPorts-1:0]             port_timeout,
  input  logic [Cfg.NumPorts-1:0]             port_included,
  input  logic [Cfg.NumPorts-1:0][31:0]       port_phase_error,

  // Merger
  input  logic [31:0]                         lost_count,
  input  logic                                gap_written,
  input  logic [2*Cfg.NumPorts-1:0]           stream_included,
  input  elt_ts_cpl_t                         ts_cpl,

  // DMA
  output logic                                dma_enable,
  output logic                                dma_restart,
  output logic [AxiAddrWidth-1:0]             ring_base,
  output logic [4:0]                          ring_log2,
  output logic [31:0]                         ring_read_ptr,
  output logic [AxiAddrWidth-1:0]             writeback_addr,
  output logic [15:0]                         mod_count,
  output logic [31:0]                         mod_timer,
  input  logic                                dma_running,
  input  logic                                dma_halted,
  input  logic [1:0]                          dma_error_resp,
  input  logic [AxiAddrWidth-1:0]             dma_fail_addr,
  input  logic [31:0]                         ring_write_ptr,
  input  logic                                dma_irq,
  input  logic                                dma_error
);

endmodule
