// Proof harness of the register block: APB transfers and hardware inputs free
module fv_regs
  import elt_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input elt_apb_req_t                               apb_req,
    input elt_time_t                                  phc_time,
    input logic              [  EpochWidth-1:0]       phc_epoch,
    input logic              [ AddendWidth-1:0]       phc_addend,
    input logic                                       phc_step_pending,
    input logic                                       phc_step_refused,
    input logic                                       phc_step_done,
    input logic                                       phc_slew_active,
    input logic                                       phc_rate_busy,
    input logic              [             3:0]       port_acquired,
    input logic              [             3:0]       port_locked,
    input logic              [             3:0]       port_timeout,
    input logic              [             3:0]       port_included,
    input logic              [             3:0][31:0] port_phase_error,
    input logic              [            31:0]       lost_count,
    input logic                                       gap_written,
    input logic              [             7:0]       stream_included,
    input elt_ts_cpl_t                                ts_cpl,
    input logic                                       dma_running,
    input logic                                       dma_halted,
    input logic              [             1:0]       dma_error_resp,
    input logic              [AxiAddrWidth-1:0]       dma_fail_addr,
    input logic              [            31:0]       ring_write_ptr,
    input logic                                       dma_irq,
    input logic                                       dma_error,
    input elt_servo_status_t                          servo_status,
    input logic                                       servo_state_change,
    input elt_ref_status_t                            ref_status
);
  localparam elt_cfg_t Cfg = DefaultCfg;

  elt_apb_rsp_t                         apb_rsp;
  logic                                 irq;
  logic           [    AddendWidth-1:0] addend_base;
  logic           [      FreqWidth-1:0] freq_adj;
  logic                                 freq_load;
  elt_step_t                            step_value;
  logic                                 step_load;
  logic           [       SecWidth-1:0] set_sec;
  logic           [        NsWidth-1:0] set_ns;
  logic                                 set_load;
  logic           [               31:0] slew_offset;
  logic           [                9:0] slew_rate;
  logic                                 slew_load;
  elt_port_cfg_t  [                3:0] port_cfg;
  logic           [                3:0] port_cfg_load;
  logic           [               31:0] timeout_bound;
  logic                                 dma_enable;
  logic                                 dma_restart;
  logic           [   AxiAddrWidth-1:0] ring_base;
  logic           [                4:0] ring_log2;
  logic           [               31:0] ring_read_ptr;
  logic           [   AxiAddrWidth-1:0] writeback_addr;
  logic           [               15:0] mod_count;
  logic           [               31:0] mod_timer;
  elt_servo_cfg_t                       servo_cfg;
  logic           [HostOffsetWidth-1:0] servo_host_offset;
  logic                                 servo_host_offset_load;
  elt_ref_cfg_t                         ref_cfg;

  elt_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_req               (apb_req),
      .apb_rsp               (apb_rsp),
      .irq                   (irq),
      .phc_time              (phc_time),
      .phc_epoch             (phc_epoch),
      .phc_addend            (phc_addend),
      .phc_step_pending      (phc_step_pending),
      .phc_step_refused      (phc_step_refused),
      .phc_step_done         (phc_step_done),
      .phc_slew_active       (phc_slew_active),
      .phc_rate_busy         (phc_rate_busy),
      .addend_base           (addend_base),
      .freq_adj              (freq_adj),
      .freq_load             (freq_load),
      .step_value            (step_value),
      .step_load             (step_load),
      .set_sec               (set_sec),
      .set_ns                (set_ns),
      .set_load              (set_load),
      .slew_offset           (slew_offset),
      .slew_rate             (slew_rate),
      .slew_load             (slew_load),
      .port_cfg              (port_cfg),
      .port_cfg_load         (port_cfg_load),
      .timeout_bound         (timeout_bound),
      .port_acquired         (port_acquired),
      .port_locked           (port_locked),
      .port_timeout          (port_timeout),
      .port_included         (port_included),
      .port_phase_error      (port_phase_error),
      .lost_count            (lost_count),
      .gap_written           (gap_written),
      .stream_included       (stream_included),
      .ts_cpl                (ts_cpl),
      .dma_enable            (dma_enable),
      .dma_restart           (dma_restart),
      .ring_base             (ring_base),
      .ring_log2             (ring_log2),
      .ring_read_ptr         (ring_read_ptr),
      .writeback_addr        (writeback_addr),
      .mod_count             (mod_count),
      .mod_timer             (mod_timer),
      .dma_running           (dma_running),
      .dma_halted            (dma_halted),
      .dma_error_resp        (dma_error_resp),
      .dma_fail_addr         (dma_fail_addr),
      .ring_write_ptr        (ring_write_ptr),
      .dma_irq               (dma_irq),
      .dma_error             (dma_error),
      .servo_cfg             (servo_cfg),
      .servo_host_offset     (servo_host_offset),
      .servo_host_offset_load(servo_host_offset_load),
      .servo_status          (servo_status),
      .servo_state_change    (servo_state_change),
      .ref_cfg               (ref_cfg),
      .ref_status            (ref_status)
  );

  // Inputs change only with a rising clock edge, as a synchronous driver's do
  localparam int unsigned InputWidth = $bits(
      {
        apb_req,
        phc_time,
        phc_epoch,
        phc_addend,
        phc_step_pending,
        phc_step_refused,
        phc_step_done,
        phc_slew_active,
        phc_rate_busy,
        port_acquired,
        port_locked,
        port_timeout,
        port_included,
        port_phase_error,
        lost_count,
        gap_written,
        stream_included,
        ts_cpl,
        dma_running,
        dma_halted,
        dma_error_resp,
        dma_fail_addr,
        ring_write_ptr,
        dma_irq,
        dma_error,
        servo_status,
        servo_state_change,
        ref_status,
        rst_n
      }
  );
  logic [InputWidth-1:0] inputs;
  logic [InputWidth-1:0] inputs_last;
  logic                  clk_last;

  assign inputs = {
    apb_req,
    phc_time,
    phc_epoch,
    phc_addend,
    phc_step_pending,
    phc_step_refused,
    phc_step_done,
    phc_slew_active,
    phc_rate_busy,
    port_acquired,
    port_locked,
    port_timeout,
    port_included,
    port_phase_error,
    lost_count,
    gap_written,
    stream_included,
    ts_cpl,
    dma_running,
    dma_halted,
    dma_error_resp,
    dma_fail_addr,
    ring_write_ptr,
    dma_irq,
    dma_error,
    servo_status,
    servo_state_change,
    ref_status,
    rst_n
  };

  fv_step_delay #(
      .Width(InputWidth + 1)
  ) u_last (
      .d({inputs, clk}),
      .q({inputs_last, clk_last})
  );

  always @* begin
    if (!(clk && !clk_last)) assume (inputs == inputs_last);
  end

  // APB4 master rules: a setup phase, then one access phase (the slave has no
  // wait states), with the request held between the two
  // The reset holds for the first steps while the clock runs
  localparam int unsigned ResetSteps = 4;
  logic         [ResetSteps-1:0] early;
  elt_apb_req_t                  req_last;
  logic                          rst_last;

  fv_step_delay #(
      .Width(ResetSteps)
  ) u_early (
      .d({early[ResetSteps-2:0], 1'b1}),
      .q(early)
  );

  always_ff @(posedge clk) begin
    req_last <= apb_req;
    rst_last <= rst_n;
  end

  always @* begin
    if (!early[ResetSteps-1]) begin
      assume (!rst_n);
      assume (clk != clk_last);
    end else begin
      assume (!rst_last || rst_n);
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
