  // One-step PTP, RX stamping and the audit log with RX events

  function automatic bit ptp_test(string name);
    return name inside {"onestep", "onestep_stall", "onestep_rollover", "onestep_disable",
                        "onestep_short", "rx_stamps", "rx_short", "audit_rx", "rx_flood",
                        "ptp_resets", "ptp_core_reset"};
  endfunction

  // The TX stream passes in the same cycle, and ready is the MAC's ready,
  // from the fourth edge after a port reset
  for (genvar p = 0; p < NumPorts; p++) begin : g_ptp_stream
    int           edges_open;
    elt_axis_tx_t held;
    bit           waiting;

    always @(posedge port_clk[p] or negedge port_rst_n[p]) begin
      if (!port_rst_n[p]) begin
        edges_open <= 0;
        waiting = 0;
      end else begin
        // A beat held by the MAC keeps its rewritten bytes while it waits
        if (waiting && test_started && ptp_test(test_name)) begin
          check(tx_mac[p] === held, $sformatf(
                "port %0d TX beat changed while the MAC held it: %016h, then %016h",
                p,
                held.tdata,
                tx_mac[p].tdata
                ));
        end
        waiting = tx_mac[p].tvalid && !tx_mac_ready[p];
        held = tx_mac[p];
        if (edges_open >= 4 && test_started && ptp_test(test_name)) begin
          check(tx_client_ready[p] === tx_mac_ready[p] && tx_mac[p].tvalid === tx_client[p].tvalid,
                $sformatf(
                "port %0d TX stream: client valid %0b ready %0b, MAC valid %0b ready %0b",
                p,
                tx_client[p].tvalid,
                tx_client_ready[p],
                tx_mac[p].tvalid,
                tx_mac_ready[p]
                ));
        end
        if (edges_open < 4) edges_open <= edges_open + 1;
      end
    end
  end

  function automatic string pcap_path();
    string path;
    if (!$value$plusargs("pcap=%s", path)) path = "";
    return path;
  endfunction

  task automatic set_rx_ptp(int every, int other_pct, bit min_size);
    for (int p = 0; p < NumPorts; p++) begin
      rx_ptp_mode[p]  = 1;
      rx_ptp_every[p] = every;
      rx_ifg_mode[p]  = min_size;
    end
    rx_other_pct  = other_pct;
    ptp.rx_checks = 1;
  endtask

  task automatic finish_two_step();
    two_step_service = 0;
    for (int p = 0; p < NumPorts; p++) begin
      two_step_poll(p);
      check(two_step_queue[p].size() == 0, $sformatf(
            "port %0d: %0d two-step captures never reached the completion FIFO",
            p,
            two_step_queue[p].size()
            ));
    end
  endtask

  task automatic report_one_step(string tag);
    figure($sformatf("%s.two_step_overflow_drops", tag), $sformatf("%0d", two_step_dropped));
    figure($sformatf("%s.tx_frames", tag), $sformatf("%0d", ptp.tx_frames_compared));
    figure($sformatf("%s.ptp_frames", tag), $sformatf(
           "%0d",
           g_port[0].u_engine.ptp_frames_sent + g_port[1].u_engine.ptp_frames_sent +
               g_port[2].u_engine.ptp_frames_sent + g_port[3].u_engine.ptp_frames_sent
           ));
    figure($sformatf("%s.pcap_frames_decoded", tag), $sformatf("%0d", ptp.decoded_rows));
    figure($sformatf("%s.one_step_against_log", tag), $sformatf("%0d", ptp.one_step_logged));
    figure($sformatf("%s.one_step_against_capture", tag), $sformatf(
           "%0d", ptp.one_step_captured));
    figure($sformatf("%s.one_step_not_logged", tag), $sformatf("%0d", ptp.one_step_unlogged));
    figure($sformatf("%s.one_step_against_line", tag), $sformatf("%0d", ptp.one_step_checked));
    figure($sformatf("%s.worst_one_step_error_ns", tag), $sformatf("%.3f", ptp.worst_one_step_ns));
    figure($sformatf("%s.bytes_rewritten", tag), $sformatf("%0d", ptp.tx_bytes_patched));
    figure($sformatf("%s.udp_checksums_cleared", tag), $sformatf("%0d", ptp.checksums_cleared));
    figure($sformatf("%s.frames_unchanged", tag), $sformatf("%0d", ptp.passed_unchanged));
    figure($sformatf("%s.frames_before_time_set", tag), $sformatf("%0d", ptp.time_unset_frames));
    figure($sformatf("%s.truncated_frames", tag), $sformatf("%0d", ptp.truncated_frames));
    figure($sformatf("%s.rewritten_bytes_against_log", tag), $sformatf(
           "%0d", ptp.field_bytes_checked));
  endtask

  task automatic report_rx(string tag);
    figure($sformatf("%s.rx_frames", tag), $sformatf("%0d", ptp.rx_frames_sent));
    figure($sformatf("%s.rx_stamps_checked", tag), $sformatf("%0d", ptp.rx_stamps_checked));
    figure($sformatf("%s.worst_rx_stamp_error_ns", tag), $sformatf("%.3f", ptp.worst_rx_stamp_ns));
    figure($sformatf("%s.rx_events", tag), $sformatf("%0d", ptp.rx_events_expected));
    figure($sformatf("%s.rx_records", tag), $sformatf("%0d", ptp.rx_records));
    figure($sformatf("%s.rx_records_equal_to_sideband", tag), $sformatf("%0d", ptp.rx_records_exact
           ));
    figure($sformatf("%s.rx_events_missing", tag), $sformatf("%0d", ptp.rx_unmatched()));
  endtask

  // Syncs over Ethernet and UDP among order frames and frames that must pass
  task automatic test_onestep();
    string tag;
    tag = minimal_build ? "onestep_minimal" : "onestep";
    beats_min = 8;
    beats_max = 24;
    speculative_pct = 70;
    ptp_tx_pct = 50;
    ptp_tx_mix = TxMixAll;
    tx_bubble_pct = 10;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 15;
      gap_min[p] = 0;
      gap_max[p] = 6;
    end
    tx_stall_beats[0] = 16'h01FE;
    tx_stall_beats[1] = 16'h01FE;
    // Each poll pops one capture a port, so poll often enough that the
    // 4-entry completion FIFO never fills
    host_poll_cycles = 48;
    bring_up();
    two_step_service = 1;
    traffic('1, 1);
    wait_ns(30_000.0);
    drain();
    finish_two_step();
    closing_checks(1, tag);
    ptp.check_pcap(pcap_path());
    report_figures(tag);
    report_one_step(tag);
  endtask

  // correctionField across two beats with the MAC stalling before every beat
  // around it and the client pausing between beats
  task automatic test_onestep_stall();
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixSyncs;
    tx_bubble_pct = 30;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      gap_min[p] = 0;
      gap_max[p] = 3;
      tx_stall_beats[p] = 16'h07FE;
    end
    bring_up();
    traffic('1, 0);
    wait_ns(20_000.0);
    drain();
    closing_checks(1, "onestep_stall");
    ptp.check_pcap(pcap_path());
    report_figures("onestep_stall");
    report_one_step("onestep_stall");
  endtask

  // Back-to-back Syncs across a second rollover, then across the port's
  // 1,024 s wrap. A small egress latency puts the SOF before the rollover and
  // the patched fields after it.
  task automatic test_onestep_rollover();
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixSyncs;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      gap_min[p] = 0;
      gap_max[p] = 0;
    end
    set_rx_ptp(4, 10, 0);
    bring_up(8.0, 40.0);
    traffic('1, 1);
    wait_ns(3000.0);
    time_write(64'd1, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_ns(15_000.0);
    time_write(64'd2047, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_ns(15_000.0);
    check_time_read();
    drain();
    closing_checks(1, "onestep_rollover");
    ptp.check_pcap(pcap_path());
    check(ptp.rollover_syncs > 0, "no one-step Sync was stamped within 25 ns of a second rollover");
    check(ptp.wrap_syncs > 0, "no one-step Sync was stamped within 25 ns of the 1,024 s wrap");
    report_figures("onestep_rollover");
    report_one_step("onestep_rollover");
    report_rx("onestep_rollover");
    figure("onestep_rollover.syncs_near_rollover", $sformatf("%0d", ptp.rollover_syncs));
    figure("onestep_rollover.syncs_near_wrap", $sformatf("%0d", ptp.wrap_syncs));
  endtask

  // Stop a port's traffic, change its enable and start it again, so that no
  // frame meets the enable on its way into the port clock
  task automatic set_enable_quiet(int p, bit enable);
    realtime limit;
    traffic_on[p] = 0;
    rx_on[p] = 0;
    limit = $realtime + 5000.0;
    while (!engine_idle(p) && $realtime < limit) cycles(8);
    wait_ns(300.0);
    write_reg(port_reg(p, PortCtrl), enable);
    wait_ns(300.0);
    traffic_on[p] = 1;
    rx_on[p] = 1;
  endtask

  // Frames of a disabled port pass unchanged and carry no sideband
  task automatic test_onestep_disable();
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixAll;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 0;
      gap_max[p] = 3;
    end
    set_rx_ptp(4, 10, 0);
    bring_up();
    traffic('1, 1);
    wait_ns(5000.0);
    set_enable_quiet(2, 0);
    wait_ns(8000.0);
    set_enable_quiet(2, 1);
    wait_ns(8000.0);
    drain();
    closing_checks(0, "onestep_disable");
    check(sb.excl_records[2] > 0 && sb.incl_records[2] > 0, $sformatf(
          "port 2 disabled and enabled again: %0d exclusion and %0d inclusion records",
          sb.excl_records[2],
          sb.incl_records[2]
          ));
    check(ptp.unstamped_frames > 0 && ptp.rx_unstamped_frames > 0,
          "no frame passed the disabled port");
    ptp.check_pcap(pcap_path());
    report_figures("onestep_disable");
    report_one_step("onestep_disable");
    report_rx("onestep_disable");
    figure("onestep_disable.tx_frames_of_disabled_port", $sformatf("%0d", ptp.unstamped_frames));
    figure("onestep_disable.rx_frames_of_disabled_port", $sformatf("%0d", ptp.rx_unstamped_frames));
  endtask

  // A UDP frame that ends at byte 40, with the rest of a one-step Sync in
  // the null lanes of its last beat. The frame is no Sync, because it ends
  // before versionPTP, so it must pass unchanged. It is sent on port 0 by
  // forcing the order engine's output, which the engine still records as
  // the client side.
  localparam bit [63:0] ShortEndLastBeat = 64'h5af99e3222b0be3c;
  elt_axis_tx_t short_end_beat;

  task automatic send_short_end_frame(int round, output bit stalled_last);
    tb_ptp_recipe_t recipe;
    bit [7:0]       bytes      [$];
    bit [63:0]      data       [6];
    elt_tx_user_t   user;
    int             index;
    bit             paused;

    // Frame of 41 bytes, then the last beat as the client drives it
    recipe = base_recipe(EncapUdp, PtpSync, 16'h5E00 + round);
    recipe.truncate_to = 41;
    ptp_build(recipe, 0, bytes);
    bytes[40] = 8'h3C;
    check(bytes.size() == 41 && bytes_be(bytes, 12, 2) == 16'h0800 && bytes[14] == 8'h45 &&
          bytes[23] == 8'h11 && bytes_be(bytes, 36, 2) == 16'h013F, $sformatf(
          "41-byte UDP frame built with %0d bytes", bytes.size()));
    foreach (data[i]) begin
      data[i] = '0;
      for (int b = 0; b < 8; b++) if (8 * i + b < 41) data[i][8*b+:8] = bytes[8*i+b];
    end
    data[5] = ShortEndLastBeat;
    user = '0;
    user.frame_id = 32'h1E00_0000 | 32'(round + 1);

    // MAC stall before the last beat on odd rounds, a client pause before it
    // on rounds 2 and 3 of every four
    tx_stall_beats[0] = round[0] ? 16'h0020 : 16'h0000;
    stalled_last = 0;
    paused = 0;
    index = 0;
    @(posedge port_clk[0]);
    forever begin
      if (index == 5 && round[1] && !paused) begin
        short_end_beat <= '0;
        paused = 1;
      end else begin
        elt_axis_tx_t beat;
        beat = '0;
        beat.tvalid = 1'b1;
        beat.tdata = data[index];
        beat.tkeep = (index == 5) ? 8'h01 : 8'hFF;
        beat.tlast = index == 5;
        if (index == 0) beat.tuser = user;
        short_end_beat <= beat;
      end
      @(posedge port_clk[0]);
      if (short_end_beat.tlast && tx_mac[0].tvalid) begin
        check(tx_mac[0].tkeep == 8'h01 && tx_mac[0].tdata[7:0] == 8'h3C, $sformatf(
              "port 0 41-byte frame: last beat sent %016h, seen %016h keep %02h (byte 40 %02h)",
              short_end_beat.tdata, tx_mac[0].tdata, tx_mac[0].tkeep, tx_mac[0].tdata[7:0]));
      end
      if (short_end_beat.tvalid && tx_client_ready[0]) begin
        if (short_end_beat.tlast) break;
        index++;
      end else if (short_end_beat.tvalid && short_end_beat.tlast) begin
        stalled_last = 1;
      end
    end
    short_end_beat <= '0;
    tx_stall_beats[0] = '0;
  endtask

  task automatic test_onestep_short();
    int frames;
    int stalled;
    bit stalled_last;
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixSyncs;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = (p == 0) ? 0 : 10;
      gap_min[p] = 0;
      gap_max[p] = 3;
    end
    set_rx_ptp(4, 10, 0);
    bring_up();
    traffic(~NumPorts'(1), 1);
    short_end_beat = '0;
    force g_port[0].u_engine.tx_client = short_end_beat;
    stalled = 0;
    for (frames = 0; frames < 8; frames++) begin
      send_short_end_frame(frames, stalled_last);
      if (stalled_last) stalled++;
      repeat (1 + frames % 3) @(posedge port_clk[0]);
    end
    @(posedge port_clk[0]);
    release g_port[0].u_engine.tx_client;
    wait_ns(2000.0);
    drain();
    check(stalled >= frames / 4, $sformatf(
          "the MAC stalled the last beat in only %0d of %0d short-end frames", stalled, frames));
    closing_checks(1, "onestep_short");
    report_figures("onestep_short");
    report_one_step("onestep_short");
    figure("onestep_short.port0_frames", $sformatf("%0d", frames));
    figure("onestep_short.port0_last_beat_stalled", $sformatf("%0d", stalled));
  endtask

  // RX sideband and RX PTP records with the port oscillators off nominal
  task automatic test_rx_stamps();
    set_port_clock(0, 100.0, 0.0);
    set_port_clock(1, -100.0, 0.0);
    set_port_clock(2, 80.0, 0.8);
    set_port_clock(3, -80.0, -0.8);
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 20;
      gap_min[p] = 0;
      gap_max[p] = 8;
    end
    set_rx_ptp(4, 20, 0);
    bring_up(90.0, 50.0);
    traffic('1, 1);
    wait_ns(10_000.0);
    time_write(64'd1500, 32'd999_985_000);
    wait_step_done();
    calibrate_time();
    wait_ns(30_000.0);
    check_time_read();
    drain();
    closing_checks(1, "rx_stamps");
    check(ptp.rx_records > 0, "no RX PTP record reached the host");
    report_figures("rx_stamps");
    report_rx("rx_stamps");
  endtask

  // Event messages that end before their sequenceId give no event
  task automatic test_rx_short();
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 20;
      gap_min[p] = 0;
      gap_max[p] = 8;
    end
    set_rx_ptp(4, 30, 0);
    rx_short_pct = 50;
    bring_up(90.0, 50.0);
    traffic('1, 1);
    wait_ns(20_000.0);
    drain();
    closing_checks(1, "rx_short");
    report_figures("rx_short");
    report_rx("rx_short");
  endtask

  // The audit target with RX PTP events at the stated share
  task automatic audit_load(bit rx_udp_frames);
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    two_step_pct = 0;
    sof_decision_pct = 25;
    decision_delay_max = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      ifg_mode[p] = 1;
      gap_min[p] = 0;
      gap_max[p] = 0;
    end
    rx_udp = rx_udp_frames;
    u_mem.set_stall(30);
    u_mem.set_latency(720);
  endtask

  task automatic test_audit_rx();
    audit_load(0);
    set_rx_ptp(4, 0, 1);
    bring_up(100.0, 60.0, 16);
    traffic('1, 1);
    wait_ns(100_000.0);
    drain();
    closing_checks(1, "audit_rx");
    check(ptp.rx_records > 0, "no RX PTP record reached the host");
    report_figures("audit_rx");
    report_rx("audit_rx");
    figure("audit_rx.at_sof_decisions", $sformatf("%0d", at_sof_decisions()));
  endtask

  // Every RX frame a PTP event message: losses come back as gap records
  task automatic test_rx_flood();
    bit [31:0] lost_count;
    audit_load(0);
    set_rx_ptp(1, 0, 1);
    bring_up(100.0, 60.0, 16);
    traffic('1, 1);
    wait_ns(40_000.0);
    drain();
    closing_checks(0, "rx_flood");
    check(sb.gap_total > 0, "an RX PTP flood beyond the stated share lost nothing");
    for (int p = 0; p < NumPorts; p++) begin
      check(sb.excl_records[p] == 0, $sformatf("port %0d excluded under the RX flood", p));
    end
    read_reg(RegLostCount, lost_count);
    report_figures("rx_flood");
    report_rx("rx_flood");
    figure("rx_flood.lost_count_register", $sformatf("%0d", lost_count));
  endtask

  // Port resets in mid-frame on TX and RX, with a frame waiting to start in
  // the first cycle after each reset ends
  function automatic bit mid_frame(int p);
    case (p)
      0:
      return g_port[0].u_engine.beat_index > 0 && g_port[0].u_rx_source.beat_index > 1 &&
          g_port[0].u_rx_source.frame_beats != 0;
      1:
      return g_port[1].u_engine.beat_index > 0 && g_port[1].u_rx_source.beat_index > 1 &&
          g_port[1].u_rx_source.frame_beats != 0;
      2:
      return g_port[2].u_engine.beat_index > 0 && g_port[2].u_rx_source.beat_index > 1 &&
          g_port[2].u_rx_source.frame_beats != 0;
      default:
      return g_port[3].u_engine.beat_index > 0 && g_port[3].u_rx_source.beat_index > 1 &&
          g_port[3].u_rx_source.frame_beats != 0;
    endcase
  endfunction

  task automatic test_ptp_resets();
    int cut_frames;
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixSyncs;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 0;
      gap_max[p] = 2;
    end
    set_rx_ptp(2, 0, 1);
    rx_first_edge = '{1, 3, 1, 3};
    bring_up();
    traffic('1, 1);
    cut_frames = 0;
    for (int p = 0; p < NumPorts; p++) begin
      realtime limit;
      wait_ns(3000.0);
      limit = $realtime + 1000.0;
      while (!mid_frame(p) && $realtime < limit) @(posedge port_clk[p]);
      if (mid_frame(p)) cut_frames++;
      #(0.3);
      port_rst_n[p] = 1'b0;
      wait_ns(60.0);
      port_rst_n[p] = 1'b1;
      if (trace_stamps) $display("PORTRESET %0d released at %t", p, $realtime);
      port_locked[p] = 0;
      wait_ns(3000.0);
      check(sb.excl_records[p] > 0 && sb.excl_reason[p][ReasonPortReset], $sformatf(
            "no exclusion record with reason port reset for port %0d", p));
      wait_locked(NumPorts'(1) << p, 300.0);
      wait_ns(3000.0);
      check(sb.incl_records[p] > 0, $sformatf("no inclusion record after port %0d reset", p));
    end
    check(cut_frames == NumPorts, $sformatf(
          "only %0d of %0d resets fell in mid-frame", cut_frames, NumPorts));
    drain();
    closing_checks(0, "ptp_resets");
    ptp.check_pcap(pcap_path());
    report_figures("ptp_resets");
    report_one_step("ptp_resets");
    report_rx("ptp_resets");
    figure("ptp_resets.resets_in_mid_frame", $sformatf("%0d", cut_frames));
  endtask

  // The core reset alone under Sync and RX PTP traffic: the streams run on,
  // frames pass unchanged until the ports are enabled again, then the
  // engine and the sideband come back
  task automatic test_ptp_core_reset();
    int unchanged_before;
    speculative_pct = 50;
    ptp_tx_pct = 60;
    ptp_tx_mix = TxMixSyncs;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 0;
      gap_max[p] = 3;
    end
    set_rx_ptp(4, 10, 0);
    bring_up();
    traffic('1, 1);
    wait_ns(5000.0);

    host_on = 0;
    @(posedge clk);
    ptp.core_reset_begin($realtime);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    ptp.core_reset_end();
    for (int p = 0; p < NumPorts; p++) port_locked[p] = 0;
    unchanged_before = ptp.unstamped_frames;

    // Ports disabled by the reset: nothing is stamped or rewritten
    wait_ns(3000.0);
    check(ptp.unstamped_frames > unchanged_before,
          "no frame passed unchanged between the core reset and the port enables");
    time_write(64'd2000, 32'd100);
    wait_step_done();
    calibrate_time();
    configure_ports(60.0, 40.0);
    wait_locked('1);
    host_setup(RingBase + 64'h10_0000, 16);
    wait_ns(10_000.0);
    drain();
    closing_checks(0, "ptp_core_reset");
    ptp.check_pcap(pcap_path());
    report_figures("ptp_core_reset");
    report_one_step("ptp_core_reset");
    report_rx("ptp_core_reset");
    figure("ptp_core_reset.frames_in_flight_at_reset", $sformatf("%0d", ptp.uncertain_frames));
    figure("ptp_core_reset.tx_frames_while_disabled", $sformatf(
           "%0d", ptp.unstamped_frames - unchanged_before));
    figure("ptp_core_reset.rx_frames_while_disabled", $sformatf("%0d", ptp.rx_unstamped_frames));
  endtask

  initial begin
    wait (test_started);
    if (test_name == "ptp_core_reset") begin
      test_ptp_core_reset();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "onestep") begin
      test_onestep();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "onestep_stall") begin
      test_onestep_stall();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "onestep_rollover") begin
      test_onestep_rollover();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "onestep_disable") begin
      test_onestep_disable();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "onestep_short") begin
      test_onestep_short();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rx_stamps") begin
      test_rx_stamps();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rx_short") begin
      test_rx_short();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "audit_rx") begin
      test_audit_rx();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rx_flood") begin
      test_rx_flood();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "ptp_resets") begin
      test_ptp_resets();
      test_finished = 1;
    end
  end
