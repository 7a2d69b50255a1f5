  // Write-back errors, an abort that opens an epoch, and random resets

  function automatic bit closure_test(string name);
    return name inside {"wb_error", "abort_epoch", "reset_random"};
  endfunction

  // ---------------------------------------------------------------------------
  // AXI traffic seen by these tests
  // ---------------------------------------------------------------------------

  localparam longint unsigned WbBeat = {WbAddr[63:4], 4'h0};

  int              closure_bursts;
  int              closure_wb_errors;
  longint unsigned closure_aw_queue  [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closure_aw_queue.delete();
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        closure_bursts++;
        closure_aw_queue.push_back(axi_req.aw.addr);
      end
      if (axi_rsp.b_valid && axi_req.b_ready && closure_aw_queue.size() > 0) begin
        if (axi_rsp.b_resp[1] && closure_aw_queue[0] == WbBeat) closure_wb_errors++;
        void'(closure_aw_queue.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Producer pointer write-back answered with SLVERR, then DECERR
  // ---------------------------------------------------------------------------

  task automatic test_wb_error();
    string          tag;
    bit      [31:0] value;
    bit      [31:0] low;
    bit      [31:0] high;
    bit      [31:0] wrptr_halted;
    bit      [31:0] wrptr_later;
    bit      [31:0] host_pointer;
    int             bursts_halted;
    int             errors_before;
    realtime        limit;
    tag = build_tag("wb_error");
    speculative_pct = 100;
    two_step_pct = 0;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 20;
      gap_max[p] = 60;
    end
    set_rx_ptp(4, 10, 0);
    u_mem.set_latency(100);
    bring_up(60.0, 40.0, 14);
    write_reg(RegIntEn, 32'(1) << StatusDmaError);
    traffic('1, 1);

    for (int round = 0; round < 2; round++) begin
      logic  [1:0] resp;
      string       name;
      resp = (round == 0) ? AxiRespSlvErr : AxiRespDecErr;
      name = (round == 0) ? "slverr" : "decerr";
      wait_ns(3000.0);

      // The next write-back fails, data bursts do not
      errors_before = closure_wb_errors;
      fail_seen = 0;
      u_mem.set_error(1, WbAddr, WbAddr + 3, resp);
      wait_dma_error(60.0);
      check(closure_wb_errors == errors_before + 1, $sformatf(
            "%s: %0d write-back errors for one failing write-back (%s)",
            tag,
            closure_wb_errors - errors_before,
            name
            ));
      check(irq === 1'b1, $sformatf("%s: irq low with DMA_ERROR set and enabled (%s)", tag, name));

      // Halted: status, failing address, nothing moves
      read_reg(RegDmaStatus, value);
      check(value[1] && value[3:2] == resp, $sformatf(
            "%s: DMA_STATUS %08h after a write-back answered %0d", tag, value, resp));
      read_reg(RegFailAddrLo, low);
      read_reg(RegFailAddrHi, high);
      check({high, low} == WbBeat && fail_seen && fail_addr == WbBeat, $sformatf(
            "%s: FAIL_ADDR %h, write-back beat at %h, first failing burst at %h",
            tag,
            {
              high, low
            },
            WbBeat,
            fail_addr
            ));
      read_reg(RegRingWrptr, wrptr_halted);
      host_pointer  = u_mem.read32(WbAddr);
      bursts_halted = closure_bursts;
      figure($sformatf("%s.%s_written_back_at_halt", tag, name), $sformatf("%08h", host_pointer));
      wait_ns(2000.0);
      read_reg(RegRingWrptr, wrptr_later);
      check(wrptr_later == wrptr_halted, $sformatf(
            "%s: RING_WRPTR moved from %08h to %08h while halted", tag, wrptr_halted, wrptr_later));
      check(closure_bursts == bursts_halted, $sformatf(
            "%s: %0d bursts issued while halted", tag, closure_bursts - bursts_halted));
      check(u_mem.read32(WbAddr) == host_pointer,
            "write-back pointer in memory changed while halted");
      check(wrptr_halted - host_pointer < 32'h8000_0000, $sformatf(
            "%s: RING_WRPTR %08h is behind the written-back pointer %08h",
            tag,
            wrptr_halted,
            host_pointer
            ));

      // Status and interrupt clear, then the restart
      u_mem.clear_error(1);
      clear_status(32'(1) << StatusDmaError);
      read_reg(RegStatus, value);
      check(!value[StatusDmaError], $sformatf("%s: DMA_ERROR still set after its W1C", tag));
      cycles(2);
      check(irq === 1'b0, $sformatf("%s: irq high after DMA_ERROR was cleared", tag));
      write_reg(RegDmaCtrl, 32'h3);

      // The write-back is sent again and catches up with the halted pointer
      limit = $realtime + 5000.0;
      while (u_mem.read32(
          WbAddr
      ) - wrptr_halted >= 32'h8000_0000 && $realtime < limit)
      wait_ns(100.0);
      figure($sformatf("%s.%s_wrptr_at_halt", tag, name), $sformatf("%08h", wrptr_halted));
      figure($sformatf("%s.%s_catch_up_ns", tag, name), $sformatf(
             "%.0f", $realtime - (limit - 5000.0)));
      check(u_mem.read32(WbAddr) - wrptr_halted < 32'h8000_0000, $sformatf(
            "%s: written-back pointer %08h still behind %08h after the restart",
            tag,
            u_mem.read32(
                WbAddr
            ),
            wrptr_halted
            ));
      read_reg(RegDmaStatus, value);
      check(value[0] && !value[1], $sformatf("%s: DMA_STATUS %08h after the restart", tag, value));
    end
    wait_ns(5000.0);
    drain();
    write_reg(RegIntEn, 0);
    figure($sformatf("%s.write_back_errors", tag), $sformatf("%0d", closure_wb_errors));
    figure($sformatf("%s.error_responses", tag), $sformatf("%0d", u_mem.error_bursts));
    check(u_mem.error_bursts == 2, $sformatf(
          "%s: %0d error responses, expected the two write-backs", tag, u_mem.error_bursts));
    check(sb.duplicates == 0, $sformatf("%s: %0d records logged twice", tag, sb.duplicates));
    closing_checks(1, tag);
    report_figures(tag);
  endtask

  // ---------------------------------------------------------------------------
  // An abort that is the first record of a new epoch
  // ---------------------------------------------------------------------------

  // Port 0 alone sends one speculative frame every 7 us and aborts each one
  // up to 6 us later. When the abort is due more than the step lead after
  // its SOF, a step requested at the SOF applies between the two, so the
  // abort opens the new epoch and must take the 16-byte form.
  localparam real AbortMarginNs = 2600.0;

  task automatic test_abort_epoch();
    string       tag;
    int unsigned aborted  [$];
    int          attempts;
    int          sofs;
    realtime     limit;
    tag = build_tag("abort_epoch");
    speculative_pct = 100;
    abort_pct = 100;
    sof_decision_pct = 0;
    two_step_pct = 0;
    decision_delay_max = 2400;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      gap_min[p] = 2800;
      gap_max[p] = 2800;
    end
    bring_up();
    traffic(4'b0001, 0);

    attempts = 0;
    while (aborted.size() < 2 && attempts < 16) begin
      int unsigned frame_id;
      longint      due_cycles;
      attempts++;
      sofs  = g_port[0].u_tx_sink.sofs;
      limit = $realtime + 20_000.0;
      while (g_port[0].u_tx_sink.sofs == sofs && $realtime < limit) @(posedge port_clk[0]);
      @(negedge port_clk[0]);
      if (g_port[0].u_engine.pending.size() != 1) continue;
      frame_id   = g_port[0].u_engine.pending[0].frame_id;
      due_cycles = g_port[0].u_engine.pending[0].due - g_port[0].u_engine.cycle;
      if (real'(due_cycles) * 2.56 > AbortMarginNs) begin
        if (aborted.size() == 0) step_request(0, 32'd700);
        else step_request(-64'sd1, 32'd999_999_400);
        aborted.push_back(frame_id);
        $display("%s: step requested after the SOF of frame %08h, abort due in %.0f ns", tag,
                 frame_id, real'(due_cycles) * 2.56);
        wait_step_done();
      end
      limit = $realtime + 10_000.0;
      while (g_port[0].u_engine.pending.size() > 0 && $realtime < limit) @(posedge port_clk[0]);
    end
    drain();
    figure($sformatf("%s.attempts", tag), $sformatf("%0d", attempts));
    figure($sformatf("%s.steps_applied", tag), $sformatf("%0d", phc.steps_applied));
    check(aborted.size() == 2, $sformatf(
          "%s: only %0d aborts were due late enough for a step", tag, aborted.size()));

    // Each such abort follows its SOF, one epoch on, and is 16 bytes
    foreach (aborted[k]) begin
      int sof_at;
      int abort_at;
      sof_at   = -1;
      abort_at = -1;
      foreach (sb.logged[j]) begin
        if (sb.logged[j].rec.port != 0 || sb.logged[j].rec.payload != aborted[k]) continue;
        if (sb.logged[j].rec.kind == KindTxSof) sof_at = j;
        if (sb.logged[j].rec.kind == KindAbort) abort_at = j;
      end
      check(sof_at >= 0 && abort_at > sof_at, $sformatf(
            "%s: frame %08h SOF at record %0d, abort at %0d", tag, aborted[k], sof_at, abort_at));
      if (sof_at < 0 || abort_at <= sof_at) continue;
      begin
        tb_logged_t entry;
        entry = sb.logged[abort_at];
        figure($sformatf("%s.abort%0d_bytes", tag, k), entry.rec.long_rec ? "16" : "8");
        check(entry.rec.long_rec, $sformatf(
              "%s: abort of frame %08h, first record of epoch %0d, is 8 bytes",
              tag,
              aborted[k],
              entry.abs_epoch
              ));
        check(
            entry.have_prev && entry.prev_epoch == sb.logged[sof_at].abs_epoch &&
              entry.abs_epoch == entry.prev_epoch + 1,
            $sformatf(
            "%s: abort of frame %08h in epoch %0d after a record of epoch %0d, its SOF in %0d",
            tag,
            aborted[k],
            entry.abs_epoch,
            entry.prev_epoch,
            sb.logged[sof_at].abs_epoch
            ));
      end
    end
    closing_checks(1, tag);
    report_figures(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Random resets of one domain at a time under full traffic
  // ---------------------------------------------------------------------------

  typedef enum int {
    ActionPortReset,
    ActionClockStop,
    ActionCoreReset
  } reset_action_e;

  typedef struct {
    reset_action_e kind;
    int            port;
  } reset_step_t;

  // Ports that went out since the segment began, with the time they went
  realtime reset_out_since           [NumPorts];
  int      injected_decisions;
  int      rx_cut_kept;
  int      rx_cut_dropped;
  int      closure_segments;
  longint  closure_missing_total;
  longint  closure_counted_total;
  int      closure_unexplained_total;

  function automatic int rx_beat_count(int p);
    case (p)
      0: return g_port[0].u_rx_source.beat_index;
      1: return g_port[1].u_rx_source.beat_index;
      2: return g_port[2].u_rx_source.beat_index;
      default: return g_port[3].u_rx_source.beat_index;
    endcase
  endfunction

  function automatic int sof_count(int p);
    case (p)
      0: return g_port[0].u_tx_sink.sofs;
      1: return g_port[1].u_tx_sink.sofs;
      2: return g_port[2].u_tx_sink.sofs;
      default: return g_port[3].u_tx_sink.sofs;
    endcase
  endfunction

  // The engine's own output is forced, because an element of a packed array
  // cannot be forced alone, and a forced value must be static
  elt_decision_t injected_value;

  task automatic force_decision(int p, bit on);
    case (p)
      0:
      if (on) force g_port[0].u_engine.decision = injected_value;
      else release g_port[0].u_engine.decision;
      1:
      if (on) force g_port[1].u_engine.decision = injected_value;
      else release g_port[1].u_engine.decision;
      2:
      if (on) force g_port[2].u_engine.decision = injected_value;
      else release g_port[2].u_engine.decision;
      default:
      if (on) force g_port[3].u_engine.decision = injected_value;
      else release g_port[3].u_engine.decision;
    endcase
  endtask

  // A random moment of traffic, then a random phase of the domain's clock
  task automatic random_phase(bit core, int p);
    wait_ns(real'($urandom_range(4000, 1000)));
    if (core) @(posedge clk);
    else @(posedge port_clk[p]);
    wait_ns(real'($urandom_range(240, 10)) / 100.0);
  endtask

  // Where a port reset falls: at a random moment, or just after the edge
  // that took an RX sequenceId beat, a decision or a SOF, or just before
  // the edge that takes the sequenceId beat
  typedef enum int {
    FallRandom,
    FallAfterSequenceBeat,
    FallBeforeSequenceBeat,
    FallAfterDecision,
    FallAfterSof
  } reset_fall_e;

  int fall_hits[5];

  function automatic bit fall_point(int p, reset_fall_e where);
    int beats_taken;
    int in_flight[$];
    case (where)
      FallAfterSequenceBeat, FallBeforeSequenceBeat: begin
        in_flight = ptp.rx_in_flight[p];
        if (in_flight.size() != 1 || !ptp.rx_frames[in_flight[0]].event_expected) return 0;
        beats_taken = rx_beat_count(p) - 1;
        return beats_taken == (ptp.rx_frames[in_flight[0]].info.udp ? 9 : 5) +
            (where == FallAfterSequenceBeat ? 1 : 0);
      end
      FallAfterDecision: begin
        case (p)
          0: return g_port[0].u_engine.decision.valid;
          1: return g_port[1].u_engine.decision.valid;
          2: return g_port[2].u_engine.decision.valid;
          default: return g_port[3].u_engine.decision.valid;
        endcase
      end
      default: return 1;
    endcase
  endfunction

  task automatic port_reset_action(int p, reset_fall_e where);
    int      in_flight   [$];
    int      beats_taken;
    int      hold;
    int      sofs;
    bit      inject;
    bit      found;
    realtime out_t;
    realtime limit;

    // The RX frame that follows the reset starts at edge 1, 2 or 3, and only
    // the one at edge 3 passes
    rx_first_edge[p] = $urandom_range(3, 1);
    if (!has_rx && where inside {FallAfterSequenceBeat, FallBeforeSequenceBeat}) where = FallRandom;
    if (where == FallRandom) begin
      random_phase(0, p);
    end else begin
      wait_ns(real'($urandom_range(4000, 1000)));
      limit = $realtime + 3000.0;
      found = 0;
      while (!found && $realtime < limit) begin
        sofs = sof_count(p);
        @(posedge port_clk[p]);
        #0.01;
        found = (where == FallAfterSof) ? sof_count(p) != sofs : fall_point(p, where);
      end
      if (found) fall_hits[int'(where)]++;
      wait_ns(real'($urandom_range(240, 10)) / 100.0);
    end
    in_flight = ptp.rx_in_flight[p];
    beats_taken = rx_beat_count(p) - 1;
    port_rst_n[p] = 1'b0;
    out_t = $realtime;
    port_locked[p] = 0;
    if (reset_out_since[p] < 0) reset_out_since[p] = out_t;
    if (trace_stamps) $display("reset_random: port %0d reset at %.2f ns", p, out_t);

    // "A frame that ends before the last byte of its sequenceId gives no
    // event", and the reset ends the frame, while "an RX event whose
    // sequenceId beat was taken at that edge" is logged or counted. So the
    // frame the reset cut keeps its event only if its sequenceId beat was
    // taken, and the model's doubt about it is settled here.
    #0.01;
    foreach (in_flight[k]) begin
      int index;
      int sequence_beat;
      bit kept;
      index = in_flight[k];
      sequence_beat = ptp.rx_frames[index].info.udp ? 9 : 5;
      kept = beats_taken > sequence_beat;
      if (ptp.rx_frames[index].event_expected) begin
        if (kept) rx_cut_kept++;
        else rx_cut_dropped++;
      end
      ptp.rx_frames[index].event_expected = ptp.rx_frames[index].event_expected && kept;
      ptp.rx_frames[index].uncertain = 0;
    end

    // "A decision offered while the port is in reset is ignored." Its frame
    // ID is one that no frame carries, so a record of it fails as unknown.
    hold   = $urandom_range(40, 6);
    inject = $urandom_range(1, 0);
    for (int edge_count = 0; edge_count < hold; edge_count++) begin
      @(posedge port_clk[p]);
      if (inject && edge_count == 3) begin
        injected_decisions++;
        injected_value.valid = 1'b1;
        injected_value.is_abort = injected_decisions[0];
        injected_value.frame_id = 32'hF000_0000 | 32'(injected_decisions);
        @(negedge port_clk[p]);
        force_decision(p, 1);
        @(posedge port_clk[p]);
        #0.01;
        check(decision[p] == injected_value, $sformatf(
              "reset_random: the decision forced in the reset of port %0d is not at its input", p));
        @(negedge port_clk[p]);
        force_decision(p, 0);
        edge_count++;
      end
    end
    wait_ns(real'($urandom_range(240, 10)) / 100.0);
    port_rst_n[p] = 1'b1;
  endtask

  task automatic clock_stop_action(int p);
    real     pause_ns;
    realtime stop_t;
    random_phase(0, p);

    // Half of the stops are shorter than the bound, half well past it
    if ($urandom_range(1, 0)) pause_ns = real'($urandom_range(60, 20));
    else pause_ns = real'($urandom_range(3000, 200));
    run_port_clock(p, 0);
    stop_t = $realtime;
    port_locked[p] = 0;
    if (reset_out_since[p] < 0) reset_out_since[p] = stop_t;
    if (trace_stamps) $display("reset_random: port %0d clock stopped at %.2f ns", p, stop_t);
    wait_ns(pause_ns);
    run_port_clock(p, 1);
    sb.blind_from[p] = stop_t;
    sb.blind_to[p]   = $realtime + DetectNs;
  endtask

  // Ports are enabled while no traffic is offered, because the enable
  // reaches the port with a latency that the specification bounds but does
  // not fix
  task automatic enable_quietly(bit [NumPorts-1:0] ports);
    realtime limit;
    traffic('0, 0);
    limit = $realtime + 20_000.0;
    for (int p = 0; p < NumPorts; p++) begin
      while (!engine_idle(p) && $realtime < limit) cycles(8);
    end
    wait_ns(300.0);
    configure_ports(30.0, 20.0);
    wait_ns(EnableSettleNs + 50.0);
    traffic(ports, 1);
  endtask

  task automatic core_reset_action();
    bit             err;
    logic    [31:0] data;
    longint         released;
    longint         accessed;
    realtime        enabled_t;
    int             port;
    int             sofs;
    realtime        limit;

    // At a random moment, or 0 to 3 port cycles after a SOF on a random port
    random_phase(1, 0);
    host_on = 0;
    while (u_apb.busy) @(posedge clk);
    if ($urandom_range(1, 0)) begin
      port  = $urandom_range(NumPorts - 1, 0);
      sofs  = sof_count(port);
      limit = $realtime + 2000.0;
      while (sof_count(port) == sofs && $realtime < limit) @(posedge port_clk[port]);
      repeat ($urandom_range(3, 0)) @(posedge port_clk[port]);
    end
    wait_ns(real'($urandom_range(240, 10)) / 100.0);
    if (trace_stamps) $display("reset_random: core reset at %.2f ns", $realtime);
    core_reset_pulse();
    released = core_cycle;
    @(posedge clk);
    u_apb.transfer(1'b0, ApbAddrWidth'(RegId), 32'h0, 4'h0, data, err, 1'b1);
    accessed = core_cycle;
    check(data == 32'h454C_5401 && !err, $sformatf(
          "reset_random: first read after the core reset returned %08h", data));
    figure("reset_random.core_first_read_cycles", $sformatf("%0d", accessed - released));
    for (int p = 0; p < NumPorts; p++) begin
      reset_out_since[p] = -1.0;
      sb.blind_from[p] = -1.0;
      sb.blind_to[p] = -1.0;
    end
    loss_windows.delete();

    // A new log, then time, then the ports. Their events are lost until
    // each is included.
    host_setup(RingBase + 64'h10_0000 * (closure_segments + 1), 16);
    time_write(64'd2000 + 64'(closure_segments), 32'd100);
    wait_step_done();
    calibrate_time();
    enable_quietly('1);
    enabled_t = $realtime;
    wait_locked('1);
    wait_included(has_rx ? 8'hFF : 8'h55, 40.0);
    for (int p = 0; p < NumPorts; p++) allow_loss(p, enabled_t, $realtime + 500.0);
  endtask

  // Every port back in the log, so that a gap record follows the last loss,
  // then drained. Missing and counted events must agree exactly.
  task automatic exact_segment_check(string tag);
    int missing;
    int uncertain;
    int unexplained;
    int first;
    wait_locked('1);
    wait_included(has_rx ? 8'hFF : 8'h55, 40.0);
    for (int p = 0; p < NumPorts; p++) begin
      if (reset_out_since[p] >= 0)
        allow_loss(p, reset_out_since[p] - SkidWindowNs, $realtime + 500.0);
      reset_out_since[p] = -1.0;
    end
    wait_ns(2000.0);
    drain();
    closure_segments++;
    missing = sb.unmatched();
    uncertain = sb.unmatched_uncertain();
    unexplained = unexplained_losses(first);
    closure_missing_total += missing;
    closure_counted_total += sb.gap_total;
    closure_unexplained_total += unexplained;
    figure($sformatf("%s.segment%0d_missing", tag, closure_segments), $sformatf("%0d", missing));
    figure($sformatf("%s.segment%0d_counted", tag, closure_segments), $sformatf("%0d", sb.gap_total
           ));
    figure($sformatf("%s.segment%0d_outside_outages", tag, closure_segments), $sformatf(
           "%0d", unexplained));
    if (missing != sb.gap_total) begin
      $display("%s: segment %0d, %0d missing, %0d counted, %0d missing outside a port outage", tag,
               closure_segments, missing, sb.gap_total, unexplained);
      foreach (sb.events[i]) begin
        if (!sb.events[i].matched && !loss_allowed(sb.events[i].port, sb.events[i].t))
          $display(
              "  outside an outage: port %0d kind %0d frame %08h at %.2f ns",
              sb.events[i].port,
              sb.events[i].kind,
              sb.events[i].frame_id,
              sb.events[i].t
          );
      end
    end
    check(uncertain == 0, $sformatf(
          "%s: segment %0d has %0d missing events the model is unsure of",
          tag,
          closure_segments,
          uncertain
          ));
    check(missing == sb.gap_total, $sformatf(
          "%s: segment %0d, %0d captured events missing from the log, gap records count %0d",
          tag,
          closure_segments,
          missing,
          sb.gap_total
          ));
    check(sb.duplicates == 0 && sb.unknown_records == 0, $sformatf(
          "%s: segment %0d, %0d duplicate and %0d unknown records",
          tag,
          closure_segments,
          sb.duplicates,
          sb.unknown_records
          ));
    closing_checks(0, $sformatf("%s.segment%0d", tag, closure_segments));
    report_figures($sformatf("%s.segment%0d", tag, closure_segments));
  endtask

  task automatic test_reset_random();
    string       tag;
    reset_step_t plan        [$];
    int          port_resets;
    int          clock_stops;
    int          core_resets;
    tag = build_tag("reset_random");
    full_load();
    two_step_pct = 5;
    abort_pct = 30;
    set_rx_ptp(4, 10, 1);
    for (int p = 0; p < NumPorts; p++) reset_out_since[p] = -1.0;

    // Two resets of every port, three clock stops and three core resets, in
    // random order
    for (int p = 0; p < NumPorts; p++) begin
      plan.push_back(reset_step_t'{ActionPortReset, p});
      plan.push_back(reset_step_t'{ActionPortReset, p});
    end
    for (int k = 0; k < 3; k++)
      plan.push_back(reset_step_t'{ActionClockStop, $urandom_range(NumPorts - 1, 0)});
    for (int k = 0; k < 3; k++) plan.push_back(reset_step_t'{ActionCoreReset, 0});
    plan.shuffle();

    bring_up(30.0, 20.0, 16);
    traffic('1, 1);
    port_resets = 0;
    clock_stops = 0;
    core_resets = 0;
    foreach (plan[k]) begin
      case (plan[k].kind)
        ActionPortReset: begin
          port_reset_action(plan[k].port, reset_fall_e'(port_resets % 5));
          port_resets++;
        end
        ActionClockStop: begin
          clock_stop_action(plan[k].port);
          clock_stops++;
        end
        default: begin
          // "Nothing is recorded until the core leaves reset and the ports
          // are enabled and reacquire", and the reset empties the log, so
          // the segment before it is judged whole first
          exact_segment_check(tag);
          traffic('1, 1);
          core_reset_action();
          core_resets++;
        end
      endcase
    end
    wait_ns(3000.0);
    exact_segment_check(tag);

    figure($sformatf("%s.port_resets", tag), $sformatf("%0d", port_resets));
    figure($sformatf("%s.clock_stops", tag), $sformatf("%0d", clock_stops));
    figure($sformatf("%s.core_resets", tag), $sformatf("%0d", core_resets));
    figure($sformatf("%s.injected_decisions", tag), $sformatf("%0d", injected_decisions));
    figure($sformatf("%s.falls_after_sequence_beat", tag), $sformatf(
           "%0d", fall_hits[int'(FallAfterSequenceBeat)]));
    figure($sformatf("%s.falls_before_sequence_beat", tag), $sformatf(
           "%0d", fall_hits[int'(FallBeforeSequenceBeat)]));
    figure($sformatf("%s.falls_after_decision", tag), $sformatf(
           "%0d", fall_hits[int'(FallAfterDecision)]));
    figure($sformatf("%s.falls_after_sof", tag), $sformatf("%0d", fall_hits[int'(FallAfterSof)]));
    figure($sformatf("%s.rx_cut_events_kept", tag), $sformatf("%0d", rx_cut_kept));
    figure($sformatf("%s.rx_cut_events_dropped", tag), $sformatf("%0d", rx_cut_dropped));
    figure($sformatf("%s.missing_events", tag), $sformatf("%0d", closure_missing_total));
    figure($sformatf("%s.counted_events", tag), $sformatf("%0d", closure_counted_total));
    figure($sformatf("%s.missing_minus_counted", tag), $sformatf(
           "%0d", closure_missing_total - closure_counted_total));
    figure($sformatf("%s.losses_outside_outages", tag), $sformatf("%0d", closure_unexplained_total
           ));
    check(
        fall_hits[int'(FallAfterDecision)] > 0 && fall_hits[int'(FallAfterSof)] > 0 &&
          (!has_rx || (fall_hits[int'(FallAfterSequenceBeat)] > 0 &&
                       fall_hits[int'(FallBeforeSequenceBeat)] > 0)),
        $sformatf("%s: a port reset missed its chosen edge", tag));
    check(port_resets + clock_stops + core_resets >= 10, $sformatf(
          "%s: only %0d resets", tag, port_resets + clock_stops + core_resets));
    check(closure_unexplained_total == 0, $sformatf(
          "%s: %0d events lost on ports that were running", tag, closure_unexplained_total));
  endtask

  initial begin
    wait (test_started);
    if (test_name == "wb_error") begin
      test_wb_error();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "abort_epoch") begin
      test_abort_epoch();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reset_random") begin
      test_reset_random();
      test_finished = 1;
    end
  end
