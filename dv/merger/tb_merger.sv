// Merger unit testbench: default and minimal builds side by side on one stimulus
`timescale 1ps / 1fs

module tb_merger;

  import elt_pkg::*;
  import tb_merger_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam real CoreHalfPs = 1388.8889;
  localparam real PortHalfPs = 1280.0;
  localparam longint NsFine = 16;
  localparam longint UsPs = 1_000_000;

  // Clocks and resets
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic [NumPorts-1:0] port_clk = '0;
  logic [NumPorts-1:0] port_stopped = '0;
  logic [NumPorts-1:0] event_rst_n = '1;
  real                 port_ppm          [NumPorts] = '{80.0, -60.0, 100.0, -100.0};

  always #(CoreHalfPs) clk = ~clk;

  for (genvar p = 0; p < NumPorts; p++) begin : g_clock
    initial begin
      forever begin
        #(PortHalfPs * (1.0 - port_ppm[p] * 1.0e-6));
        if (!port_stopped[p]) port_clk[p] = ~port_clk[p];
      end
    end
  end

  // Time model: PHC time relative to BaseSec, in 1/16 ns, with a list of steps
  localparam longint StartSec = 64'h0000_1234_5400 + 1023;
  localparam longint BaseSec = StartSec - 8;
  localparam longint StartNs = 999_960_000;
  localparam int unsigned FirstEpoch = 14;

  longint      step_at_ps     [$];
  longint      step_offset    [$];
  longint      phc_offset0;
  int unsigned step_count = 0;

  function automatic longint now_fine();
    return longint'($realtime * 0.016);
  endfunction

  function automatic int unsigned steps_at(longint at_ps);
    int unsigned n = 0;
    foreach (step_at_ps[i]) begin
      if (at_ps >= step_at_ps[i]) n++;
    end
    return n;
  endfunction

  function automatic longint phc_rel(longint at_ps, int unsigned steps);
    longint rel = longint'(real'(at_ps) * 0.016) + phc_offset0;
    for (int i = 0; i < steps; i++) rel += step_offset[i];
    return rel;
  endfunction

  function automatic stamp_t stamp_of(longint rel, int unsigned steps);
    stamp_t s;
    s.epoch = (FirstEpoch + steps) & 4'hf;
    s.sec   = BaseSec + rel / FinePerSecond;
    s.fine  = rel % FinePerSecond;
    return s;
  endfunction

  function automatic elt_capture_t capture_of(stamp_t s);
    elt_capture_t c;
    c.epoch = s.epoch[3:0];
    c.sec   = s.sec[9:0];
    c.ns    = 30'(s.fine / 16);
    c.subns = 4'(s.fine % 16);
    return c;
  endfunction

  // DUT inputs
  elt_tx_event_t [  NumPorts-1:0][1:0] tx_event;
  elt_capture_t  [  NumPorts-1:0]      tx_frontier;
  elt_rx_event_t [  NumPorts-1:0]      rx_event;
  elt_capture_t  [  NumPorts-1:0]      rx_frontier;
  logic          [  NumPorts-1:0]      port_acquired = '0;
  logic          [  NumPorts-1:0]      port_locked = '1;
  logic          [  NumPorts-1:0]      port_timeout = '0;
  logic          [  NumPorts-1:0]      port_in_reset = '0;
  logic          [  NumPorts-1:0]      port_enable = '0;
  logic          [EpochWidth-1:0]      phc_epoch;
  logic          [  SecWidth-1:0]      phc_sec;
  logic          [  SecWidth-1:0]      prev_sec_offset = '0;
  logic                                step_pending = 1'b0;
  logic                                log_ready = 1'b1;

  // DUT outputs
  elt_log_rec_t                        full_log;
  elt_log_rec_t                        min_log;
  elt_ts_cpl_t                         full_cpl;
  elt_ts_cpl_t                         min_cpl;
  logic          [  NumPorts-1:0]      full_port_included;
  logic          [  NumPorts-1:0]      min_port_included;
  logic          [2*NumPorts-1:0]      full_stream_included;
  logic          [2*NumPorts-1:0]      min_stream_included;
  logic          [          31:0]      full_lost;
  logic          [          31:0]      min_lost;
  logic                                full_gap;
  logic                                min_gap;

  elt_merger #(
      .Cfg(DefaultCfg)
  ) u_full (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .phc_sec        (phc_sec),
      .prev_sec_offset(prev_sec_offset),
      .step_pending   (step_pending),
      .log_rec        (full_log),
      .log_ready      (log_ready),
      .ts_cpl         (full_cpl),
      .port_included  (full_port_included),
      .stream_included(full_stream_included),
      .lost_count     (full_lost),
      .gap_written    (full_gap)
  );

  elt_merger #(
      .Cfg(MinimalCfg)
  ) u_min (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .phc_sec        (phc_sec),
      .prev_sec_offset(prev_sec_offset),
      .step_pending   (step_pending),
      .log_rec        (min_log),
      .log_ready      (log_ready),
      .ts_cpl         (min_cpl),
      .port_included  (min_port_included),
      .stream_included(min_stream_included),
      .lost_count     (min_lost),
      .gap_written    (min_gap)
  );

  merger_scoreboard sb_full;
  merger_scoreboard sb_min;

  // Trailing gap records: written within the bound of the interface specification
  gap_delay_check u_full_gap_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .log_ready (log_ready),
      .log_rec   (full_log),
      .lost_count(full_lost)
  );

  gap_delay_check u_min_gap_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .log_ready (log_ready),
      .log_rec   (min_log),
      .lost_count(min_lost)
  );

  // PHC as seen by the core
  always @(posedge clk) begin
    longint      at_ps;
    int unsigned steps;
    stamp_t      now;
    at_ps = longint'($realtime);
    steps = steps_at(at_ps);
    now   = stamp_of(phc_rel(at_ps, steps), steps);
    phc_epoch <= 4'(now.epoch);
    phc_sec   <= 48'(now.sec);
  end

  // Scoreboards watch the outputs
  int unsigned gap_pulses_full = 0;
  int unsigned gap_records_seen_full = 0;

  always @(posedge clk) begin
    if (rst_n && sb_full != null) begin
      if (!log_ready) begin
        sb_full.log_full();
        sb_min.log_full();
      end
      if (full_log.valid) sb_full.record(full_log.long_rec, full_log.data);
      if (min_log.valid) sb_min.record(min_log.long_rec, min_log.data);
      if (full_cpl.valid) sb_full.completion(full_cpl);
      if (min_cpl.valid) sb_min.completion(min_cpl);
      if (full_gap) gap_pulses_full++;
      if (full_log.valid && full_log.long_rec && full_log.data[2:0] == KindGap) begin
        gap_records_seen_full++;
      end
    end
  end

  // Port lock history. A record reaches the log within LockBound core cycles of its
  // release, so its flag is settled only where the lock has not changed for that long.
  localparam int unsigned LockBound = 64;

  int unsigned                lock_steady           [NumPorts];
  logic        [NumPorts-1:0] port_locked_seen = '1;

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts && sb_full != null; p++) begin
      if (port_locked[p] != port_locked_seen[p]) begin
        lock_steady[p] = 0;
      end else if (lock_steady[p] < LockBound) begin
        lock_steady[p]++;
      end
      if (lock_steady[p] < LockBound) begin
        sb_full.lock_state[p] = sb_full.LockChanging;
        sb_min.lock_state[p]  = sb_min.LockChanging;
      end else if (port_locked[p]) begin
        sb_full.lock_state[p] = sb_full.LockHeld;
        sb_min.lock_state[p]  = sb_min.LockHeld;
      end else begin
        sb_full.lock_state[p] = sb_full.LockLost;
        sb_min.lock_state[p]  = sb_min.LockLost;
      end
    end
    port_locked_seen <= port_locked;
  end

  // Stream state of the default build, per port
  logic [NumPorts-1:0] full_tx_queued;
  logic [NumPorts-1:0] full_rx_queued;
  logic [NumPorts-1:0] full_rx_head;

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    assign full_tx_queued[p] = u_full.g_port[p].rd_valid[0];
    assign full_rx_queued[p] = u_full.g_port[p].rd_valid[1];
    assign full_rx_head[p]   = u_full.g_port[p].u_reader.head_valid_q[1];
  end

  // Release cases that the order checks need to have seen
  int unsigned cover_fill_pop = 0;
  int unsigned cover_two_fills = 0;
  int unsigned cover_tx_held = 0;
  int unsigned cover_queue_full = 0;

  always @(posedge clk) begin
    logic [NumPorts-1:0] fill;
    if (rst_n) begin
      fill = u_full.u_release.change & ~u_full.u_release.pop;
      if (u_full.u_release.pop != '0 && fill != '0) cover_fill_pop++;
      if ($countones(fill) >= 2) cover_two_fills++;
      if (!u_full.u_output.release_enable && u_full.u_release.head_valid != '0) begin
        cover_queue_full++;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n && u_full.g_port[p].u_reader.u_premerge.gating && u_full.g_port[p].u_reader.u_premerge.tx_ready &&
          !u_full.g_port[p].u_reader.u_premerge.tx_first &&
          !u_full.g_port[p].u_reader.head_valid_q[1]) begin
        cover_tx_held++;
      end
    end
  end

  // Port 0 frontier while a stale frame passes. It must stay in a live epoch and never
  // fall within one, in either build.
  logic         watch_frontier = 1'b0;
  int unsigned  frontier_faults = 0;
  logic         full_frontier_valid_q = 1'b0;
  logic         min_frontier_valid_q = 1'b0;
  elt_capture_t full_frontier_q;
  elt_capture_t min_frontier_q;

  function automatic bit frontier_fault(logic valid, elt_capture_t now, logic last_valid,
                                        elt_capture_t last);
    if (!valid) return 1'b0;
    if (!elt_merger_pkg::epoch_live(now.epoch, phc_epoch, step_pending)) return 1'b1;
    return last_valid && now.epoch == last.epoch && elt_merger_pkg::capture_before(now, last);
  endfunction

  always @(posedge clk) begin
    logic         full_valid;
    logic         min_valid;
    elt_capture_t full_now;
    elt_capture_t min_now;
    full_valid = u_full.g_port[0].u_reader.u_premerge.gating && u_full.g_port[0].u_reader.u_premerge.frontier_valid;
    min_valid  = u_min.g_port[0].u_reader.u_premerge.gating && u_min.g_port[0].u_reader.u_premerge.frontier_valid;
    full_now = u_full.g_port[0].u_reader.u_premerge.frontier;
    min_now = u_min.g_port[0].u_reader.u_premerge.frontier;
    if (watch_frontier) begin
      if (frontier_fault(
              full_valid, full_now, full_frontier_valid_q, full_frontier_q
          ) || frontier_fault(
              min_valid, min_now, min_frontier_valid_q, min_frontier_q
          )) begin
        frontier_faults++;
      end
    end
    full_frontier_valid_q <= full_valid;
    min_frontier_valid_q  <= min_valid;
    full_frontier_q       <= full_now;
    min_frontier_q        <= min_now;
  end

  // Traffic control
  typedef enum int {
    ModeIdle,
    ModeRate,
    ModeRandom
  } mode_e;

  mode_e                      mode = ModeIdle;
  logic        [NumPorts-1:0] burst = '0;
  logic        [NumPorts-1:0] single = '0;
  logic        [NumPorts-1:0] single_two_step = '0;
  logic        [NumPorts-1:0] garbage = '0;
  logic        [NumPorts-1:0] stale_epoch = '0;
  int unsigned                stale_back = 2;
  logic        [NumPorts-1:0] quiet_rx = '0;
  logic        [NumPorts-1:0] may_lose = '0;
  logic                       global_may_lose = 1'b0;
  logic                       coarse = 1'b0;
  localparam longint CoarseFine = 64'd160;
  longint                ok_since        [NumPorts];
  logic   [NumPorts-1:0] port_ok_tb = '0;
  longint                garbage_since   [NumPorts];
  longint                egress          [NumPorts];
  longint                ingress         [NumPorts];

  function automatic bit must_log(int p);
    longint at_ps = longint'($realtime);
    return port_ok_tb[p] && at_ps - ok_since[p] >= 3 * UsPs && !may_lose[p] &&
           !global_may_lose && !garbage[p] && !stale_epoch[p];
  endfunction

  // A decision, a SOF and an RX event in one cycle, and the keys of the three
  logic   [NumPorts-1:0] triple = '0;
  longint                triple_keys       [NumPorts][3];
  bit     [NumPorts-1:0] triple_fired = '0;

  // Port stimulus
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    bit                 triple_done = 1'b0;
    int unsigned        frame_count = 0;
    int unsigned        rx_count = 0;
    int unsigned        cycle = 0;
    int unsigned        next_sof = 0;
    int unsigned        frame_index = 0;
    int unsigned        decision_at = 0;
    int unsigned        rx_at = 0;
    int unsigned        next_rx = 0;
    logic        [31:0] pending                                 [$];
    bit                 single_done = 1'b0;
    stamp_t             tx_last = '{epoch: 99, sec: 0, fine: 0};
    stamp_t             rx_last = '{epoch: 99, sec: 0, fine: 0};

    function automatic stamp_t local_stamp(longint offset);
      longint      at_ps = longint'($realtime);
      int unsigned steps = steps_at(at_ps);
      stamp_t      s;
      if (garbage[p]) begin
        longint rel = longint'(real'(at_ps - garbage_since[p]) * 0.016) + offset + 64'd2_000_000;
        s.epoch = 0;
        s.sec   = rel / FinePerSecond;
        s.fine  = rel % FinePerSecond;
        return s;
      end
      if (coarse) begin
        longint rel = phc_rel(at_ps, steps) + offset;
        s = stamp_of(rel + CoarseFine - rel % CoarseFine, steps);
      end else begin
        s = stamp_of(phc_rel(at_ps, steps) + offset, steps);
      end
      // Neither the current nor the previous epoch
      if (stale_epoch[p]) s.epoch = (s.epoch + 16 - stale_back) & 4'hf;
      return s;
    endfunction

    // A stream never goes back within an epoch, also when the grid is left
    function automatic stamp_t hold_order(stamp_t s, ref stamp_t last);
      if (s.epoch == last.epoch && stamp_diff(s, last) < 0) begin
        s = last;
      end
      last = s;
      return s;
    endfunction

    function automatic elt_tx_event_t make_tx(elt_kind_e kind, logic [31:0] frame_id, stamp_t s,
                                              bit two_step);
      elt_tx_event_t ev;
      expected_t     item;
      ev.valid         = 1'b1;
      ev.kind          = kind;
      ev.stamp         = capture_of(s);
      ev.locked        = ($urandom % 16) != 0;
      ev.speculative   = $urandom % 2;
      ev.two_step      = two_step;
      ev.frame_id      = frame_id;
      item.stamp       = s;
      item.kind        = kind;
      item.port        = p;
      item.rx          = 1'b0;
      item.speculative = ev.speculative;
      item.unlocked    = !ev.locked;
      item.two_step    = two_step;
      item.must_log    = must_log(p);
      item.seen        = 0;
      item.created_ps  = longint'($realtime);
      sb_full.add(item, frame_id);
      sb_min.add(item, frame_id);
      return ev;
    endfunction

    function automatic elt_rx_event_t make_rx(stamp_t s);
      elt_rx_event_t ev;
      expected_t     item;
      ev.valid           = 1'b1;
      ev.stamp           = capture_of(s);
      ev.locked          = ($urandom % 16) != 0;
      ev.ptp.msg_type    = 4'($urandom % 4);
      ev.ptp.reserved    = '0;
      ev.ptp.domain      = 8'(rx_count >> 16);
      ev.ptp.sequence_id = 16'(rx_count);
      rx_count++;
      item.stamp       = s;
      item.kind        = KindRxPtp;
      item.port        = p;
      item.rx          = 1'b1;
      item.speculative = 1'b0;
      item.unlocked    = !ev.locked;
      item.two_step    = 1'b0;
      item.must_log    = must_log(p);
      item.seen        = 0;
      item.created_ps  = longint'($realtime);
      sb_full.add(item, ev.ptp);
      sb_min.add(item, ev.ptp);
      return ev;
    endfunction

    always @(posedge port_clk[p]) begin
      elt_tx_event_t [ 1:0] tx_next;
      elt_rx_event_t        rx_next;
      stamp_t               tx_time;
      stamp_t               rx_time;
      bit                   sof;
      bit                   decision;
      bit                   rx;
      bit                   two_step;
      logic          [31:0] frame_id;
      bit                   now_triple;

      now_triple = 1'b0;
      tx_next    = '0;
      rx_next    = '0;
      sof        = 1'b0;
      decision   = 1'b0;
      rx         = 1'b0;
      tx_time    = hold_order(local_stamp(egress[p]), tx_last);
      rx_time    = hold_order(local_stamp(-ingress[p]), rx_last);
      cycle++;

      if (event_rst_n[p]) begin
        if (burst[p]) begin
          sof      = 1'b1;
          decision = pending.size() != 0;
        end else if (single[p]) begin
          sof         = !single_done;
          single_done = 1'b1;
        end else if (mode == ModeRate) begin
          // Minimum-size frames: 84 bytes every 10.5 port cycles
          if (cycle >= next_sof) begin
            sof = 1'b1;
            frame_index++;
            next_sof    = cycle + ((frame_index % 2) ? 10 : 11);
            decision_at = cycle + ($urandom % 10);
            if (frame_index % 4 == 0) rx_at = cycle + ($urandom % 10);
          end
          decision = cycle == decision_at && pending.size() != 0;
          rx       = cycle == rx_at;
        end else if (mode == ModeRandom) begin
          // Line rate at most: frames and decisions each at least 11 cycles apart
          sof      = cycle >= next_sof && ($urandom % 4) == 0;
          decision = cycle >= decision_at && ($urandom % 4) == 0 && pending.size() != 0;
          // An RX event per received frame at most, so never closer than a frame
          rx       = cycle >= next_rx && ($urandom % 60) == 0;
          if (rx) next_rx = cycle + 11;
          if (sof) next_sof = cycle + 11;
          if (decision) decision_at = cycle + 11;
        end
      end

      if (event_rst_n[p] && triple[p] && !triple_done && pending.size() != 0 && !quiet_rx[p]) begin
        decision = 1'b1;
        sof = 1'b1;
        rx = 1'b1;
        triple_done = 1'b1;
        triple_fired[p] = 1'b1;
        now_triple = 1'b1;
      end
      if (!triple[p]) triple_done = 1'b0;

      if (decision) begin
        elt_kind_e kind = ($urandom % 2) ? KindCommit : KindAbort;
        frame_id   = pending.pop_front();
        tx_next[0] = make_tx(kind, frame_id, tx_time, 1'b0);
        if (now_triple) triple_keys[p][0] = event_key(p, 1'b0, kind, frame_id);
      end
      if (sof) begin
        frame_id = {2'(p), 30'(frame_count)};
        two_step = (mode == ModeRandom && ($urandom % 8) == 0) || (single[p] && single_two_step[p]);
        frame_count++;
        tx_next[1] = make_tx(KindTxSof, frame_id, tx_time, two_step);
        pending.push_back(frame_id);
        if (now_triple) triple_keys[p][1] = event_key(p, 1'b0, KindTxSof, frame_id);
      end
      if (rx && !quiet_rx[p]) begin
        rx_next = make_rx(rx_time);
        if (now_triple) triple_keys[p][2] = event_key(p, 1'b1, KindRxPtp, rx_next.ptp);
      end

      if (!single[p]) single_done = 1'b0;
      tx_event[p]    <= tx_next;
      rx_event[p]    <= rx_next;
      tx_frontier[p] <= capture_of(tx_time);
      rx_frontier[p] <= capture_of(rx_time);
    end
  end

  // Port state helpers (core clock)
  task automatic set_port_ok(int p, bit ok);
    @(posedge clk);
    port_acquired[p] <= ok;
    port_ok_tb[p] = ok;
    if (ok) ok_since[p] = longint'($realtime);
  endtask

  task automatic set_port_enable(int p, bit enable);
    @(posedge clk);
    port_enable[p] <= enable;
    port_ok_tb[p] = enable;
    if (enable) ok_since[p] = longint'($realtime);
  endtask

  task automatic wait_ns(longint ns);
    #(ns * 1000);
  endtask

  // Scheduled step: pending for 2 us, then the PHC and every port change epoch together
  task automatic do_step(longint offset_fine);
    longint sec_part;
    @(posedge clk);
    step_pending <= 1'b1;
    wait_ns(2000);
    @(posedge clk);
    sec_part = offset_fine / FinePerSecond;
    if (offset_fine < 0 && offset_fine % FinePerSecond != 0) sec_part--;
    step_offset.push_back(offset_fine);
    step_at_ps.push_back(longint'($realtime) + 100);
    prev_sec_offset <= 48'(sec_part);
    step_count++;
    wait_ns(300);
    @(posedge clk);
    step_pending <= 1'b0;
  endtask

  // At the moment a port stops, its TX stream has entries queued behind the RX frontier
  // and its RX stream no event (a watermark may be in flight). Only the default build has
  // RX streams to hold TX back.
  task automatic check_queued(int p);
    quiet_rx[p] = 1'b0;
    if (!full_tx_queued[p] || full_rx_head[p]) begin
      sb_full.fail($sformatf(
                   "port %0d: TX queue %0d, RX queue %0d RX head %0d when it closed",
                   p,
                   full_tx_queued[p],
                   full_rx_queued[p],
                   full_rx_head[p]
                   ));
    end else begin
      sb_full.passed++;
    end
  endtask

  // Port reset in mid-traffic, the port excluded once with reason 2 and included once after
  // it is acquired again. With with_loss, the reset comes during a burst while the writer
  // holds a loss count.
  task automatic port_reset(int p, bit with_loss, bit with_step = 1'b0);
    int unsigned full_excl;
    int unsigned min_excl;
    int unsigned full_incl;
    int unsigned min_incl;
    string       tag = $sformatf("p%0d r2", p);
    full_excl = sb_full.excl_count.exists(tag) ? sb_full.excl_count[tag] : 0;
    min_excl = sb_min.excl_count.exists(tag) ? sb_min.excl_count[tag] : 0;
    full_incl = sb_full.markers(1'b1, p);
    min_incl = sb_min.markers(1'b1, p);
    may_lose[p] = 1'b1;
    if (with_loss) begin
      global_may_lose = 1'b1;
      burst[p] = 1'b1;
      for (int i = 0; i < 400; i++) begin
        @(posedge port_clk[p]);
        if (p == 1 && u_full.g_port[1].u_writer.loss_q[0] != '0 &&
            u_min.g_port[1].u_writer.loss_q[0] != '0) begin
          break;
        end
      end
      if (p != 1 || u_full.g_port[1].u_writer.loss_q[0] == '0 ||
          u_min.g_port[1].u_writer.loss_q[0] == '0) begin
        sb_full.fail($sformatf("port %0d: no loss count held at the reset", p));
      end
    end else begin
      quiet_rx[p] = 1'b1;
      wait_ns(1000);
      @(posedge port_clk[p]);
    end
    event_rst_n[p] <= 1'b0;
    burst[p] = 1'b0;
    @(posedge clk);
    port_in_reset[p] <= 1'b1;
    set_port_ok(p, 1'b0);
    if (!with_loss) check_queued(p);
    wait_ns(1000);
    global_may_lose = 1'b0;
    @(posedge port_clk[p]);
    garbage_since[p] = longint'($realtime);
    garbage[p] = 1'b1;
    egress[p] = longint'($urandom_range(0, 1600));
    event_rst_n[p] <= 1'b1;
    wait_ns(200);
    @(posedge clk);
    port_in_reset[p] <= 1'b0;
    wait_ns(2000);
    garbage[p] = 1'b0;
    wait_ns(300);
    if (with_step) begin
      // Acquired while a step is pending: the port must wait for the step to complete
      fork
        do_step(100 * NsFine);
      join_none
      wait_ns(500);
      set_port_ok(p, 1'b1);
      wait_ns(1000);
      if (!step_pending || full_port_included[p] || min_port_included[p]) begin
        sb_full.fail($sformatf("port %0d joined while a step was pending", p));
      end else begin
        sb_full.passed++;
      end
      wait (!step_pending);
    end else begin
      set_port_ok(p, 1'b1);
    end
    may_lose[p] = 1'b0;
    wait_ns(4000);
    if ((sb_full.excl_count.exists(
            tag
        ) ? sb_full.excl_count[tag] : 0) != full_excl + 1 || (sb_min.excl_count.exists(
            tag
        ) ? sb_min.excl_count[tag] : 0) != min_excl + 1 || sb_full.markers(
            1'b1, p
        ) != full_incl + 1 || sb_min.markers(
            1'b1, p
        ) != min_incl + 1) begin
      sb_full.fail($sformatf("port %0d reset: not excluded once and included once", p));
    end else begin
      sb_full.passed++;
    end
  endtask

  // Port 1's TX stream as its drain starts, in each build: an entry in the FIFO or the
  // head then was written before the close and must be logged in order
  logic full_drain_seen = 1'b0;
  logic min_drain_seen = 1'b0;
  logic full_drain_queued;
  logic min_drain_queued;

  always @(posedge clk) begin
    if (u_full.g_port[1].u_reader.u_premerge.state_q == 2'd3 && !full_drain_seen) begin
      full_drain_queued <= u_full.g_port[1].rd_valid[0] ||
          u_full.g_port[1].u_reader.head_valid_q[0];
    end
    if (u_min.g_port[1].u_reader.u_premerge.state_q == 2'd3 && !min_drain_seen) begin
      min_drain_queued <= u_min.g_port[1].rd_valid[0] || u_min.g_port[1].u_reader.head_valid_q[0];
    end
    full_drain_seen <= u_full.g_port[1].u_reader.u_premerge.state_q == 2'd3;
    min_drain_seen  <= u_min.g_port[1].u_reader.u_premerge.state_q == 2'd3;
  end

  // Port 1 closes while its TX SOF is queued and port 0 holds a slightly later SOF that
  // only port 1 still holds back. First the SOF waits in its head behind port 1's own RX
  // frontier, and the close is placed on an RX watermark's write, so that the RX stream
  // has a row in flight as the drain starts. Then the SOF is stamped 100 ns in the past
  // and the close is placed on its write, so that it is just visible in the FIFO as the
  // drain starts. Each trial moves the close by a core cycle.
  task automatic drain_race();
    longint early_key;
    longint late_key;
    int unsigned full_queued = 0;
    int unsigned min_queued = 0;
    for (int trial = 0; trial < 14; trial++) begin
      bit fresh_entry = trial >= 6;
      if (trial == 0 || trial == 6) begin
        for (int p = 0; p < NumPorts; p++) begin
          egress[p]  = fresh_entry && p == 1 ? -100 * NsFine : 0;
          ingress[p] = !fresh_entry && p == 1 ? 200 * NsFine : 0;
        end
        wait_ns(3000);
      end
      early_key = event_key(1, 1'b0, KindTxSof, {2'd1, 30'(g_port[1].frame_count)});
      late_key = event_key(0, 1'b0, KindTxSof, {2'd0, 30'(g_port[0].frame_count)});
      may_lose[1] = 1'b1;
      if (fresh_entry) begin
        single[0] = 1'b1;
        wait_ns(70);
        single[1] = 1'b1;
        @(posedge port_clk[1] iff u_full.g_port[1].u_writer.write_first);
        single = '0;
        repeat (trial % 4) @(posedge clk);
      end else begin
        single[1] = 1'b1;
        wait_ns(5);
        single[0] = 1'b1;
        wait_ns(20);
        single = '0;
        wait_ns(30);
        @(posedge port_clk[1] iff u_full.g_port[1].u_writer.write_rx_mark);
        repeat (trial % 3) @(posedge clk);
      end
      set_port_enable(1, 1'b0);
      wait_ns(1000);
      if (full_drain_queued) begin
        full_queued++;
        sb_full.check_in_order('{early_key, late_key}, $sformatf("drain race %0d", trial));
      end
      if (min_drain_queued) begin
        min_queued++;
        sb_min.check_in_order('{early_key, late_key}, $sformatf("drain race %0d", trial));
      end

      set_port_enable(1, 1'b1);
      set_port_ok(1, 1'b0);
      wait_ns(100);
      set_port_ok(1, 1'b1);
      may_lose[1] = 1'b0;
      wait_ns(3000);
      if (!full_port_included[1] || !min_port_included[1]) begin
        sb_full.fail($sformatf("drain race %0d: port 1 not included again", trial));
      end
    end
    $display("drain race trials with the SOF queued at the close: %0d default, %0d minimal",
             full_queued, min_queued);
    if (full_queued < 8 || min_queued < 8) begin
      sb_full.fail("too few drain race trials closed with the SOF queued");
    end
  endtask

  // Port 2 reset in mid-traffic, with its RX stream writing watermarks only. Its local time
  // runs from epoch 0 and second 0 until the port-only step lands, which is never comparable
  // with the PHC in epoch 8, nor in epoch 0 at second 597 modulo 1,024. The port must come
  // back exactly once and hold release back with its live times from then on.
  task automatic far_reset(string what);
    int unsigned full_incl;
    int unsigned min_incl;
    full_incl = sb_full.markers(1'b1, 2);
    min_incl = sb_min.markers(1'b1, 2);
    may_lose[2] = 1'b1;
    @(posedge port_clk[2]);
    event_rst_n[2] <= 1'b0;
    @(posedge clk);
    port_in_reset[2] <= 1'b1;
    set_port_ok(2, 1'b0);
    wait_ns(25);

    // Local time starts again from zero with the writer
    @(posedge port_clk[2]);
    garbage_since[2] = longint'($realtime);
    garbage[2] = 1'b1;
    g_port[2].tx_last.epoch = 99;
    g_port[2].rx_last.epoch = 99;
    event_rst_n[2] <= 1'b1;
    wait_ns(200);
    @(posedge clk);
    port_in_reset[2] <= 1'b0;
    wait_ns(2000);

    // The port-only step lands, and the port is acquired on the next marker
    @(posedge port_clk[2]);
    garbage[2] = 1'b0;
    wait_ns(40);
    set_port_ok(2, 1'b1);
    may_lose[2] = 1'b0;
    wait_ns(6000);
    if (sb_full.markers(1'b1, 2) != full_incl + 1 || sb_min.markers(1'b1, 2) != min_incl + 1 ||
        !full_port_included[2] || !min_port_included[2]) begin
      sb_full.fail($sformatf("port 2 reset in %s: not included again exactly once", what));
    end else begin
      sb_full.passed++;
    end
  endtask

  task automatic far_resets();
    longint low_sec;
    mode = ModeRate;
    quiet_rx[2] = 1'b1;
    wait_ns(3000);
    while (((FirstEpoch + step_count) & 4'hf) != 8) do_step(100 * NsFine);
    wait_ns(3000);
    far_reset("epoch 8");
    wait_ns(3000);

    // On to epoch 0, the last step taking the low seconds to 597
    while (((FirstEpoch + step_count) & 4'hf) != 15) do_step(100 * NsFine);
    low_sec = longint'(phc_sec[9:0]);
    do_step(((597 + 1024 - low_sec) % 1024) * FinePerSecond);
    wait_ns(3000);
    if (phc_epoch != 0 || phc_sec[9:0] != 10'd597) begin
      sb_full.fail($sformatf("PHC in epoch %0d second %0d", phc_epoch, phc_sec[9:0]));
    end
    far_reset("epoch 0 at second 597");
    wait_ns(3000);
    mode = ModeIdle;
    wait_ns(3000);
  endtask

  // The log drains and goes idle. Port 1 is disabled, the PHC steps back to back with no
  // traffic, and port 1 is enabled and acquired again: its inclusion record carries the
  // time of the last record, and no loss is counted. Port 2 then leaves and comes back
  // after the steps, and traffic resumes on every port.
  task automatic idle_steps(int unsigned steps);
    logic [31:0] full_idle_lost;
    logic [31:0] min_idle_lost;
    mode = ModeRate;
    wait_ns(3000);
    mode = ModeIdle;
    wait_ns(3000);
    full_idle_lost = full_lost;
    min_idle_lost  = min_lost;

    mark_markers(1'b0, 1);
    set_port_enable(1, 1'b0);
    wait_ns(1000);
    expect_markers(1'b0, 1, 1, "idle log: port 1 not excluded before the steps");
    for (int i = 0; i < steps; i++) do_step(64'd40_000_000_000 + 64'd4_321);
    sb_full.idle_stepped(steps);
    sb_min.idle_stepped(steps);
    wait_ns(1000);

    for (int p = 1; p <= 2; p++) begin
      if (p == 2) begin
        mark_markers(1'b0, p);
        set_port_enable(p, 1'b0);
        wait_ns(1000);
        expect_markers(1'b0, p, 1, $sformatf("idle log: port %0d not excluded after the steps", p));
      end
      mark_markers(1'b1, p);
      set_port_enable(p, 1'b1);
      set_port_ok(p, 1'b0);
      wait_ns(100);
      set_port_ok(p, 1'b1);
      wait_ns(4000);
      expect_markers(1'b1, p, 1, $sformatf("idle log: port %0d not included after the steps", p));
    end
    if (full_lost != full_idle_lost || min_lost != min_idle_lost) begin
      sb_full.fail($sformatf(
                   "idle log across %0d steps: %0d losses counted in the default build, %0d in the minimal",
                   steps,
                   full_lost - full_idle_lost,
                   min_lost - min_idle_lost
                   ));
    end else begin
      sb_full.passed++;
    end

    mode = ModeRate;
    wait_ns(5000);
    mode = ModeIdle;
    wait_ns(3000);
    if (full_port_included != 4'hf || min_port_included != 4'hf) begin
      sb_full.fail("idle log: ports not included at the end");
    end
  endtask

  // The log goes idle and the PHC runs on for more than a second in one epoch. Rather than
  // simulate the second, the time model moves ahead in jumps of 100 ms, each crossing at
  // most one second boundary, and the ports' frontiers follow it. No loss may be counted.
  // With early, traffic runs on into the next second, so the last record before the gap
  // lies early in its second and the gap can end one second boundary later.
  task automatic idle_gap(int unsigned gap_ms, bit early);
    logic [        31:0] full_idle_lost;
    logic [        31:0] min_idle_lost;
    logic [SecWidth-1:0] start_sec;
    start_sec = phc_sec;
    mode = ModeRate;
    if (early) begin
      while (phc_sec == start_sec) @(posedge clk);
    end
    wait_ns(3000);
    mode = ModeIdle;
    wait_ns(3000);
    full_idle_lost = full_lost;
    min_idle_lost  = min_lost;

    for (int i = 0; i < gap_ms / 100; i++) begin
      phc_offset0 += 64'd100_000_000 * NsFine;
      wait_ns(1000);
    end

    mode = ModeRate;
    wait_ns(5000);
    mode = ModeIdle;
    wait_ns(3000);
    if (full_lost != full_idle_lost || min_lost != min_idle_lost) begin
      sb_full.fail($sformatf(
                   "idle gap of %0d ms: %0d losses counted in the default build, %0d in the minimal",
                   gap_ms,
                   full_lost - full_idle_lost,
                   min_lost - min_idle_lost
                   ));
    end else begin
      sb_full.passed++;
    end
  endtask

  task automatic finish_run();
    int unsigned passes;
    int unsigned failures;
    passes   = sb_full.passed + sb_min.passed;
    failures = sb_full.failed + sb_min.failed;
    $display("%0d passed, %0d failed", passes, failures);
    if (failures != 0) $fatal(1, "tb_merger failed");
    $finish;
  endtask

  // Inclusion or exclusion records of a port in both builds, counted from a
  // mark. A wrong extra condition fails the check as well.
  int unsigned full_markers_before;
  int unsigned min_markers_before;

  task automatic mark_markers(input bit inclusion, input int unsigned port);
    full_markers_before = sb_full.markers(inclusion, port);
    min_markers_before  = sb_min.markers(inclusion, port);
  endtask

  task automatic expect_markers(input bit inclusion, input int unsigned port,
                                input int unsigned added, input string what,
                                input bit wrong = 1'b0);
    if (sb_full.markers(inclusion, port) != full_markers_before + added ||
        sb_min.markers(inclusion, port) != min_markers_before + added || wrong) begin
      sb_full.fail(what);
    end else begin
      sb_full.passed++;
    end
  endtask

  // Log buffer full, with every port allowed to lose events meanwhile
  task automatic log_full_start();
    global_may_lose = 1'b1;
    wait_ns(1000);
    @(posedge clk);
    log_ready <= 1'b0;
  endtask

  task automatic log_full_end();
    @(posedge clk);
    log_ready <= 1'b1;
    wait_ns(500);
    global_may_lose = 1'b0;
    wait_ns(2000);
  endtask

  // Main sequence
  logic [31:0] full_lost_before;
  logic [31:0] min_lost_before;
  int unsigned stale_backs[2] = '{2, 8};
  int unsigned full_gaps_before;
  int unsigned min_gaps_before;
  longint unsigned full_gap_sum_before;
  longint unsigned min_gap_sum_before;
  longint rollover_sec = 0;
  longint closed_since;
  int unsigned full_expected_lost;
  int unsigned min_expected_lost;
  int unsigned idle_step_count;
  int unsigned idle_gap_ms;

  initial begin
    sb_full = new("default", 1'b1);
    sb_min = new("minimal", 1'b0);
    phc_offset0 = (StartSec - BaseSec) * FinePerSecond + StartNs * NsFine;
    for (int p = 0; p < NumPorts; p++) begin
      egress[p]        = 100 * NsFine;
      ingress[p]       = 60 * NsFine;
      ok_since[p]      = 0;
      garbage_since[p] = 0;
    end
    tx_event    = '0;
    rx_event    = '0;
    tx_frontier = '0;
    rx_frontier = '0;

    // Reset with an edge, then acquire every port
    #1;
    rst_n = 1'b0;
    event_rst_n = '0;
    wait_ns(100);
    rst_n = 1'b1;
    event_rst_n = '1;
    port_enable = '1;
    wait_ns(300);

    // A frame before any port is acquired is lost before the first record, so its gap
    // record carries the reset time
    single[0] = 1'b1;
    wait_ns(20);
    single[0] = 1'b0;
    wait_ns(180);
    if (sb_full.reset_gaps != 1 || sb_min.reset_gaps != 1) begin
      sb_full.fail($sformatf(
                   "gap records at the reset time: %0d default, %0d minimal",
                   sb_full.reset_gaps,
                   sb_min.reset_gaps
                   ));
    end
    for (int p = 0; p < NumPorts; p++) set_port_ok(p, 1'b1);
    wait_ns(500);

    if ($test$plusargs("drain_race")) begin
      drain_race();
      sb_full.finish(full_lost, 0);
      sb_min.finish(min_lost, 0);
      finish_run();
    end

    if ($test$plusargs("far_reset")) begin
      far_resets();
      sb_full.finish(full_lost, 0);
      sb_min.finish(min_lost, 0);
      finish_run();
    end

    if ($value$plusargs("idle_gap_ms=%d", idle_gap_ms)) begin
      idle_gap(idle_gap_ms, $test$plusargs("idle_gap_early"));
      sb_full.finish(full_lost, 0);
      sb_min.finish(min_lost, 0);
      finish_run();
    end

    if ($value$plusargs("idle_steps=%d", idle_step_count)) begin
      idle_steps(idle_step_count);
      sb_full.finish(full_lost, 0);
      sb_min.finish(min_lost, 0);
      finish_run();
    end

    // Sustained rate: four ports of minimum-size frames, egress 100 ns, ingress 60 ns
    full_lost_before = full_lost;
    min_lost_before = min_lost;
    mode = ModeRate;
    wait_ns(24000);
    if (full_lost != full_lost_before || min_lost != min_lost_before) begin
      sb_full.fail($sformatf(
                   "losses at the sustained rate: %0d default, %0d minimal",
                   full_lost - full_lost_before,
                   min_lost - min_lost_before
                   ));
    end else begin
      sb_full.passed++;
    end
    if (full_stream_included != 8'hff || min_stream_included != 8'h0f) begin
      sb_full.fail($sformatf(
                   "streams not included: %b %b", full_stream_included, min_stream_included));
    end

    // At full load, a decision in the SOF cycle of the next frame with an RX event in the
    // same cycle on port 0. All three are logged, the RX event first because it is the
    // earliest, then the decision and the SOF, which share a stamp and keep their order.
    @(posedge port_clk[0]);
    triple[0] <= 1'b1;
    wait (triple_fired[0]);
    @(posedge port_clk[0]);
    triple[0] <= 1'b0;
    wait_ns(3000);
    sb_full.check_in_order('{triple_keys[0][2], triple_keys[0][0], triple_keys[0][1]},
                           "decision, SOF and RX in one cycle");
    sb_min.check_in_order('{triple_keys[0][0], triple_keys[0][1]}, "decision and SOF in one cycle");

    // Port 1 loses lock for 2 us at full load: its records released meanwhile are unlocked
    @(posedge clk);
    port_locked[1] <= 1'b0;
    wait_ns(2000);
    @(posedge clk);
    port_locked[1] <= 1'b1;
    wait_ns(500);
    if (sb_full.forced_unlocked == 0 || sb_min.forced_unlocked == 0) begin
      sb_full.fail($sformatf(
                   "no record marked unlocked by the port lock: %0d default, %0d minimal",
                   sb_full.forced_unlocked,
                   sb_min.forced_unlocked
                   ));
    end else begin
      sb_full.passed++;
    end

    // Still at full load, with stamps on a 10 ns grid so that ports tie, port 0 leaves and
    // joins again while the others run. Only port 0 may lose events.
    coarse = 1'b1;
    mark_markers(1'b1, 0);
    may_lose[0] = 1'b1;
    wait_ns(1000);
    set_port_ok(0, 1'b0);
    wait_ns(2000);
    set_port_ok(0, 1'b1);
    wait_ns(1000);
    may_lose[0] = 1'b0;
    wait_ns(3000);
    coarse = 1'b0;
    expect_markers(1'b1, 0, 1, "port 0 not included once after leaving under full load");

    // Random traffic, first with stamps on a 10 ns grid, so that streams often tie
    mode   = ModeRandom;
    coarse = 1'b1;
    wait_ns(3000);
    coarse = 1'b0;
    wait_ns(1000);

    // Log buffer full for a while
    log_full_start();
    wait_ns(3000);
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      log_ready <= $urandom % 2;
    end
    log_full_end();

    // Port 3 leaves and comes back while the log buffer is full. Its exclusion and
    // inclusion records are dropped, and neither is a lost event.
    log_full_start();
    wait_ns(500);
    set_port_ok(3, 1'b0);
    wait_ns(2000);
    set_port_ok(3, 1'b1);
    wait_ns(3000);
    log_full_end();

    // Burst beyond the envelope on port 1, faster than release, so every port may lose
    global_may_lose = 1'b1;
    wait_ns(300);
    burst[1] = 1'b1;
    wait_ns(700);
    burst[1] = 1'b0;
    wait_ns(1500);
    global_may_lose = 1'b0;
    wait_ns(1000);

    // Positive step with records in flight
    do_step(64'd24_000_000_000 + 64'd123_456);
    wait_ns(3000);

    // Two steps in a row around a second rollover: the first lands 2.4 us before a second,
    // the second (+300 ns) comes 2.3 us later, so the old epoch's stamps reach the
    // rollover and the new epoch's start just past it
    begin
      longint at;
      at = phc_rel(longint'($realtime) + 2_000_000, steps_at(longint'($realtime)));
      rollover_sec = BaseSec + at / FinePerSecond + 1;
      sb_full.watch(rollover_sec, (FirstEpoch + step_count + 2) & 4'hf);
      sb_min.watch(rollover_sec, (FirstEpoch + step_count + 2) & 4'hf);
      do_step((at / FinePerSecond + 1) * FinePerSecond - 2400 * NsFine - at);
      do_step(300 * NsFine);
    end
    wait_ns(3000);

    // Port 2 clock stops with TX entries queued and its RX stream empty, then returns with
    // new latencies. Until the timeout excludes it, its frozen frontier holds back every
    // port, so any port may lose events created in that window. The timeout leaves the
    // acquired flag set, which is stale: the port must stay out until it is acquired again,
    // and then come back exactly once.
    mark_markers(1'b1, 2);
    // Events made in the last few cycles before the stop are still in the writer's skid and
    // reach the FIFO only when the clock returns, after the exclusion
    quiet_rx[2] = 1'b1;
    wait_ns(1000);
    global_may_lose = 1'b1;
    may_lose[2] = 1'b1;
    wait_ns(30);
    @(posedge port_clk[2]);
    port_stopped[2] = 1'b1;
    // The clock-alive detector times a stopped port out 16 to 24 core cycles after its
    // last edge, so the exclusion starts while its last entries may still be crossing
    repeat (4) @(posedge clk);
    check_queued(2);
    repeat (16) @(posedge clk);
    port_timeout[2] <= 1'b1;
    wait_ns(1000);
    global_may_lose = 1'b0;
    wait_ns(2000);
    egress[2] = longint'($urandom_range(0, 1600));
    ingress[2] = longint'($urandom_range(0, 960));
    port_stopped[2] = 1'b0;
    wait_ns(500);
    @(posedge clk);
    port_timeout[2] <= 1'b0;
    wait_ns(1500);
    expect_markers(1'b1, 2, 0, "port 2 included on the acquisition from before its timeout",
                   full_port_included[2] || min_port_included[2]);
    set_port_ok(2, 1'b0);
    wait_ns(100);

    // Acquired for a few cycles only, while the port is joining
    set_port_ok(2, 1'b1);
    wait_ns(8);
    set_port_ok(2, 1'b0);
    wait_ns(200);
    set_port_ok(2, 1'b1);
    may_lose[2] = 1'b0;
    wait_ns(4000);
    expect_markers(1'b1, 2, 1, "port 2 not included exactly once after it was acquired again");

    // Negative step of 0.7 s
    do_step(-64'd11_200_000_000);
    wait_ns(3000);

    // Port 3 reset in mid-traffic with TX entries queued; its counter restarts and is
    // acquired later
    port_reset(3, 1'b0, 1'b1);

    // Port 1 disabled under traffic while still acquired. Both its streams leave with an
    // exclusion record (reason 3), log nothing more, and come back when it is enabled again.
    may_lose[1] = 1'b1;
    mark_markers(1'b0, 1);
    wait_ns(50);
    set_port_enable(1, 1'b0);
    wait_ns(3000);
    expect_markers(1'b0, 1, 1, "disabled port 1 not excluded with reason 3");
    // Enabled again on the acquisition it kept through the exclusion: that flag is stale,
    // so the port stays out until it has been acquired anew
    mark_markers(1'b1, 1);
    set_port_enable(1, 1'b1);
    wait_ns(2000);
    expect_markers(1'b1, 1, 0, "port 1 included on the acquisition from before its exclusion");
    set_port_ok(1, 1'b0);
    wait_ns(100);
    set_port_ok(1, 1'b1);
    may_lose[1] = 1'b0;
    wait_ns(4000);
    expect_markers(1'b1, 1, 1, "port 1 not included again after it was enabled");

    // Port 1 reset during a burst, while its writer still holds a loss count. The count
    // survives the reset and reaches a gap record, which the final accounting checks.
    port_reset(1, 1'b1);

    // Quiet end. A frame two epochs back, then one eight back (which compares as later
    // modulo 16), is dropped and reported alone in a gap record, and port 0's frontier
    // holds meanwhile.
    mode = ModeIdle;
    wait_ns(6000);
    foreach (stale_backs[i]) begin
      stale_back = stale_backs[i];
      full_gaps_before = sb_full.gap_records;
      min_gaps_before = sb_min.gap_records;
      full_gap_sum_before = sb_full.gap_sum;
      min_gap_sum_before = sb_min.gap_sum;
      frontier_faults = 0;
      watch_frontier = 1'b1;
      stale_epoch[0] = 1'b1;
      single[0] = 1'b1;
      wait_ns(20);
      single[0] = 1'b0;
      stale_epoch[0] = 1'b0;
      wait_ns(2000);
      watch_frontier = 1'b0;
      if (sb_full.gap_records != full_gaps_before + 1 ||
          sb_min.gap_records != min_gaps_before + 1 ||
          sb_full.gap_sum != full_gap_sum_before + 1 || sb_min.gap_sum != min_gap_sum_before + 1)
          begin
        sb_full.fail($sformatf(
                     "stale epoch %0d back: %0d gap records carrying %0d, expected one carrying 1",
                     stale_back,
                     sb_full.gap_records - full_gaps_before,
                     sb_full.gap_sum - full_gap_sum_before
                     ));
      end else begin
        sb_full.passed++;
      end
      if (frontier_faults != 0) begin
        sb_full.fail($sformatf(
                     "stale epoch %0d back: port 0 frontier dead or falling in %0d cycles",
                     stale_back,
                     frontier_faults
                     ));
      end else begin
        sb_full.passed++;
      end
    end

    // A two-step SOF and a plain SOF on port 2 while it is excluded. Both are dropped, and
    // the gap record counts only the plain one.
    set_port_ok(2, 1'b0);
    wait_ns(3000);
    full_gap_sum_before = sb_full.gap_sum;
    min_gap_sum_before = sb_min.gap_sum;
    closed_since = longint'($realtime);
    single_two_step[2] = 1'b1;
    single[2] = 1'b1;
    wait_ns(20);
    single[2] = 1'b0;
    wait_ns(100);
    single_two_step[2] = 1'b0;
    single[2] = 1'b1;
    wait_ns(20);
    single[2] = 1'b0;
    wait_ns(2000);
    full_expected_lost = sb_full.log_events_since(2, closed_since);
    min_expected_lost  = sb_min.log_events_since(2, closed_since);
    if (sb_full.gap_sum - full_gap_sum_before != full_expected_lost ||
        sb_min.gap_sum - min_gap_sum_before != min_expected_lost) begin
      sb_full.fail($sformatf(
                   "excluded port: gap records carry %0d and %0d, expected %0d and %0d",
                   sb_full.gap_sum - full_gap_sum_before,
                   sb_min.gap_sum - min_gap_sum_before,
                   full_expected_lost,
                   min_expected_lost
                   ));
    end else begin
      sb_full.passed++;
    end
    set_port_ok(2, 1'b1);
    wait_ns(4000);

    // Single frames 0.6 ms apart (8 bytes) and 1.1 ms apart (16 bytes)
    for (int i = 0; i < 3; i++) begin
      single[0] = 1'b1;
      wait_ns(20);
      single[0] = 1'b0;
      if (i == 0) wait_ns(600_000);
      if (i == 1) wait_ns(1_100_000);
    end
    wait_ns(2000);

    sb_full.finish(full_lost, 0);
    sb_min.finish(min_lost, 0);
    if (gap_pulses_full != gap_records_seen_full) begin
      sb_full.fail(
          $sformatf(
          "gap_written pulsed %0d times for %0d gap records", gap_pulses_full, gap_records_seen_full
          ));
    end
    if (sb_full.excl_count.size() == 0 || sb_full.incl_count.size() == 0) begin
      sb_full.fail("no exclusion or inclusion records");
    end
    if (!sb_full.excl_count.exists("p2 r1") || !sb_min.excl_count.exists("p2 r1")) begin
      sb_full.fail("no timeout exclusion of port 2");
    end
    if (!sb_full.excl_count.exists("p3 r2") || !sb_min.excl_count.exists("p3 r2")) begin
      sb_full.fail("no port reset exclusion of port 3");
    end
    if (sb_full.gap_records == 0 || sb_full.short_records == 0) begin
      sb_full.fail("no gap or no 8-byte records");
    end
    if (sb_full.completions == 0) sb_full.fail("no two-step completions");
    if (sb_full.reset_inclusions == 0 || sb_min.reset_inclusions == 0) begin
      sb_full.fail("no inclusion record at the reset time");
    end
    if (sb_full.rollover_epochs != 2'b11 || sb_min.rollover_epochs != 2'b11) begin
      sb_full.fail($sformatf(
                   "records either side of second %0d in two epochs: %b",
                   rollover_sec,
                   sb_full.rollover_epochs
                   ));
    end
    if (cover_fill_pop == 0 || cover_two_fills == 0 || cover_tx_held == 0 ||
        cover_queue_full == 0) begin
      sb_full.fail($sformatf(
                   "release cases not reached: fill with pop %0d, two fills %0d, TX held %0d, queue full %0d",
                   cover_fill_pop,
                   cover_two_fills,
                   cover_tx_held,
                   cover_queue_full
                   ));
    end
    $display(
        "release cases: fill with pop %0d, two fills %0d, TX held behind RX %0d, release held by a full queue %0d",
        cover_fill_pop, cover_two_fills, cover_tx_held, cover_queue_full);
    if (full_port_included != 4'hf || min_port_included != 4'hf) begin
      sb_full.fail("ports not included at the end");
    end
    $display("trailing gap records at the bound: %0d default, %0d minimal",
             u_full_gap_delay.at_bound, u_min_gap_delay.at_bound);
    if (u_full_gap_delay.late != 0 || u_min_gap_delay.late != 0) begin
      sb_full.fail(
          $sformatf(
          "gap records late: %0d default, %0d minimal", u_full_gap_delay.late, u_min_gap_delay.late
          ));
    end
    if (u_full_gap_delay.at_bound == 0 || u_min_gap_delay.at_bound == 0) begin
      sb_full.fail("no trailing gap record written at the bound");
    end

    finish_run();
  end

  // Watchdog
  initial begin
    #(5000 * UsPs);
    $fatal(1, "tb_merger timed out");
  end

endmodule
