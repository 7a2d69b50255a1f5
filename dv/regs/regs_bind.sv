// Register block port properties in every instance
bind elt_regs elt_regs_props #(
    .NumPorts(Cfg.NumPorts),
    .HasHist (Cfg.HasHist)
) u_regs_props (
    .clk(clk),
    .rst_n(rst_n),
    .apb_req(apb_req),
    .apb_rsp(apb_rsp),
    .irq(irq),
    .settings(1024'({
      addend_base,
      freq_adj,
      step_value,
      set_sec,
      set_ns,
      slew_offset,
      slew_rate,
      port_cfg,
      timeout_bound,
      dma_enable,
      ring_base,
      ring_log2,
      ring_read_ptr,
      writeback_addr,
      mod_count,
      mod_timer,
      servo_cfg,
      ref_cfg,
      servo_host_offset
    })),
    .strobes(16'({
      freq_load, step_load, set_load, slew_load, port_cfg_load, dma_restart, servo_host_offset_load
    })),
    .events(512'({port_timeout, port_locked, ts_cpl, ref_status, servo_status.state})),
    .pulses(32'({
      phc_step_refused,
      phc_step_done,
      gap_written,
      dma_irq,
      dma_error,
      ts_cpl.valid,
      servo_state_change,
      ref_status.glitch,
      ref_status.missing
    }))
);
