// Reference model and scoreboard for the merger testbench
package tb_merger_pkg;

  import elt_pkg::*;

  localparam longint FinePerSecond = 64'd16_000_000_000;
  localparam longint CompactLimit = 64'd1 << DeltaWidth;

  // Absolute time: 48-bit seconds and 1/16 ns within the second
  typedef struct {
    int unsigned epoch;
    longint      sec;
    longint      fine;
  } stamp_t;

  typedef struct {
    stamp_t      stamp;
    int unsigned kind;
    int unsigned port;
    bit          rx;
    bit          speculative;
    bit          unlocked;
    bit          two_step;
    bit          must_log;
    int unsigned seen;
    int unsigned order;
    longint      created_ps;
  } expected_t;

  function automatic longint event_key(int unsigned port, bit rx, int unsigned kind,
                                       logic [31:0] payload);
    return {26'd0, port[1:0], rx, kind[2:0], payload};
  endfunction

  // Later of two epochs, wrap-safe over 4 bits
  function automatic bit epoch_after(int unsigned a, int unsigned b);
    int unsigned diff = (a - b) & 4'hf;
    return diff != 0 && diff < 8;
  endfunction

  function automatic longint stamp_diff(stamp_t a, stamp_t b);
    return (a.sec - b.sec) * FinePerSecond + (a.fine - b.fine);
  endfunction

  function automatic bit stamp_equal(stamp_t a, stamp_t b);
    return a.epoch == b.epoch && a.sec == b.sec && a.fine == b.fine;
  endfunction

  function automatic string stamp_text(stamp_t s);
    return $sformatf("e%0d %0d.%0d/16", s.epoch, s.sec, s.fine);
  endfunction

  class merger_scoreboard;
    string                 name;
    bit                    has_rx;
    expected_t             expected[longint];
    int unsigned           passed;
    int unsigned           failed;
    int unsigned           generated;
    int unsigned           logged;
    int unsigned           completions;
    longint unsigned       gap_sum;
    int unsigned           gap_records;
    int unsigned           short_records;
    int unsigned           long_records;
    int unsigned           marker_records;
    int unsigned           excl_count[string];
    int unsigned           incl_count[string];
    bit                    prev_valid;
    stamp_t                prev;
    bit                    prev_is_reset;
    bit                    ready_since_prev;
    int unsigned           idle_steps;
    int unsigned           reset_gaps;
    int unsigned           reset_inclusions;
    longint                watch_sec                = -1;
    int unsigned           watch_epoch;
    bit              [1:0] rollover_epochs;
    bit                    port_open[int unsigned];

    // Port lock as the records of a port leave: steadily locked, steadily unlocked, or
    // changed within the release-to-log bound, where either flag is right
    typedef enum int {
      LockHeld,
      LockLost,
      LockChanging
    } lock_state_e;

    lock_state_e lock_state[int unsigned];
    int unsigned forced_unlocked;

    function new(string name, bit has_rx);
      this.name   = name;
      this.has_rx = has_rx;
    endfunction

    function void fail(string text);
      failed++;
      if (failed <= 20) begin
        $display("[%0t] %s FAIL: %s", $time, name, text);
      end
    endfunction

    function void add(expected_t item, logic [31:0] payload);
      longint key;
      if (item.rx && !has_rx) begin
        return;
      end
      key = event_key(item.port, item.rx, item.kind, payload);
      if (expected.exists(key)) begin
        fail($sformatf("testbench reused key %0h", key));
      end
      expected[key] = item;
      generated++;
    endfunction

    // Second and epoch after a rollover that two epochs meet at
    function void watch(longint sec, int unsigned epoch);
      watch_sec   = sec;
      watch_epoch = epoch;
    endfunction

    // Steps taken while the log was idle. Eight or more leave the epoch of the next record
    // ambiguous modulo 16, so the bench gives the true count.
    function void idle_stepped(int unsigned steps);
      idle_steps = steps;
    endfunction

    function bit epoch_moved_on(int unsigned epoch, int unsigned prev_epoch);
      return epoch_after(epoch, prev_epoch) || ((epoch - prev_epoch) & 4'hf) == (idle_steps & 4'hf);
    endfunction

    // A record dropped while the log was full may be the one an inclusion record is timed at
    function void log_full();
      ready_since_prev = 1'b0;
    endfunction

    // Log record from the merger
    function void record(logic long_rec, logic [127:0] data);
      elt_rec16_t         long_form;
      elt_rec8_t          short_form;
      stamp_t             stamp;
      int unsigned        kind;
      int unsigned        port;
      bit                 speculative;
      bit                 unlocked;
      logic        [31:0] payload;
      bit                 event_kind;
      int unsigned        stream;

      long_form  = elt_rec16_t'(data);
      short_form = elt_rec8_t'(data[63:0]);

      if (long_rec) begin
        if (long_form.size != 1'b1) fail("16-byte record with size 0");
        kind        = long_form.kind;
        port        = long_form.port;
        speculative = long_form.speculative;
        unlocked    = long_form.unlocked;
        payload     = long_form.payload;
        stamp.epoch = long_form.epoch;
        stamp.sec   = longint'({long_form.sec_high, long_form.sec_low});
        stamp.fine  = longint'(long_form.ns) * 16 + longint'(long_form.subns);
        long_records++;
        if (long_form.ns >= NsPerSec) fail("nanoseconds out of range");
      end else begin
        if (data[127:64] != '0) fail("8-byte record with upper half set");
        if (short_form.size != 1'b0) fail("8-byte record with size 1");
        if (!prev_valid) begin
          fail("8-byte record without a previous record");
          return;
        end
        kind        = short_form.kind;
        port        = short_form.port;
        speculative = short_form.speculative;
        unlocked    = short_form.unlocked;
        payload     = short_form.payload;
        stamp       = prev;
        stamp.fine  = prev.fine + longint'(short_form.delta);
        if (stamp.fine >= FinePerSecond) begin
          stamp.fine -= FinePerSecond;
          stamp.sec++;
        end
        short_records++;
      end

      event_kind = kind <= KindRxPtp;

      // Order and compaction against the previous written record. A gap or inclusion written
      // before any record carries the reset value, epoch 0 and time 0, and sets no order for
      // the next.
      if (prev_valid && !prev_is_reset) begin
        if (stamp.epoch == prev.epoch) begin
          if (stamp_diff(stamp, prev) < 0) begin
            fail($sformatf("time went back: %s after %s", stamp_text(stamp), stamp_text(prev)));
          end else begin
            passed++;
          end
          if (long_rec && event_kind && stamp_diff(stamp, prev) < CompactLimit) begin
            fail($sformatf("record at %s not compacted", stamp_text(stamp)));
          end
        end else if (!epoch_moved_on(stamp.epoch, prev.epoch)) begin
          fail($sformatf("epoch went back: %0d after %0d", stamp.epoch, prev.epoch));
        end else if (!long_rec) begin
          fail("8-byte record across an epoch change");
        end
      end else if (!long_rec) begin
        fail("first record is 8 bytes");
      end
      if (!long_rec && !event_kind) fail($sformatf("kind %0d written as 8 bytes", kind));
      if ((kind == KindGap || (kind == KindIncl && ready_since_prev && !prev_is_reset)) &&
          prev_valid) begin
        if (!stamp_equal(stamp, prev)) begin
          fail($sformatf(
               "kind %0d at %s, last record at %s", kind, stamp_text(stamp), stamp_text(prev)));
        end else begin
          passed++;
        end
      end
      if ((kind == KindGap || kind == KindIncl) && (!prev_valid || prev_is_reset)) begin
        if (stamp.epoch != 0 || stamp.sec != 0 || stamp.fine != 0) begin
          fail(
              $sformatf(
              "kind %0d before any released record at %s, not at time zero", kind, stamp_text(stamp)
              ));
        end else begin
          passed++;
        end
        if (kind == KindGap) reset_gaps++;
        if (kind == KindIncl) reset_inclusions++;
      end
      if (prev_valid && stamp.epoch != prev.epoch) begin
        idle_steps = 0;
      end
      prev_is_reset    = (kind == KindGap || kind == KindIncl) && (!prev_valid || prev_is_reset);
      prev_valid       = 1'b1;
      prev             = stamp;
      ready_since_prev = 1'b1;

      case (kind)
        KindGap: begin
          gap_records++;
          gap_sum += payload;
          if (port != 0) fail("gap record with a port");
          if (payload == 0) fail("gap record with a zero count");
        end
        KindExcl, KindIncl: begin
          // Both streams of a port are closed and opened together, by one record
          string tag = $sformatf("p%0d r%0d", port, payload[3:1]);
          marker_records++;
          if (payload[31:4] != '0) fail("marker payload upper bits set");
          if (payload[0]) fail("marker record names the RX stream");
          if (kind == KindExcl) begin
            excl_count[tag]++;
            if (!port_open.exists(port) || !port_open[port]) fail("exclusion of a closed port");
            port_open[port] = 1'b0;
          end else begin
            incl_count[tag]++;
            if (port_open.exists(port) && port_open[port]) fail("inclusion of an open port");
            port_open[port] = 1'b1;
            if (payload[3:1] != ReasonAcquired) fail("inclusion without the acquired reason");
          end
        end
        KindTxSof, KindCommit, KindAbort, KindRxPtp: begin
          // Ports start excluded and log nothing from an exclusion to the next inclusion
          if (!port_open.exists(port) || !port_open[port]) begin
            fail($sformatf(
                 "event of excluded port: kind %0d port %0d payload %0h", kind, port, payload));
          end
          match(kind, port, kind == KindRxPtp, payload, stamp, speculative, unlocked, 1'b0);
          logged++;
          if (stamp.sec == watch_sec - 1 && stamp.epoch == ((watch_epoch + 15) & 4'hf)) begin
            rollover_epochs[0] = 1'b1;
          end
          if (stamp.sec == watch_sec && stamp.epoch == watch_epoch) rollover_epochs[1] = 1'b1;
        end
        default: fail($sformatf("unknown kind %0d", kind));
      endcase
    endfunction

    // Logged once each, in this order
    function void check_in_order(longint keys[$], string what);
      foreach (keys[i]) begin
        if (!expected.exists(keys[i]) || expected[keys[i]].seen != 1) begin
          fail($sformatf("%s: event %0d of %0d not logged once", what, i, keys.size()));
          return;
        end
        if (i > 0 && expected[keys[i]].order <= expected[keys[i-1]].order) begin
          fail($sformatf("%s: event %0d logged before event %0d", what, i, i - 1));
          return;
        end
      end
      passed++;
    endfunction

    // Exclusion or inclusion records of a port with reason 3
    function int unsigned markers(bit inclusion, int unsigned port);
      string tag = $sformatf("p%0d r3", port);
      if (inclusion) return incl_count.exists(tag) ? incl_count[tag] : 0;
      return excl_count.exists(tag) ? excl_count[tag] : 0;
    endfunction

    // Log events of a port made since a time. Two-step captures are left out, because
    // they go to the completion FIFO and a gap record counts log records only.
    function int unsigned log_events_since(int unsigned port, longint since_ps);
      int unsigned n = 0;
      foreach (expected[key]) begin
        if (expected[key].port == port && !expected[key].two_step &&
            expected[key].created_ps >= since_ps) begin
          n++;
        end
      end
      return n;
    endfunction

    // Two-step completion
    function void completion(elt_ts_cpl_t cpl);
      stamp_t stamp;
      stamp.epoch = cpl.stamp.epoch;
      stamp.sec   = longint'(cpl.stamp.sec);
      stamp.fine  = longint'(cpl.stamp.ns) * 16 + longint'(cpl.stamp.subns);
      match(KindTxSof, cpl.port, 1'b0, cpl.frame_id, stamp, 1'b0, 1'b0, 1'b1);
      completions++;
    endfunction

    function void match(int unsigned kind, int unsigned port, bit rx, logic [31:0] payload,
                        stamp_t stamp, bit speculative, bit unlocked, bit is_completion);
      longint key = event_key(port, rx, kind, payload);
      if (!expected.exists(key)) begin
        fail($sformatf("record with no event: kind %0d port %0d payload %0h", kind, port, payload));
        return;
      end
      if (expected[key].seen != 0) begin
        fail($sformatf("duplicate: kind %0d port %0d payload %0h", kind, port, payload));
      end
      expected[key].seen++;
      expected[key].order = logged + completions;
      if (expected[key].two_step != is_completion) begin
        fail($sformatf("two-step event in the wrong place: payload %0h", payload));
      end
      if (!stamp_equal(expected[key].stamp, stamp)) begin
        fail($sformatf(
             "stamp of %0h: got %s expected %s",
             payload,
             stamp_text(
                 stamp
             ),
             stamp_text(
                 expected[key].stamp
             )
             ));
      end else begin
        passed++;
      end
      if (!is_completion && expected[key].speculative != speculative) begin
        fail($sformatf("speculative flag of %0h", payload));
      end
      if (!is_completion) begin
        lock_state_e lock = lock_state.exists(port) ? lock_state[port] : LockHeld;
        if (lock == LockLost && !unlocked) begin
          fail($sformatf(
               "record %0h released while port %0d was unlocked, flag clear", payload, port));
        end
        if (lock == LockHeld && expected[key].unlocked != unlocked) begin
          fail($sformatf("unlocked flag of %0h", payload));
        end
        if (lock == LockChanging && !unlocked && expected[key].unlocked) begin
          fail($sformatf("unlocked flag of %0h cleared", payload));
        end
        if (lock == LockLost && !expected[key].unlocked) forced_unlocked++;
      end
    endfunction

    // End of test: every log event once or counted, and every two-step capture completed
    // unless it may be lost
    function void finish(longint unsigned lost_count, int unsigned marker_slack);
      int unsigned missing = 0;
      int unsigned must_missing = 0;
      longint      unaccounted;
      foreach (expected[key]) begin
        if (expected[key].seen == 0) begin
          if (!expected[key].two_step) missing++;
          if (expected[key].must_log) begin
            must_missing++;
            if (must_missing <= 10) begin
              fail($sformatf(
                   "event lost: kind %0d port %0d rx %0d payload %0h at %0t",
                   expected[key].kind,
                   expected[key].port,
                   expected[key].rx,
                   key[31:0],
                   expected[key].created_ps
                   ));
            end
          end
        end
      end
      if (must_missing > 10) fail($sformatf("%0d events lost in all", must_missing));
      unaccounted = longint'(gap_sum) - longint'(missing);
      if (lost_count != gap_sum) begin
        fail($sformatf("lost_count %0d but gap records carry %0d", lost_count, gap_sum));
      end
      if (unaccounted < 0 || unaccounted > marker_slack) begin
        fail($sformatf("%0d events missing but gap records carry %0d", missing, gap_sum));
      end else begin
        passed++;
      end
      $display("%s: %0d events, %0d logged, %0d completions, %0d missing, %0d gap records (%0d)",
               name, generated, logged, completions, missing, gap_records, gap_sum);
      $display("%s: %0d 8-byte and %0d 16-byte records, %0d markers", name, short_records,
               long_records, marker_records);
      foreach (excl_count[tag]) $display("%s: exclusion %s x%0d", name, tag, excl_count[tag]);
      foreach (incl_count[tag]) $display("%s: inclusion %s x%0d", name, tag, incl_count[tag]);
    endfunction
  endclass

endpackage
