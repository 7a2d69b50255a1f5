// Eltanin-TSU top level
module elt_tsu
  import elt_pkg::*;
  import elt_hist_pkg::*;
#(
  parameter elt_cfg_t Cfg = BuildCfg,
  parameter type apb_req_t = elt_apb_req_t,
  parameter type apb_rsp_t = elt_apb_rsp_t,
  parameter type axi_req_t = elt_axi_req_t,
  parameter type axi_rsp_t = elt_axi_rsp_t,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type axis_rx_t = elt_axis_rx_t,
  parameter type axis_rx_client_t = elt_axis_rx_client_t,
  parameter type decision_t = elt_decision_t
) (
  input  logic                              clk,
  input  logic                              rst_n,

  // Host
  input  apb_req_t                          apb_req,
  output apb_rsp_t                          apb_rsp,
  output logic                              irq,
  output axi_req_t                          axi_req,
  input  axi_rsp_t                          axi_rsp,

  // Reference
  input  logic                              ref_in,
  output logic                              pps_out,

  // Ports
  input  logic [Cfg.NumPorts-1:0]           port_clk,
  input  logic [Cfg.NumPorts-1:0]           port_rst_n,
  input  axis_tx_t [Cfg.NumPorts-1:0]       tx_client,
  output logic [Cfg.NumPorts-1:0]           tx_client_ready,
  output axis_tx_t [Cfg.NumPorts-1:0]       tx_mac,
  input  logic [Cfg.NumPorts-1:0]           tx_mac_ready,
  input  decision_t [Cfg.NumPorts-1:0]      decision,
  input  axis_rx_t [Cfg.NumPorts-1:0]       rx_mac,
  output axis_rx_client_t [Cfg.NumPorts-1:0] rx_client
);

  localparam int unsigned NumPorts = Cfg.NumPorts;

  // Core reset
  logic core_rst_n;

  elt_sync_reset u_core_reset (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(core_rst_n)
  );

  // Register block outputs
  logic [AddendWidth-1:0]            addend_base;
  logic [FreqWidth-1:0]              freq_adj;
  logic                              freq_load;
  elt_step_t                         step_value;
  logic                              step_load;
  logic [SecWidth-1:0]               set_sec;
  logic [NsWidth-1:0]                set_ns;
  logic                              set_load;
  logic [31:0]                       slew_offset;
  logic [9:0]                        slew_rate;
  logic                              slew_load;
  elt_port_cfg_t [NumPorts-1:0]      port_cfg;
  logic [NumPorts-1:0]               port_cfg_load;
  logic [NumPorts-1:0]               port_enable;
  logic [31:0]                       timeout_bound;
  logic                              dma_enable;
  logic                              dma_restart;
  logic [AxiAddrWidth-1:0]           ring_base;
  logic [4:0]                        ring_log2;
  logic [31:0]                       ring_read_ptr;
  logic [AxiAddrWidth-1:0]           writeback_addr;
  logic [15:0]                       mod_count;
  logic [31:0]                       mod_timer;
  elt_servo_cfg_t                    servo_cfg;
  logic [HostOffsetWidth-1:0]        servo_host_offset;
  logic                              servo_host_offset_load;
  elt_ref_cfg_t                      ref_cfg;

  // Servo and reference
  elt_servo_status_t                 servo_status;
  logic                              servo_state_change;
  elt_step_t                         servo_step;
  logic                              servo_step_load;
  logic                              servo_step_refused;
  logic [FreqWidth-1:0]              phc_freq_adj;
  logic                              phc_freq_load;
  elt_ref_sample_t                   ref_sample;
  elt_ref_status_t                   ref_status;

  // PHC outputs
  elt_time_t                         phc_time;
  elt_time_t                         phc_time_next;
  logic [EpochWidth-1:0]             phc_epoch;
  logic [SecWidth-1:0]               prev_sec_offset;
  logic [AddendWidth-1:0]            phc_addend;
  logic                              step_pending;
  logic                              step_refused;
  logic                              step_done;
  logic                              slew_active;
  logic                              rate_busy;
  logic signed [RateWidth-1:0]       rate_offset;
  logic                              rate_change;
  elt_step_cmd_t                     step_cmd;
  logic                              step_cmd_valid;
  logic [NumPorts-1:0]               step_echo;

  // Port time and merger state
  elt_pt_down_t [NumPorts-1:0]       pt_down;
  elt_pt_up_t [NumPorts-1:0]         pt_up;
  logic [NumPorts-1:0]               port_acquired;
  logic [NumPorts-1:0]               port_locked;
  logic [NumPorts-1:0]               port_timeout;
  logic [NumPorts-1:0]               port_in_reset;
  logic [NumPorts-1:0][31:0]         port_phase_error;
  logic [NumPorts-1:0]               port_included;
  logic [2*NumPorts-1:0]             stream_included;
  logic [2*NumPorts-1:0]             merger_streams;
  logic [31:0]                       lost_count;
  logic                              gap_written;
  elt_ts_cpl_t                       ts_cpl;

  // Event streams
  logic [NumPorts-1:0]               event_rst_n;
  elt_tx_event_t [NumPorts-1:0][1:0] tx_event;
  elt_capture_t [NumPorts-1:0]       tx_frontier;
  elt_rx_event_t [NumPorts-1:0]      rx_event;
  elt_capture_t [NumPorts-1:0]       rx_frontier;

  // Log path
  elt_log_rec_t                      log_rec;
  logic                              log_ready;
  logic                              dma_running;
  logic                              dma_halted;
  logic [1:0]                        dma_error_resp;
  logic [AxiAddrWidth-1:0]           dma_fail_addr;
  logic [31:0]                       ring_write_ptr;
  logic                              dma_irq;
  logic                              dma_error;

  // Latency histogram window and samples
  logic [ApbDataWidth-1:0]           hist_read_value;
  logic                              hist_read_hit;
  logic                              hist_irq;
  logic                              regs_irq;

  // A build without histograms keeps a one-bit sample port on each port, so
  // that the ports synthesize as before
  localparam int unsigned HistSampleWidth = Cfg.HasHist ? $bits(elt_hist_sample_t) : 1;
  typedef logic [HistSampleWidth-1:0] hist_sample_t;

  hist_sample_t [NumPorts-1:0]       hist_sample;

  assign irq = regs_irq || hist_irq;

  // Registers
  elt_regs #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .apb_req         (apb_req),
    .apb_rsp         (apb_rsp),
    .irq             (regs_irq),
    .phc_time        (phc_time),
    .phc_epoch       (phc_epoch),
    .phc_addend      (phc_addend),
    .phc_step_pending(step_pending),
    .phc_step_refused(step_refused),
    .phc_step_done   (step_done),
    .phc_slew_active (slew_active),
    .phc_rate_busy   (rate_busy),
    .addend_base     (addend_base),
    .freq_adj        (freq_adj),
    .freq_load       (freq_load),
    .step_value      (step_value),
    .step_load       (step_load),
    .set_sec         (set_sec),
    .set_ns          (set_ns),
    .set_load        (set_load),
    .slew_offset     (slew_offset),
    .slew_rate       (slew_rate),
    .slew_load       (slew_load),
    .port_cfg        (port_cfg),
    .port_cfg_load   (port_cfg_load),
    .timeout_bound   (timeout_bound),
    .port_acquired   (port_acquired),
    .port_locked     (port_locked),
    .port_timeout    (port_timeout),
    .port_included   (port_included),
    .port_phase_error(port_phase_error),
    .lost_count      (lost_count),
    .gap_written     (gap_written),
    .stream_included (stream_included),
    .ts_cpl          (ts_cpl),
    .dma_enable      (dma_enable),
    .dma_restart     (dma_restart),
    .ring_base       (ring_base),
    .ring_log2       (ring_log2),
    .ring_read_ptr   (ring_read_ptr),
    .writeback_addr  (writeback_addr),
    .mod_count       (mod_count),
    .mod_timer       (mod_timer),
    .dma_running     (dma_running),
    .dma_halted      (dma_halted),
    .dma_error_resp  (dma_error_resp),
    .dma_fail_addr   (dma_fail_addr),
    .ring_write_ptr  (ring_write_ptr),
    .dma_irq         (dma_irq),
    .dma_error       (dma_error),
    .servo_cfg       (servo_cfg),
    .servo_host_offset(servo_host_offset),
    .servo_host_offset_load(servo_host_offset_load),
    .servo_status    (servo_status),
    .servo_state_change(servo_state_change),
    .ref_cfg         (ref_cfg),
    .ref_status      (ref_status),
    .hist_read_value (hist_read_value),
    .hist_read_hit   (hist_read_hit)
  );

  // Latency histograms
  if (Cfg.HasHist) begin : g_hist
    elt_hist #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t)
    ) u_hist (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .port_clk  (port_clk),
      .hist_sample(hist_sample),
      .apb_req   (apb_req),
      .apb_ready (apb_rsp.pready),
      .read_value(hist_read_value),
      .read_hit  (hist_read_hit),
      .irq       (hist_irq)
    );
  end else begin : g_no_hist
    assign hist_read_value = '0;
    assign hist_read_hit   = 1'b0;
    assign hist_irq        = 1'b0;

    logic unused_hist;
    assign unused_hist = ^hist_sample;
  end

  // PHC
  elt_phc #(
    .Cfg(Cfg)
  ) u_phc (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .addend_base    (addend_base),
    .freq_adj       (phc_freq_adj),
    .freq_load      (phc_freq_load),
    .step_value     (step_value),
    .step_load      (step_load),
    .set_sec        (set_sec),
    .set_ns         (set_ns),
    .set_load       (set_load),
    .servo_step     (servo_step),
    .servo_step_load(servo_step_load),
    .slew_offset    (slew_offset),
    .slew_rate      (slew_rate),
    .slew_load      (slew_load),
    .time_now       (phc_time),
    .time_next      (phc_time_next),
    .epoch          (phc_epoch),
    .prev_sec_offset(prev_sec_offset),
    .addend_current (phc_addend),
    .step_pending   (step_pending),
    .step_refused   (step_refused),
    .servo_step_refused(servo_step_refused),
    .step_done      (step_done),
    .slew_active    (slew_active),
    .rate_busy      (rate_busy),
    .rate_offset    (rate_offset),
    .rate_change    (rate_change),
    .step_cmd       (step_cmd),
    .step_cmd_valid (step_cmd_valid),
    .step_echo      (step_echo),
    .port_included  (port_included)
  );

  // Port time core halves
  for (genvar p = 0; p < NumPorts; p++) begin : g_enable
    assign port_enable[p]   = port_cfg[p].enable;
    assign port_in_reset[p] = pt_up[p].in_reset;
  end

  elt_port_time_core #(
    .Cfg(Cfg)
  ) u_port_time_core (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .phc_time        (phc_time),
    .phc_epoch       (phc_epoch),
    .rate_offset     (rate_offset),
    .rate_change     (rate_change),
    .step_cmd        (step_cmd),
    .step_cmd_valid  (step_cmd_valid),
    .step_pending    (step_pending),
    .step_echo       (step_echo),
    .port_enable     (port_enable),
    .timeout_bound   (timeout_bound),
    .pt_down         (pt_down),
    .pt_up           (pt_up),
    .port_acquired   (port_acquired),
    .port_locked     (port_locked),
    .port_timeout    (port_timeout),
    .port_phase_error(port_phase_error)
  );

  // Ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    elt_port #(
      .Cfg             (Cfg),
      .axis_tx_t       (axis_tx_t),
      .axis_rx_t       (axis_rx_t),
      .axis_rx_client_t(axis_rx_client_t),
      .decision_t      (decision_t),
      .hist_sample_t   (hist_sample_t)
    ) u_port (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .port_clk       (port_clk[p]),
      .port_rst_n     (port_rst_n[p]),
      .tx_client      (tx_client[p]),
      .tx_client_ready(tx_client_ready[p]),
      .tx_mac         (tx_mac[p]),
      .tx_mac_ready   (tx_mac_ready[p]),
      .decision       (decision[p]),
      .rx_mac         (rx_mac[p]),
      .rx_client      (rx_client[p]),
      .port_cfg       (port_cfg[p]),
      .port_cfg_load  (port_cfg_load[p]),
      .pt_down        (pt_down[p]),
      .pt_up          (pt_up[p]),
      .locked_core    (port_locked[p]),
      .event_rst_n    (event_rst_n[p]),
      .tx_event       (tx_event[p]),
      .tx_frontier    (tx_frontier[p]),
      .rx_event       (rx_event[p]),
      .rx_frontier    (rx_frontier[p]),
      .hist_sample    (hist_sample[p])
    );
  end

  // Merger
  elt_merger #(
    .Cfg(Cfg)
  ) u_merger (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .port_clk       (port_clk),
    .event_rst_n    (event_rst_n),
    .tx_event       (tx_event),
    .tx_frontier    (tx_frontier),
    .rx_event       (rx_event),
    .rx_frontier    (rx_frontier),
    .port_acquired  (port_acquired),
    .port_locked    (port_locked),
    .port_timeout   (port_timeout),
    .port_in_reset  (port_in_reset),
    .port_enable    (port_enable),
    .phc_epoch      (phc_epoch),
    .phc_sec        (phc_time.sec),
    .prev_sec_offset(prev_sec_offset),
    .step_pending   (step_pending),
    .log_rec        (log_rec),
    .log_ready      (log_ready),
    .ts_cpl         (ts_cpl),
    .port_included  (port_included),
    .stream_included(merger_streams),
    .lost_count     (lost_count),
    .gap_written    (gap_written)
  );

  // The merger numbers TX streams first, then RX; the register map pairs them per port
  for (genvar p = 0; p < NumPorts; p++) begin : g_streams
    assign stream_included[2*p]   = merger_streams[p];
    assign stream_included[2*p+1] = merger_streams[NumPorts+p];
  end

  // Log buffer and DMA
  elt_log_dma #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_log_dma (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .log_rec       (log_rec),
    .log_ready     (log_ready),
    .axi_req       (axi_req),
    .axi_rsp       (axi_rsp),
    .dma_enable    (dma_enable),
    .dma_restart   (dma_restart),
    .ring_base     (ring_base),
    .ring_log2     (ring_log2),
    .ring_read_ptr (ring_read_ptr),
    .writeback_addr(writeback_addr),
    .mod_count     (mod_count),
    .mod_timer     (mod_timer),
    .dma_running   (dma_running),
    .dma_halted    (dma_halted),
    .dma_error_resp(dma_error_resp),
    .dma_fail_addr (dma_fail_addr),
    .ring_write_ptr(ring_write_ptr),
    .dma_irq       (dma_irq),
    .dma_error     (dma_error)
  );

  // Servo, or the host's frequency word straight to the PHC
  if (Cfg.HasServo) begin : g_servo
    elt_servo #(
      .Cfg(Cfg)
    ) u_servo (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg             (servo_cfg),
      .host_offset     (servo_host_offset),
      .host_offset_load(servo_host_offset_load),
      .ref_sample      (ref_sample),
      .ref_lost        (ref_status.lost),
      .host_freq       (freq_adj),
      .host_freq_load  (freq_load),
      .freq_adj        (phc_freq_adj),
      .freq_load       (phc_freq_load),
      .rate_busy       (rate_busy),
      .step_value      (servo_step),
      .step_load       (servo_step_load),
      .step_pending    (step_pending),
      .step_refused    (servo_step_refused),
      .step_done       (step_done),
      .status          (servo_status),
      .state_change    (servo_state_change)
    );
  end else begin : g_no_servo
    assign phc_freq_adj       = freq_adj;
    assign phc_freq_load      = freq_load;
    assign servo_step         = '0;
    assign servo_step_load    = 1'b0;
    assign servo_status       = '0;
    assign servo_state_change = 1'b0;

    logic unused_servo;
    assign unused_servo = ^{servo_cfg, servo_host_offset, servo_host_offset_load, ref_sample,
                            servo_step_refused};
  end

  // Reference input and periodic output
  elt_ref_io #(
    .Cfg(Cfg)
  ) u_ref_io (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .ref_in       (ref_in),
    .pps_out      (pps_out),
    .cfg          (ref_cfg),
    .phc_time     (phc_time),
    .phc_time_next(phc_time_next),
    .phc_epoch    (phc_epoch),
    .servo_state  (servo_status.state),
    .sample       (ref_sample),
    .status       (ref_status)
  );

endmodule
