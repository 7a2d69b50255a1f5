// One port: port half of the time unit, TX stamping, one-step and RX stamping
//
// Everything clocked by port_clk is grouped here, so that synthesis reports
// the flip-flops of one port. The TX stream runs on wires through the
// one-step engine and the RX stream through the RX stamp unit. Both keep
// passing while the stamping logic is in reset.
module elt_port
  import elt_pkg::*;
  import elt_hist_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type axis_rx_t = elt_axis_rx_t,
  parameter type axis_rx_client_t = elt_axis_rx_client_t,
  parameter type decision_t = elt_decision_t,
  parameter type hist_sample_t = elt_hist_sample_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                port_clk,
  input  logic                port_rst_n,

  // TX stream
  input  axis_tx_t            tx_client,
  output logic                tx_client_ready,
  output axis_tx_t            tx_mac,
  input  logic                tx_mac_ready,
  input  decision_t           decision,

  // RX stream
  input  axis_rx_t            rx_mac,
  output axis_rx_client_t     rx_client,

  // Settings (core clock)
  input  elt_port_cfg_t       port_cfg,
  input  logic                port_cfg_load,

  // Port time link (core clock)
  input  elt_pt_down_t        pt_down,
  output elt_pt_up_t          pt_up,
  input  logic                locked_core,

  // Event streams (port clock)
  output logic                event_rst_n,
  output elt_tx_event_t [1:0] tx_event,
  output elt_capture_t        tx_frontier,
  output elt_rx_event_t       rx_event,
  output elt_capture_t        rx_frontier,

  // Latency sample (port clock)
  output hist_sample_t        hist_sample
);

  // Port resets
  logic port_reset_in_n;

  assign port_reset_in_n = port_rst_n & rst_n;

  // Stamp units and alive bit, asserted synchronously like the event writer's
  // reset, which the port time unit makes from the same resets and the restart
  logic stamp_rst_n;

  elt_sync_reset #(
    .SyncAssert(1'b1)
  ) u_event_reset (
    .clk      (port_clk),
    .rst_n_in (port_reset_in_n),
    .rst_n_out(stamp_rst_n)
  );

  // RX gate, released as soon as the port's reset ends
  logic rx_gate_rst_n;

  elt_sync_reset #(
    .SyncAssert(1'b0)
  ) u_rx_gate_reset (
    .clk      (port_clk),
    .rst_n_in (port_rst_n),
    .rst_n_out(rx_gate_rst_n)
  );

  // Stream gate: the port's own reset alone, so the streams pass during a core
  // reset. It closes at once, before the event writer stops, so the stamps still
  // in the TX pipeline reach the writer, and it opens one cycle after the
  // writer, so the first frame after a reset is recorded. We take it one flop
  // behind the RX gate, whose output is already in this clock, instead of
  // giving it a synchronizer of its own.
  logic stream_rst_n;

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      stream_rst_n <= 1'b0;
    end else begin
      stream_rst_n <= rx_gate_rst_n;
    end
  end

  // RX frame tracking, reset only while the port and the core are both in reset
  logic track_reset_in_n;
  logic track_rst_n;

  assign track_reset_in_n = port_rst_n | rst_n;

  elt_sync_reset #(
    .SyncAssert(1'b0)
  ) u_track_reset (
    .clk      (port_clk),
    .rst_n_in (track_reset_in_n),
    .rst_n_out(track_rst_n)
  );

  // Settings survive a port reset, so they are cleared by the core reset only
  logic settings_rst_n;

  elt_sync_reset #(
    .SyncAssert(1'b0)
  ) u_settings_reset (
    .clk      (port_clk),
    .rst_n_in (rst_n),
    .rst_n_out(settings_rst_n)
  );

  // Local time
  elt_port_time_t                  local_time;
  logic           [EpochWidth-1:0] local_epoch;
  logic                            local_locked;
  logic                            time_valid;

  elt_port_time_port #(
    .Cfg(Cfg)
  ) u_port_time (
    .clk         (clk),
    .rst_n       (rst_n),
    .port_clk    (port_clk),
    .port_rst_n  (port_rst_n),
    .stamp_rst_n (stamp_rst_n),
    .event_rst_n (event_rst_n),
    .pt_down     (pt_down),
    .pt_up       (pt_up),
    .locked_core (locked_core),
    .local_time  (local_time),
    .local_epoch (local_epoch),
    .local_locked(local_locked),
    .time_valid  (time_valid)
  );

  // Settings into the port clock
  elt_port_cfg_t port_cfg_local;
  logic          cfg_busy;
  logic          cfg_pending_q;
  logic          cfg_load;

  // A load that finds the handshake busy is kept and sent once it is free,
  // with the settings current at that time.
  assign cfg_load = (port_cfg_load || cfg_pending_q) && !cfg_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q <= 1'b0;
    end else begin
      cfg_pending_q <= (port_cfg_load || cfg_pending_q) && cfg_busy;
    end
  end

  elt_sync_handshake #(
    .data_t    (elt_port_cfg_t),
    .ResetValue('0),
    .GateData  (1'b1)
  ) u_cfg_sync (
    .src_clk   (clk),
    .src_rst_n (rst_n),
    .src_load  (cfg_load),
    .src_data  (port_cfg),
    .src_busy  (cfg_busy),
    .dst_clk   (port_clk),
    .dst_rst_n (settings_rst_n),
    .dst_data  (port_cfg_local),
    .dst_update()
  );

  // A load waits only while the port's clock is stopped, and then the transfer already
  // in flight carries older settings. The port keeps the enable it had until the newest
  // transfer has been acknowledged, so that it never stamps under an enable the host
  // has since overwritten.
  logic          cfg_superseded_q;
  logic          cfg_superseded;
  logic          enable_held_q;
  elt_port_cfg_t port_cfg_in_force;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_superseded_q <= 1'b0;
    end else begin
      cfg_superseded_q <= (cfg_superseded_q || (port_cfg_load && cfg_busy)) &&
          (cfg_busy || cfg_pending_q);
    end
  end

  elt_sync_bit #(
    .Width (1),
    .Stages(2)
  ) u_superseded_sync (
    .clk  (port_clk),
    .rst_n(settings_rst_n),
    .d    (cfg_superseded_q),
    .q    (cfg_superseded)
  );

  always_comb begin
    port_cfg_in_force        = port_cfg_local;
    port_cfg_in_force.enable = cfg_superseded ? enable_held_q : port_cfg_local.enable;
  end

  always_ff @(posedge port_clk or negedge settings_rst_n) begin
    if (!settings_rst_n) begin
      enable_held_q <= 1'b0;
    end else begin
      enable_held_q <= port_cfg_in_force.enable;
    end
  end

  // TX stream
  elt_hist_sample_t                    tx_hist_sample;
  axis_tx_t                            tx_open;
  logic                                sof_stamping;
  logic             [HighSecWidth-1:0] egress_high_sec;
  elt_tx_event_t    [             1:0] tx_stamped;

  always_comb begin
    tx_open        = tx_client;
    tx_open.tvalid = tx_client.tvalid && stream_rst_n;
  end

  assign tx_client_ready = tx_mac_ready && stream_rst_n;

  if (Cfg.HasOneStep) begin : g_one_step
    elt_capture_t sof_copy;

    elt_one_step #(
      .axis_tx_t(axis_tx_t)
    ) u_one_step (
      .port_clk       (port_clk),
      .stream_rst_n   (stream_rst_n),
      .sof_stamp_valid(sof_stamping),
      .sof_stamp      (tx_frontier),
      .sof_high_sec   (egress_high_sec),
      .time_valid     (time_valid),
      .tx_in          (tx_open),
      .tx_ready       (tx_mac_ready),
      .tx_out         (tx_mac),
      .sof_copy       (sof_copy)
    );

    // The SOF event takes its stamp from the one-step engine's copy, which is
    // loaded at the same edge as the event register, so that register serves
    // the decision slot alone. Both slots on one register would cost a buffer
    // a bit at this unit's boundary.
    always_comb begin
      tx_event          = tx_stamped;
      tx_event[1].stamp = sof_copy;
    end

    logic unused_sof_stamp;
    assign unused_sof_stamp = ^tx_stamped[1].stamp;
  end else begin : g_no_one_step
    assign tx_mac   = tx_open;
    assign tx_event = tx_stamped;

    logic unused_one_step;
    assign unused_one_step = ^{sof_stamping, egress_high_sec, time_valid};
  end

  // Decisions have no ready, so one offered while the port is in reset is ignored
  decision_t decision_gated;

  always_comb begin
    decision_gated       = decision;
    decision_gated.valid = decision.valid && stream_rst_n;
  end

  elt_tx_stamp #(
    .Cfg       (Cfg),
    .axis_tx_t (axis_tx_t),
    .decision_t(decision_t)
  ) u_tx_stamp (
    .port_clk       (port_clk),
    .port_rst_n     (stamp_rst_n),
    .stream_rst_n   (stream_rst_n),
    .port_cfg       (port_cfg_in_force),
    .local_time     (local_time),
    .local_epoch    (local_epoch),
    .local_locked   (local_locked),
    .tx_mac         (tx_mac),
    .tx_mac_ready   (tx_mac_ready),
    .decision       (decision_gated),
    .tx_event       (tx_stamped),
    .tx_frontier    (tx_frontier),
    .sof_stamping   (sof_stamping),
    .egress_high_sec(egress_high_sec),
    .hist_sample    (tx_hist_sample)
  );

  // A build without histograms has a one-bit sample port that reads zero
  if (Cfg.HasHist) begin : g_hist_sample
    assign hist_sample = tx_hist_sample;
  end else begin : g_no_hist_sample
    assign hist_sample = '0;

    logic unused_hist_sample;
    assign unused_hist_sample = ^tx_hist_sample;
  end

  // RX stream
  if (Cfg.HasRx) begin : g_rx
    elt_rx_stamp #(
      .Cfg             (Cfg),
      .axis_rx_t       (axis_rx_t),
      .axis_rx_client_t(axis_rx_client_t)
    ) u_rx_stamp (
      .port_clk    (port_clk),
      .port_rst_n  (stamp_rst_n),
      .stream_rst_n(rx_gate_rst_n),
      .track_rst_n (track_rst_n),
      .port_cfg    (port_cfg_in_force),
      .local_time  (local_time),
      .local_epoch (local_epoch),
      .local_locked(local_locked),
      .time_valid  (time_valid),
      .rx_mac      (rx_mac),
      .rx_client   (rx_client),
      .rx_event    (rx_event),
      .rx_frontier (rx_frontier)
    );
  end else begin : g_no_rx
    // Frame boundaries as in the RX stamp unit, so that no frame reaches the
    // client without its first beat
    logic mac_in_frame_q;
    logic pass_q;
    logic take;

    always_ff @(posedge port_clk or negedge track_rst_n) begin
      if (!track_rst_n) begin
        mac_in_frame_q <= 1'b1;
      end else if (rx_mac.tvalid) begin
        mac_in_frame_q <= !rx_mac.tlast;
      end
    end

    always_ff @(posedge port_clk or negedge rx_gate_rst_n) begin
      if (!rx_gate_rst_n) begin
        pass_q <= 1'b0;
      end else if (rx_mac.tvalid && !mac_in_frame_q) begin
        pass_q <= 1'b1;
      end
    end

    assign take = rx_mac.tvalid && rx_gate_rst_n && (pass_q || !mac_in_frame_q);

    always_comb begin
      rx_client        = '0;
      rx_client.tvalid = take;
      rx_client.tdata  = rx_mac.tdata;
      rx_client.tkeep  = rx_mac.tkeep;
      rx_client.tlast  = rx_mac.tlast;
      rx_client.tuser  = rx_mac.tuser;
    end

    assign rx_event    = '0;
    assign rx_frontier = '0;
  end

