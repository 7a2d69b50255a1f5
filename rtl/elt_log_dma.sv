// Log buffer and AXI4 write master filling the host ring
module elt_log_dma
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axi_req_t = elt_axi_req_t,
  parameter type axi_rsp_t = elt_axi_rsp_t
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // Records from the merger
  input  elt_log_rec_t            log_rec,
  output logic                    log_ready,

  // Host memory
  output axi_req_t                axi_req,
  input  axi_rsp_t                axi_rsp,

  // Ring settings
  input  logic                    dma_enable,
  input  logic                    dma_restart,
  input  logic [AxiAddrWidth-1:0] ring_base,
  input  logic [4:0]              ring_log2,
  input  logic [31:0]             ring_read_ptr,
  input  logic [AxiAddrWidth-1:0] writeback_addr,
  input  logic [15:0]             mod_count,
  input  logic [31:0]             mod_timer,

  // Status
  output logic                    dma_running,
  output logic                    dma_halted,
  output logic [1:0]              dma_error_resp,
  output logic [AxiAddrWidth-1:0] dma_fail_addr,
  output logic [31:0]             ring_write_ptr,
  output logic                    dma_irq,
  output logic                    dma_error
);

endmodule
