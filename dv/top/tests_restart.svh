// Audit log tests: port restarts, inclusion after an idle log, writer losses

  function automatic bit restart_test(string name);
    return name inside {"reset_watermarks", "idle_inclusion", "writer_rx_loss"};
  endfunction

  function automatic int rx_frames_sent(int p);
    case (p)
      0: return g_port[0].u_rx_source.frames_sent;
      1: return g_port[1].u_rx_source.frames_sent;
      2: return g_port[2].u_rx_source.frames_sent;
      default: return g_port[3].u_rx_source.frames_sent;
    endcase
  endfunction

  // Standard start with the PHC written to a chosen second
  task automatic restart_bring_up(real egress_ns, real ingress_ns, longint start_sec);
    reset_all();
    time_write(start_sec, 32'd250_000_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    configure_ports(egress_ns, ingress_ns);
    wait_locked('1);
    host_setup(RingBase, 16);
    wait_included(has_rx ? 8'hFF : 8'h55);
  endtask

  // Steps of +1 us, each waited to STEP_DONE, until PHC_STATUS reads the epoch
  task automatic restart_steps_to_epoch(string tag, int epoch);
    bit [31:0] value;
    int        steps;
    steps = 0;
    read_reg(RegPhcStatus, value);
    while (value[3:0] != 4'(epoch) && steps < 40) begin
      step_request(0, 32'd1000);
      wait_step_done();
      steps++;
      read_reg(RegPhcStatus, value);
    end
    check(value[3:0] == 4'(epoch), $sformatf(
          "%s: PHC_STATUS epoch %0d after %0d steps, expected %0d", tag, value[3:0], steps, epoch));
    check_time_read();
    figure($sformatf("%s.steps", tag), $sformatf("%0d", steps));
  endtask

  // Stops each port's TX after tx_frames SOFs and its RX after rx_frames
  // frames, counted from now
  task automatic restart_counted_traffic(int tx_frames, int rx_frames, real timeout_us);
    int      tx_base[NumPorts];
    int      rx_base[NumPorts];
    bit      busy;
    realtime limit;
    for (int p = 0; p < NumPorts; p++) begin
      tx_base[p] = sof_count(p);
      rx_base[p] = rx_frames_sent(p);
    end
    traffic('1, rx_frames > 0);
    limit = $realtime + timeout_us * 1000.0;
    do begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NumPorts; p++) begin
        if (traffic_on[p] && sof_count(p) - tx_base[p] >= tx_frames) traffic_on[p] = 0;
        if (rx_on[p] && rx_frames_sent(p) - rx_base[p] >= rx_frames) rx_on[p] = 0;
        busy |= traffic_on[p] || rx_on[p];
      end
    end while (busy && $realtime < limit);
    check(!busy, $sformatf("counted traffic still running after %.0f us", timeout_us));
  endtask

  // Port 2 reset under line-rate traffic with the PHC far from the restarted
  // port time: in epoch 8 by default, or at another epoch and second given by
  // +restart_epoch and +restart_sec. Port 2's RX stream carries no PTP events,
  // so after the reset its RX entries are the restart and watermarks only, and
  // +restart_tx_idle keeps its TX quiet until it is included again.
  task automatic test_reset_watermarks();
    string    tag;
    int       port;
    bit       tx_idle;
    int       epoch;
    int       start_sec;
    int       mark;
    int       included;
    realtime  start_t;
    realtime  out_t;
    realtime  acquired_t;
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    if (!$value$plusargs("restart_epoch=%d", epoch)) epoch = 8;
    if (!$value$plusargs("restart_sec=%d", start_sec)) start_sec = 1000;
    tx_idle = $test$plusargs("restart_tx_idle");
    tag = "reset_watermarks";
    port = 2;
    audit_load(0);
    set_rx_ptp(4, 0, 1);
    rx_ptp_every[port] = 0;
    restart_bring_up(60.0, 40.0, start_sec);
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(2000.0);
    restart_steps_to_epoch(tag, epoch);
    read_time(seen, expected, valid);
    figure($sformatf("%s.low_seconds", tag), $sformatf("%0d", seen.sec % 1024));
    log_watch_on = 1;
    wait_ns(3000.0);

    // Ten port cycles of reset
    mark     = sb.logged.size();
    included = sb.incl_records[port];
    out_t    = $realtime;
    if (tx_idle) traffic_on[port] = 0;
    probe_port_reset(port, 10 * 2.56);
    $display("%s: port %0d reset at %.1f ns", tag, port, out_t);
    wait_acquired(port, acquired_t);
    wait_locked(NumPorts'(1) << port, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55, 30.0);
    probe_wait_incl_record(port, included + 1);
    allow_loss(port, out_t - SkidWindowNs, $realtime + 500.0);
    if (tx_idle) traffic_on[port] = 1;
    wait_ns(30_000.0);
    log_watch_on = 0;
    drain();

    check_drained_first(tag, port, start_t, out_t, mark, ReasonPortReset);
    check_rejoined(tag, port, mark, acquired_t);
    check_none_excluded(tag, port);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    probe_count_check(tag, 0);
    closing_checks(0, tag);
    report_figures(tag);
    if (has_rx) report_rx(tag);
  endtask

  // The log goes idle, port 1 is disabled and two steps pass with no
  // traffic, so the last released record is two epochs behind the PHC when
  // the port is included again
  task automatic test_idle_inclusion();
    string          tag;
    int             port;
    int             mark;
    int             included;
    realtime        acquired_t;
    bit      [31:0] value;
    tag  = "idle_inclusion";
    port = 1;
    audit_load(0);
    set_rx_ptp(4, 0, 1);
    bring_up(60.0, 40.0, 16);
    restart_counted_traffic(150, 150, 100.0);
    drain();
    figure($sformatf("%s.records_before_disable", tag), $sformatf("%0d", sb.records));

    // Port out, two steps, port back
    mark = sb.logged.size();
    included = sb.incl_records[port];
    write_reg(port_reg(port, PortCtrl), 0);
    port_locked[port] = 0;
    wait_ns(3000.0);
    read_reg(RegStreamIncl, value);
    check(value[2*port+:2] == 0, $sformatf(
          "%s: STREAM_INCL %02h with port %0d disabled", tag, value[7:0], port));
    step_request(0, 32'd1000);
    wait_step_done();
    step_request(0, 32'd1000);
    wait_step_done();
    check_time_read();
    write_reg(port_reg(port, PortCtrl), 1);
    wait_acquired(port, acquired_t);
    wait_locked(NumPorts'(1) << port, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55, 30.0);
    probe_wait_incl_record(port, included + 1);
    read_reg(RegLostCount, value);
    check(value == 0, $sformatf("%s: LOST_COUNT %0d after the port was included again", tag, value
          ));

    traffic('1, 1);
    wait_ns(10_000.0);
    drain();

    check_rejoined(tag, port, mark, acquired_t);
    check(sb.gap_records == 0, $sformatf("%s: %0d gap records", tag, sb.gap_records));
    check_none_excluded(tag, port);
    probe_count_check(tag, 1);
    closing_checks(1, tag);
    report_figures(tag);
    if (has_rx) report_rx(tag);
  endtask

  // RX event messages of 46 bytes (six beats, the last ending with the
  // sequenceId) back to back or one idle cycle apart on every port, with TX
  // at line rate and the largest latencies, so RX losses meet TX watermarks
  // in the writer. The burst runs four times, each followed by a drain, to
  // meet the TX watermarks at more phases.
  task automatic test_writer_rx_loss();
    string tag;
    tag = "writer_rx_loss";
    audit_load(0);
    set_rx_ptp(1, 0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      rx_event_bytes[p] = 46;
      rx_tight_gaps[p]  = 1;
    end
    bring_up(MaxLatencyNs, MaxLatencyNs, 16);
    for (int round = 0; round < 4; round++) begin
      restart_counted_traffic(300, 900, 100.0);
      drain();
    end

    check(ptp.rx_records > 0, $sformatf("%s: no RX PTP record reached the host", tag));
    check(ptp.rx_unmatched() > 0, $sformatf("%s: no RX event was lost", tag));
    check_none_excluded(tag, -1);
    probe_count_check(tag, 1);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "reset_watermarks") begin
      test_reset_watermarks();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "idle_inclusion") begin
      test_idle_inclusion();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "writer_rx_loss") begin
      test_writer_rx_loss();
      test_finished = 1;
    end
  end