`ifndef SYNTHESIS
  // Skips the first edge, where the event registers may still hold their start state
  a_no_event_in_reset :
  assert property (@(posedge port_clk)
    1'b1 ##1 !stamp_rst_n |-> !tx_event[0].valid && !tx_event[1].valid)
  else $error("TX event offered while the stamp units are in reset");

  a_no_rx_event_in_reset :
  assert property (@(posedge port_clk) 1'b1 ##1 !stamp_rst_n |-> !rx_event.valid)
  else $error("RX event offered while the stamp units are in reset");

  // The stamp units' reset is asserted synchronously, so from a random start
  // an event flag can read high before the first reset, with no copy behind it
  if (Cfg.HasOneStep) begin : g_sof_copy_check
    logic stamp_reset_seen;

    initial stamp_reset_seen = 1'b0;

    always @(posedge port_clk) begin
      if (!stamp_rst_n) stamp_reset_seen <= 1'b1;
    end

    a_sof_copy_stamp :
    assert property (@(posedge port_clk)
      stamp_reset_seen && tx_stamped[1].valid |-> g_one_step.sof_copy == tx_stamped[1].stamp)
    else $error("one-step copy differs from the SOF event's stamp");
  end

  a_cfg_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_load |-> !cfg_busy)
  else $error("settings loaded while the handshake is busy");

  a_cfg_wait_superseded :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_pending_q |-> cfg_superseded_q)
  else $error("settings load waiting while the transfer in flight is not marked superseded");
`endif

endmodule
