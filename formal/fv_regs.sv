// Proof environment of the register block, bound into elt_regs as the top
// with its inputs free: APB transfers and hardware inputs
module fv_regs_env
  import elt_pkg::*;
#(
    parameter int unsigned Width = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input elt_apb_req_t             apb_req,
    input logic         [Width-1:0] inputs
);
  logic         started;
  elt_apb_req_t req_last;

  fv_clocked_inputs #(
      .Width    (Width),
      .FreeClock(1'b1)
  ) u_inputs (
      .clk    (clk),
      .rst_n  (rst_n),
      .inputs (inputs),
      .started(started)
  );

  always_ff @(posedge clk) begin
    req_last <= apb_req;
  end

  // APB4 master rules: a setup phase, then one access phase (the slave has no
  // wait states), with the request held between the two
  always @* begin
    if (started) begin
      if (!rst_n) assume (!apb_req.psel);
      if (apb_req.penable) begin
        assume (apb_req.psel);
        assume (req_last.psel && !req_last.penable);
        assume (apb_req.paddr == req_last.paddr);
        assume (apb_req.pwrite == req_last.pwrite);
        assume (apb_req.pwdata == req_last.pwdata);
        assume (apb_req.pstrb == req_last.pstrb);
      end
      if (apb_req.psel && !apb_req.penable && req_last.psel && !req_last.penable) assume (0);
    end
  end
endmodule

`define FV_REGS_INPUTS \
    {apb_req, phc_time, phc_epoch, phc_addend, phc_step_pending, phc_step_refused, \
     phc_step_done, phc_slew_active, phc_rate_busy, port_acquired, port_locked, port_timeout, \
     port_included, port_phase_error, lost_count, gap_written, stream_included, ts_cpl, \
     dma_running, dma_halted, dma_error_resp, dma_fail_addr, ring_write_ptr, dma_irq, dma_error, \
     servo_status, servo_state_change, ref_status}
bind elt_regs fv_regs_env #(
    .Width($bits(`FV_REGS_INPUTS))
) u_env (
    .clk    (clk),
    .rst_n  (rst_n),
    .apb_req(apb_req),
    .inputs (`FV_REGS_INPUTS)
);
`undef FV_REGS_INPUTS
