// Slew timing at cycle resolution, from PHC reads and PHC_STATUS reads

  function automatic bit slew_timing_test(string name);
    return name inside {"slew_timing_reach", "slew_timing_replace", "slew_timing_freq",
                        "slew_timing_edges", "slew_timing_reset", "slew_timing_step",
                        "slew_timing_stamps"};
  endfunction

  // ---------------------------------------------------------------------------
  // Trace of one round
  // ---------------------------------------------------------------------------

  typedef enum int {
    TimingSlew,
    TimingAddend,
    TimingStep,
    TimingTimeWrite
  } timing_kind_e;

  // One write that acts on time. Edges count from the round's first read,
  // and a write's edge is the one that completes it.
  typedef struct {
    timing_kind_e kind;
    int           edge_at;
    longint       offset;
    longint       extra;
    int           bound;
    int           fitted;
    longint       lump;
    string        label;
  } timing_event_t;

  // Slew timing from the specification, in core cycles after the write
  localparam int TimingPortsFirst = 85;
  localparam int TimingLead = 256;
  localparam int TimingReachIdle = 356;
  localparam int TimingReachBusy = 435;
  localparam int TimingClearBefore = 2;
  localparam int TimingFirstStep = 100;

  // Earliest edge, after its write, at which each kind of event can move time
  localparam int TimingStepEarliest = 600;
  localparam int TimingNever = -1;
  localparam int TimingQuietCycles = 300;

  localparam int TimingStatusSlack = 1;
  localparam int TimingActiveBit = 5;
  localparam int TimingBusyBit = 6;

  timing_event_t timing_events         [$];
  int            timing_read_edge      [$];
  longint        timing_read_value     [$];
  int            timing_status_edge    [$];
  bit            timing_status_active  [$];
  bit            timing_status_busy    [$];
  int            timing_edge;
  realtime       timing_start_t;
  longint        timing_addend;
  longint        timing_base;
  int            timing_rate;
  int            timing_round;
  int            timing_failed_rounds;
  int            timing_checks_before;
  string         timing_tag;

  // Timeline of the round as the specification gives it
  longint        timing_cumulative     [];
  int            timing_port_at        [];
  longint        timing_taken          [];
  int            timing_first_edge     [];
  int            timing_last_edge      [];
  int            timing_port_lost      [];
  bit            timing_natural        [];
  int            timing_double_edges;

  // Loss of the extra at the ports judged on the remainder before the
  // current cycle's increment rather than after it
  bit            timing_loss_late;

  // Cycles after a write takes effect at which it ends the ports' extra, 0
  // as we read "at once"
  int            timing_shift;
  localparam int TimingShiftMost = 8;
  int            timing_odd_rounds;
  int            timing_shift_most;
  string         timing_odd_first;

  // Figures over the test
  int            timing_reach_low;
  int            timing_reach_high;
  int            timing_reach_busy_high;
  int            timing_rounds_checked;
  int            timing_status_checked;

  function automatic string timing_signed(int value);
    return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  function automatic longint timing_wrap(longint value);
    longint result;
    result = value % NfPerSec;
    if (result < 0) result += NfPerSec;
    return result;
  endfunction

  // Signed difference of two times within the second, for gaps under half a second
  function automatic longint timing_delta(longint later, longint earlier);
    longint result;
    result = timing_wrap(later - earlier);
    if (result > NfPerSec / 2) result -= NfPerSec;
    return result;
  endfunction

  function automatic longint timing_extra_of(longint base, int rate);
    return base * longint'(rate) / 64'sd1_000_000;
  endfunction

  task automatic timing_access(bit write, int unsigned addr, bit [31:0] wdata,
                               output bit [31:0] rdata);
    slew_access(write, addr, wdata, rdata);
    timing_edge += 2;
  endtask

  task automatic timing_idle(int count);
    if (count <= 0) return;
    cycles(count);
    timing_edge += count;
  endtask

  // TIME_NS and TIME_FRAC from edge P give every increment up to edge P
  task automatic timing_time_read();
    bit [31:0] ns_word;
    bit [31:0] frac;
    int        target;
    target = timing_edge;
    timing_access(1'b0, RegTimeNs, 32'h0, ns_word);
    timing_access(1'b0, RegTimeFrac, 32'h0, frac);
    timing_read_edge.push_back(target);
    timing_read_value.push_back(longint'(ns_word[29:0]) * NfPerNs + longint'(frac));
  endtask

  task automatic timing_status_read();
    bit [31:0] value;
    int        target;
    target = timing_edge;
    timing_access(1'b0, RegPhcStatus, 32'h0, value);
    timing_status_edge.push_back(target);
    timing_status_active.push_back(value[TimingActiveBit]);
    timing_status_busy.push_back(value[TimingBusyBit]);
  endtask

  // Time reads up to the given edge, then idle cycles onto it
  task automatic timing_reads_until(int target);
    while (timing_edge + 4 <= target) timing_time_read();
    timing_idle(target - timing_edge);
  endtask

  // Time reads with the given spacing, for long runs
  task automatic timing_sparse_until(int target, int spacing);
    while (timing_edge + spacing <= target) begin
      timing_time_read();
      timing_idle(spacing - 4);
    end
    timing_reads_until(target);
  endtask

  task automatic timing_begin(string label, bit settle = 1);
    bit [31:0] value;
    timing_round++;
    timing_checks_before = checks_failed;

    // Nothing left of the round before
    for (int i = 0; i < 1000 && settle; i++) begin
      read_reg(RegPhcStatus, value);
      if (!value[TimingActiveBit] && !value[TimingBusyBit]) break;
      cycles(400);
    end
    if (settle) begin
      check(!value[TimingActiveBit] && !value[TimingBusyBit], $sformatf(
            "%s: PHC_STATUS %08h long after the round before", timing_tag, value));
      cycles(TimingQuietCycles);
    end
    timing_events.delete();
    timing_read_edge.delete();
    timing_read_value.delete();
    timing_status_edge.delete();
    timing_status_active.delete();
    timing_status_busy.delete();
    @(posedge clk);
    timing_edge = 0;
    timing_start_t = $realtime;
    timing_time_read();
    if (trace_stamps) $display("TIMING %s round %0d: %s", timing_tag, timing_round, label);
  endtask

  // Writes, each completing two edges after the current one
  task automatic timing_slew(int offset_ns, int bound = TimingReachIdle, string label = "");
    timing_event_t event_entry;
    bit     [31:0] unused;
    timing_access(1'b1, RegSlewOffset, 32'(offset_ns), unused);
    event_entry.kind = TimingSlew;
    event_entry.edge_at = timing_edge;
    event_entry.offset = longint'(offset_ns) * NfPerNs;
    event_entry.extra = timing_extra_of(timing_base, timing_rate);
    event_entry.bound = bound;
    event_entry.fitted = TimingNever;
    event_entry.lump = 0;
    event_entry.label = label;
    timing_events.push_back(event_entry);
  endtask

  task automatic timing_rate_write(bit [31:0] value);
    bit [31:0] unused;
    timing_access(1'b1, RegSlewRate, value, unused);
    timing_rate = int'(regs.mirror_of(RegSlewRate) & 32'h3FF);
  endtask

  // A frequency word or base write. The new addend is given once it has
  // been read back, and the edge where time takes it is fitted.
  task automatic timing_frequency_write(int unsigned addr, bit [31:0] value);
    timing_event_t event_entry;
    bit     [31:0] unused;
    timing_access(1'b1, addr, value, unused);
    if (addr == RegAddendInt) timing_base = regs.addend_base;
    event_entry.kind = TimingAddend;
    event_entry.edge_at = timing_edge;
    event_entry.offset = 0;
    event_entry.extra = -1;
    event_entry.bound = 0;
    event_entry.fitted = TimingNever;
    event_entry.lump = 0;
    event_entry.label = (addr == RegAddendInt) ? "base" : "word";
    timing_events.push_back(event_entry);
  endtask

  // Effective addend read back, for every addend event still without one
  task automatic timing_addend_settled();
    bit [31:0] frac;
    bit [31:0] integer_ns;
    longint    addend;
    timing_access(1'b0, RegAddendCurFrac, 32'h0, frac);
    timing_access(1'b0, RegAddendCurInt, 32'h0, integer_ns);
    addend = (longint'(integer_ns[7:0]) << 32) | longint'(frac);
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingAddend && timing_events[i].extra < 0)
        timing_events[i].extra = addend;
  endtask

  // Step of a known amount, or a time write whose step the fit finds
  task automatic timing_step_write(bit time_write, longint sec, int unsigned ns);
    timing_event_t event_entry;
    bit     [31:0] unused;
    if (time_write) begin
      timing_access(1'b1, RegSetNs, ns, unused);
      timing_access(1'b1, RegSetSecLo, sec[31:0], unused);
      timing_access(1'b1, RegSetSecHi, {16'h0, sec[47:32]}, unused);
    end else begin
      timing_access(1'b1, RegStepNs, ns, unused);
      timing_access(1'b1, RegStepSecLo, sec[31:0], unused);
      timing_access(1'b1, RegStepSecHi, {16'h0, sec[47:32]}, unused);
    end
    event_entry.kind = time_write ? TimingTimeWrite : TimingStep;
    event_entry.edge_at = timing_edge;
    event_entry.offset = time_write ? longint'(ns) * NfPerNs : sec * NfPerSec + longint'(ns) * NfPerNs;
    event_entry.extra = 0;
    event_entry.bound = 0;
    event_entry.fitted = TimingNever;
    event_entry.lump = 0;
    event_entry.label = time_write ? "time write" : "step";
    timing_events.push_back(event_entry);
  endtask

  // ---------------------------------------------------------------------------
  // Timeline
  // ---------------------------------------------------------------------------

  // Each write takes effect in the cycle that starts at the edge completing
  // it. The ports take a slew's extra from its ready cycle until a later
  // write or until floor(R / 256) is at most the extra, R being what time
  // still has to take. Time takes the ports' extra of 256 cycles before, up
  // to the remainder, and after a natural loss goes on to the end of the
  // offset. Events after upto are left out, except that every SLEW_OFFSET
  // write still ends the slew before it.
  function automatic void timing_timeline(int last, int upto);
    longint unsigned left     [];
    int              pending;
    int              in_ports;
    longint          addend;
    longint          extra;
    longint          lump;
    int              id;
    int              count;

    count = timing_events.size();
    timing_cumulative = new[last + 1];
    timing_port_at = new[last + 1];
    timing_taken = new[count];
    timing_first_edge = new[count];
    timing_last_edge = new[count];
    timing_port_lost = new[count];
    timing_natural = new[count];
    left = new[count];
    foreach (timing_events[i]) begin
      left[i] = (timing_events[i].offset < 0) ? longint'(-timing_events[i].offset) :
          timing_events[i].offset;
      timing_taken[i] = 0;
      timing_first_edge[i] = -1;
      timing_last_edge[i] = -1;
      timing_port_lost[i] = -1;
      timing_natural[i] = 0;
    end
    timing_double_edges = 0;
    pending = -1;
    in_ports = -1;
    addend = timing_addend;
    timing_cumulative[0] = 0;
    timing_port_at[0] = -1;

    for (int c = 1; c <= last; c++) begin
      longint unsigned untaken;
      int              taker;

      // Time at edge c
      lump = 0;
      for (int i = 0; i < count && i <= upto; i++) begin
        if (timing_events[i].fitted != c) continue;
        if (timing_events[i].kind == TimingAddend) addend = timing_events[i].extra;
        if (timing_events[i].kind == TimingStep || timing_events[i].kind == TimingTimeWrite)
          lump += timing_events[i].lump;
      end
      extra = 0;
      taker = -1;
      id = (c >= TimingLead) ? timing_port_at[c-TimingLead] : -1;
      if (id >= 0 && left[id] > 0) taker = id;
      for (int k = 0; k < count; k++) begin
        if (timing_events[k].kind != TimingSlew || !timing_natural[k] || left[k] == 0) continue;
        if (c < timing_port_lost[k] + TimingLead) continue;
        if (taker >= 0 && taker != k) timing_double_edges++;
        else taker = k;
      end
      untaken = (in_ports >= 0) ? left[in_ports] : 0;
      if (taker >= 0) begin
        longint unsigned part;
        part = (left[taker] < longint'(timing_events[taker].extra)) ? left[taker] :
            timing_events[taker].extra;
        left[taker] -= part;
        timing_taken[taker] += part;
        extra = (timing_events[taker].offset < 0) ? -longint'(part) : longint'(part);
        if (timing_first_edge[taker] < 0) timing_first_edge[taker] = c;
        timing_last_edge[taker] = c;
      end
      timing_cumulative[c] = timing_cumulative[c-1] + addend + extra + lump;

      // Ports in cycle c
      for (int i = 0; i < count; i++) begin
        if (timing_events[i].kind != TimingSlew || timing_events[i].edge_at + timing_shift != c)
          continue;
        if (in_ports >= 0) timing_port_lost[in_ports] = c;
        in_ports = -1;
        pending = (timing_events[i].offset != 0) ? i : -1;
      end
      if (pending >= 0 && pending <= upto && timing_events[pending].fitted == c) begin
        in_ports = pending;
        pending = -1;
      end
      if (in_ports >= 0) begin
        longint unsigned remainder;
        remainder = timing_loss_late ? ((taker == in_ports) ? untaken : left[in_ports]) :
            left[in_ports];
        if ((remainder >> 8) <= longint'(timing_events[in_ports].extra)) begin
          timing_port_lost[in_ports] = c;
          timing_natural[in_ports] = 1;
          in_ports = -1;
        end
      end
      timing_port_at[c] = in_ports;
    end
  endfunction

  // Reads that differ from the timeline, up to the given edge
  function automatic int timing_mismatches(int limit, output int first);
    int wrong;
    wrong = 0;
    first = -1;
    for (int k = 1; k < timing_read_edge.size(); k++) begin
      longint seen;
      longint expected;
      if (timing_read_edge[k] > limit) break;
      seen = timing_delta(timing_read_value[k], timing_read_value[0]);
      expected = timing_wrap(timing_cumulative[timing_read_edge[k]] - timing_cumulative[0]);
      if (timing_wrap(seen) != expected) begin
        if (first < 0) first = k;
        wrong++;
      end
    end
    return wrong;
  endfunction

  function automatic int timing_earliest(timing_event_t entry);
    case (entry.kind)
      TimingSlew: return TimingLead + 1;
      TimingAddend: return 1;
      default: return TimingStepEarliest;
    endcase
  endfunction

  // Residual of read k against the timeline, in 2^-32 ns
  function automatic longint timing_residual(int k);
    return timing_delta(timing_read_value[k], timing_read_value[0]) -
        (timing_cumulative[timing_read_edge[k]] - timing_cumulative[0]);
  endfunction

  function automatic longint timing_addend_before(int index);
    longint addend;
    addend = timing_addend;
    for (int i = 0; i < index; i++)
      if (timing_events[i].kind == TimingAddend) addend = timing_events[i].extra;
    return addend;
  endfunction

  // One event fitted with the events up to upto in the timeline, on the reads
  // up to limit. The search starts where the event first shows.
  function automatic bit timing_fit_one(int i, int upto, int limit, int last, output string why);
    int first;
    int low;
    int high;
    int best;
    int best_wrong;
    int best_first;
    bit found;

    why = "";
    timing_events[i].fitted = TimingNever;
    timing_events[i].lump = (timing_events[i].kind == TimingStep) ? timing_events[i].offset : 0;
    if (timing_events[i].kind == TimingSlew && timing_events[i].offset == 0) return 1;
    if (timing_events[i].kind == TimingAddend && timing_events[i].extra == timing_addend_before(i))
      return 1;
    timing_timeline(last, upto);
    if (timing_mismatches(limit, first) == 0) return 1;
    low = timing_read_edge[first-1] + 1;
    high = timing_read_edge[first];
    if (timing_events[i].kind == TimingSlew) begin
      low -= TimingLead;
      high -= TimingLead;
    end
    if (low <= timing_events[i].edge_at) low = timing_events[i].edge_at + 1;
    if (timing_events[i].kind != TimingSlew && timing_events[i].kind != TimingAddend) low = high;
    if (high < low) high = low;

    found = 0;
    best = low;
    best_wrong = 1 << 30;
    best_first = first;
    for (int candidate = low; candidate <= high && !found; candidate++) begin
      int wrong;
      int where;
      timing_events[i].fitted = candidate;
      if (timing_events[i].kind == TimingTimeWrite) begin
        timing_events[i].lump = 0;
        timing_timeline(last, upto);
        timing_events[i].lump = timing_residual(first);
      end
      timing_timeline(last, upto);
      wrong = timing_mismatches(limit, where);
      if (wrong == 0) found = 1;
      if (wrong < best_wrong) begin
        best_wrong = wrong;
        best = candidate;
        best_first = where;
      end
    end
    if (found) return 1;

    timing_events[i].fitted = best;
    if (timing_events[i].kind == TimingTimeWrite) begin
      timing_events[i].lump = 0;
      timing_timeline(last, upto);
      timing_events[i].lump = timing_residual(first);
    end
    timing_timeline(last, upto);
    begin
      longint residual;
      residual = (best_first >= 0) ? timing_residual(best_first) : 0;
      why = $sformatf(
          "%s %s written at edge %0d fits no edge from %0d to %0d: at edge %0d, %0d reads are wrong, the first at edge %0d by %0d/2^32 ns (%.3f extras)",
          timing_events[i].label, timing_events[i].kind.name(), timing_events[i].edge_at, low, high,
          best, best_wrong, best_first >= 0 ? timing_read_edge[best_first] : -1, residual,
          timing_events[i].extra > 0 ? real'(residual) / real'(timing_events[i].extra) : 0.0);
    end
    return 0;
  endfunction

  // Events fitted one at a time in write order, each on the reads that no
  // later event can reach, with the later ones left out. A second pass
  // refits each with all the others in place, for an event whose reads a
  // later write cut short.
  function automatic bit timing_fit(int last, output string why);
    string reason;
    int    first;
    int    count;
    count = timing_events.size();
    why = "";
    for (int i = 0; i < count; i++) begin
      int limit;
      limit = last;
      for (int j = i + 1; j < count; j++) begin
        int reach;
        if (timing_events[j].kind == TimingSlew && timing_events[j].offset == 0) continue;
        reach = timing_events[j].edge_at + timing_earliest(timing_events[j]) - 1;
        if (reach < limit) limit = reach;
      end
      void'(timing_fit_one(i, i, limit, last, reason));
    end
    timing_timeline(last, count - 1);
    if (timing_mismatches(last, first) == 0) return 1;
    for (int pass = 0; pass < 2; pass++) begin
      why = "";
      for (int i = 0; i < count; i++) begin
        if (!timing_fit_one(i, count - 1, last, last, reason) && why == "") why = reason;
      end
      timing_timeline(last, count - 1);
      if (timing_mismatches(last, first) == 0) return 1;
    end
    if (why == "")
      why = $sformatf("reads off the timeline from edge %0d by %0d/2^32 ns",
                      timing_read_edge[first], timing_residual(first));
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one round
  // ---------------------------------------------------------------------------

  // Expected slew active bit in the cycle that starts at edge P: 1, 0, or 2
  // where the specification leaves it open. Read literally, the bit is set
  // from edge E on and clear from edge L - 2, L being the edge whose
  // increment holds the last extra. Whether "the cycle after a write" and
  // "the cycle time advances" start at those edges or one later is not
  // fixed by the text, so one edge after each is left open here and the
  // exact edges are measured instead.
  function automatic int timing_active_expected(int target);
    int result;
    result = 0;
    foreach (timing_events[i]) begin
      int next;
      if (timing_events[i].kind != TimingSlew || timing_events[i].offset == 0) continue;
      if (target < timing_events[i].edge_at) continue;
      if (target < timing_events[i].edge_at + TimingStatusSlack) begin
        result = 2;
        continue;
      end
      next = -1;
      for (int j = i + 1; j < timing_events.size(); j++)
        if (timing_events[j].kind == TimingSlew) begin
          next = timing_events[j].edge_at;
          break;
        end
      if (timing_last_edge[i] >= 0) begin
        if (target < timing_last_edge[i] - TimingClearBefore - TimingStatusSlack) return 1;
        if (target < timing_last_edge[i] - TimingClearBefore) result = 2;
      end else if (next < 0 || target < next) begin
        return 1;
      end else if (target < next + TimingReachBusy) begin
        result = 2;
      end
    end
    return result;
  endfunction

  // Edges, from the write and from the last extra, between which the bit
  // was seen to change, over every round
  int timing_set_zero_latest;
  int timing_set_one_earliest;
  int timing_clear_one_latest;
  int timing_clear_zero_earliest;

  function automatic void timing_note_status();
    int first_slew;
    int last_write;
    int last_extra;
    first_slew = -1;
    last_write = -1;
    last_extra = -1;
    foreach (timing_events[i]) begin
      if (timing_events[i].kind != TimingSlew) continue;
      if (first_slew < 0) first_slew = i;
      last_write = timing_events[i].edge_at;
      if (timing_last_edge[i] > last_extra) last_extra = timing_last_edge[i];
    end
    if (first_slew < 0) return;
    foreach (timing_status_edge[k]) begin
      int since;
      since = timing_status_edge[k] - timing_events[first_slew].edge_at;
      if (timing_events[first_slew].offset != 0 && since >= 0 && since <= 8) begin
        if (!timing_status_active[k] && since > timing_set_zero_latest)
          timing_set_zero_latest = since;
        if (timing_status_active[k] && since < timing_set_one_earliest)
          timing_set_one_earliest = since;
      end
      since = timing_status_edge[k] - last_extra;
      if (last_extra > last_write && since >= -16 && since <= 16) begin
        if (timing_status_active[k] && since > timing_clear_one_latest)
          timing_clear_one_latest = since;
        if (!timing_status_active[k] && since < timing_clear_zero_earliest)
          timing_clear_zero_earliest = since;
      end
    end
  endfunction

  task automatic timing_end(string label);
    string why;
    int    last;
    bit    fitted;
    string name;

    name = $sformatf("%s round %0d (%s)", timing_tag, timing_round, label);
    last = timing_read_edge[timing_read_edge.size()-1];
    check(edges_since(timing_start_t) == timing_edge, $sformatf(
          "%s: %0d edges counted, %0d passed", name, timing_edge, edges_since(timing_start_t)));
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingAddend && timing_events[i].extra < 0)
        timing_events[i].extra = timing_addend;

    // Fit as we read the specification first: a write ends the slew the
    // ports have in the cycle it takes effect, and the ports' loss is judged
    // on the remainder after the cycle's increment. Other readings are tried
    // only to name a miss, and the rest of the round is checked on the one
    // that fits.
    fitted = 0;
    for (int shift = 0; shift <= TimingShiftMost && !fitted; shift++) begin
      for (int late = 0; late <= 1 && !fitted; late++) begin
        string other_why;
        timing_shift = shift;
        timing_loss_late = late;
        if (shift == 0 && late == 0) fitted = timing_fit(last, why);
        else fitted = timing_fit(last, other_why);
      end
    end
    if (!fitted) begin
      timing_shift = 0;
      timing_loss_late = 0;
      void'(timing_fit(last, why));
    end
    timing_timeline(last, timing_events.size() - 1);
    timing_rounds_checked++;
    check(fitted, $sformatf("%s: time follows no reading of the specification's timeline: %s",
                            name, why));
    if (fitted && (timing_shift != 0 || timing_loss_late)) begin
      timing_odd_rounds++;
      if (timing_odd_first == "") begin
        timing_odd_first = $sformatf(
            "%s fits only with a write ending the ports' extra %0d cycles after it takes effect%s",
            name, timing_shift, timing_loss_late ? " and the loss judged before the increment" : "");
        foreach (timing_events[i]) begin
          int next;
          if (timing_events[i].kind != TimingSlew || timing_events[i].fitted < 0 ||
              timing_natural[i])
            continue;
          next = -1;
          for (int j = i + 1; j < timing_events.size() && next < 0; j++)
            if (timing_events[j].kind == TimingSlew) next = timing_events[j].edge_at;
          if (next < 0) continue;
          timing_odd_first = {timing_odd_first, $sformatf(
              ": the slew written at E1 = %0d and replaced at E2 = E1 + %0d reached time at E1 + %0d, and time took it for %0d cycles, up to E2 + %0d. The ports had it from E1 + %0d, 256 cycles before time, until E2, which is %0d cycles",
              timing_events[i].edge_at, next - timing_events[i].edge_at,
              timing_events[i].fitted + TimingLead - timing_events[i].edge_at,
              timing_last_edge[i] < 0 ? 0 : timing_last_edge[i] - timing_first_edge[i] + 1,
              timing_last_edge[i] - next, timing_events[i].fitted - timing_events[i].edge_at,
              next - timing_events[i].fitted < 0 ? 0 : next - timing_events[i].fitted)};
          break;
        end
      end
      if (timing_shift > timing_shift_most) timing_shift_most = timing_shift;
    end
    check(timing_double_edges == 0, $sformatf(
          "%s: the timeline needs two extras in one edge %0d times", name, timing_double_edges));

    // Each slew against its bounds
    foreach (timing_events[i]) begin
      timing_event_t entry;
      int            next;
      entry = timing_events[i];
      if (entry.kind == TimingAddend) begin
        if (entry.extra != timing_addend_before(i) &&
            (trace_stamps || entry.fitted < 0 || entry.fitted - entry.edge_at > TimingFirstStep))
          $display("TIMING %s: %s write at %0d, addend %0h from edge %0d", name, entry.label,
                   entry.edge_at, entry.extra, entry.fitted);
        if (entry.label == "word" && entry.extra != timing_addend_before(i))
          check(entry.fitted - entry.edge_at <= TimingFirstStep, $sformatf(
                "%s: the word written at edge %0d reached the addend %0d cycles later", name,
                entry.edge_at, entry.fitted - entry.edge_at));
        continue;
      end
      if (entry.kind == TimingStep) begin
        check(entry.fitted >= 0 && entry.lump == entry.offset, $sformatf(
              "%s: step written at edge %0d moved time by %0d/2^32 ns at edge %0d, expected %0d",
              name, entry.edge_at, entry.lump, entry.fitted, entry.offset));
        continue;
      end
      if (entry.kind == TimingTimeWrite) begin
        int taken_at;
        bit whole_ns;
        taken_at = -100;
        whole_ns = 0;
        for (int j = -2; j <= 3; j++) begin
          longint phc;
          if (entry.edge_at + j < 0) continue;
          phc = timing_wrap(timing_read_value[0] + timing_cumulative[entry.edge_at+j] -
                            timing_cumulative[0]);
          if (timing_wrap(entry.offset - phc) == timing_wrap(entry.lump)) taken_at = j;
          if (timing_wrap(entry.offset - (phc / NfPerNs) * NfPerNs) == timing_wrap(entry.lump)) begin
            taken_at = j;
            whole_ns = 1;
          end
        end
        figure($sformatf("%s.round%0d_time_write_edge", timing_tag, timing_round), $sformatf(
               "E%s%s", timing_signed(taken_at), whole_ns ? ", fraction dropped" : ""));
        check(entry.fitted >= 0 && taken_at >= 0 && taken_at <= 1, $sformatf(
              "%s: the time write at edge %0d subtracted the time of edge E%s, expected E or E+1 (step %0d/2^32 ns)",
              name, entry.edge_at, timing_signed(taken_at), entry.lump));
        continue;
      end
      if (entry.offset == 0) continue;
      next = -1;
      for (int j = i + 1; j < timing_events.size(); j++)
        if (timing_events[j].kind == TimingSlew) begin
          next = timing_events[j].edge_at;
          break;
        end
      if (trace_stamps)
        $display("TIMING %s: slew %0d ns at %0d, ports from %0d to %0d, time %0d to %0d, taken %0d/2^32 ns%s",
                 name, entry.offset / NfPerNs, entry.edge_at, entry.fitted, timing_port_lost[i],
                 timing_first_edge[i], timing_last_edge[i], timing_taken[i],
                 timing_natural[i] ? ", natural end" : "");
      if (entry.fitted == TimingNever && next < 0 && last < entry.edge_at + entry.bound) continue;
      if (entry.fitted == TimingNever) begin
        check(next >= 0 && next - entry.edge_at <= entry.bound - TimingLead, $sformatf(
              "%s: the slew written at edge %0d never reached time, and the next write came %0d cycles after it",
              name, entry.edge_at, next - entry.edge_at));
        continue;
      end
      begin
        int reach;
        reach = entry.fitted + TimingLead - entry.edge_at;
        if (reach < timing_reach_low) timing_reach_low = reach;
        if (entry.bound == TimingReachIdle && reach > timing_reach_high) timing_reach_high = reach;
        if (entry.bound == TimingReachBusy && reach > timing_reach_busy_high)
          timing_reach_busy_high = reach;
        check(reach >= TimingPortsFirst + TimingLead && reach <= entry.bound, $sformatf(
              "%s: the slew written at edge %0d reached time %0d cycles later, expected %0d to %0d",
              name, entry.edge_at, reach, TimingPortsFirst + TimingLead, entry.bound));
      end
    end

    // Slew active bit
    foreach (timing_status_edge[k]) begin
      int expected;
      expected = timing_active_expected(timing_status_edge[k]);
      if (expected == 2) continue;
      timing_status_checked++;
      check(timing_status_active[k] == expected[0], $sformatf(
            "%s: slew active bit %0b in the cycle of edge %0d, expected %0d", name,
            timing_status_active[k], timing_status_edge[k], expected));
    end
    timing_note_status();
    if (checks_failed > timing_checks_before) begin
      if (timing_failed_rounds < 2 || $test$plusargs("timing_dump")) timing_dump(name);
      timing_failed_rounds++;
    end
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingAddend) timing_addend = timing_events[i].extra;
  endtask

  // Reads of the first failing round, with their residuals
  task automatic timing_dump(string name);
    $display("TIMING dump of %s", name);
    foreach (timing_events[i])
      $display("TIMING   event %0d %s %s at %0d, offset %0d, extra %0d, fitted %0d, lump %0d, time %0d..%0d",
               i, timing_events[i].kind.name(), timing_events[i].label, timing_events[i].edge_at,
               timing_events[i].offset, timing_events[i].extra, timing_events[i].fitted,
               timing_events[i].lump, timing_first_edge[i], timing_last_edge[i]);
    for (int k = 1; k < timing_read_edge.size(); k++) begin
      longint step;
      longint expected;
      step = timing_delta(timing_read_value[k], timing_read_value[k-1]);
      expected = timing_cumulative[timing_read_edge[k]] - timing_cumulative[timing_read_edge[k-1]];
      if (step != expected || k < 3 ||
          step != longint'(timing_read_edge[k] - timing_read_edge[k-1]) * timing_addend)
        $display("TIMING   read at %0d: +%0d, timeline +%0d, off %0d, %0d past the addend",
                 timing_read_edge[k], step, expected, step - expected,
                 step - longint'(timing_read_edge[k] - timing_read_edge[k-1]) * timing_addend);
    end
    foreach (timing_status_edge[k])
      $display("TIMING   status at %0d: active %0b busy %0b", timing_status_edge[k],
               timing_status_active[k], timing_status_busy[k]);
  endtask

  // Cycles after a write by which its slew shows in the reads, past the
  // bound so that a late slew is seen and named
  function automatic int timing_show_bound(int index);
    return ((timing_events[index].bound > TimingReachBusy) ? timing_events[index].bound :
        TimingReachBusy) + 8;
  endfunction

  // Reads until every slew written so far can have reached time
  task automatic timing_show_all();
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingSlew)
        timing_reads_until(timing_events[i].edge_at + timing_show_bound(i) > timing_edge ?
                           timing_events[i].edge_at + timing_show_bound(i) : timing_edge);
  endtask

  // Reads until the timeline has no extra left, and 300 edges more
  task automatic timing_run_out(int spacing = 4);
    string why;
    int    last;
    int    end_edge;
    timing_show_all();
    last = timing_read_edge[timing_read_edge.size()-1];
    void'(timing_fit(last, why));
    end_edge = timing_last_extra(last + 400_000);
    if (end_edge < timing_edge) end_edge = timing_edge;
    end_edge += TimingQuietCycles;
    if (spacing > 4) timing_sparse_until(end_edge - 2 * TimingQuietCycles, spacing);
    timing_reads_until(end_edge);
  endtask

  // Last edge at which the timeline has time take an extra
  function automatic int timing_last_extra(int horizon);
    int result;
    timing_timeline(horizon, timing_events.size() - 1);
    result = -1;
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingSlew && timing_last_edge[i] > result)
        result = timing_last_edge[i];
    return result;
  endfunction

  // Status polled every second edge across the clear of the slew active
  // bit, from 12 edges before it, on the parity given
  task automatic timing_poll_clear(int parity, int spacing = 64);
    string why;
    int    last;
    int    clear_edge;
    timing_show_all();
    last = timing_read_edge[timing_read_edge.size()-1];
    void'(timing_fit(last, why));
    clear_edge = timing_last_extra(last + 400_000) - TimingClearBefore;
    if (clear_edge < 0) return;
    timing_sparse_until(clear_edge - 12 - 64, spacing);
    timing_reads_until(clear_edge - 12 + parity);
    while (timing_edge <= clear_edge + 8) timing_status_read();
  endtask

  // Start of a register-only test: no traffic, time in the middle of a second
  task automatic timing_setup(string tag);
    bit [31:0] frac;
    bit [31:0] integer_ns;
    timing_tag = tag;
    timing_round = 0;
    timing_failed_rounds = 0;
    timing_reach_low = 1 << 30;
    timing_reach_high = 0;
    timing_reach_busy_high = 0;
    timing_rounds_checked = 0;
    timing_status_checked = 0;
    timing_odd_rounds = 0;
    timing_shift_most = 0;
    timing_odd_first = "";
    timing_shift = 0;
    timing_loss_late = 0;
    timing_set_zero_latest = -100;
    timing_set_one_earliest = 100;
    timing_clear_one_latest = -100;
    timing_clear_zero_earliest = 100;
    reset_all();
    time_write(64'd1000, 32'd250_000_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    timing_base = regs.addend_base;
    timing_rate = 100;
    timing_rate_write(500);
    read_reg(RegAddendCurFrac, frac);
    read_reg(RegAddendCurInt, integer_ns);
    timing_addend = (longint'(integer_ns[7:0]) << 32) | longint'(frac);
    check(timing_addend == AddendNominal, $sformatf("%s: ADDEND_CUR %0h at the start", tag,
                                                   timing_addend));
    cycles(200);
  endtask

  task automatic timing_figures();
    figure($sformatf("%s.rounds_off_reading", timing_tag), $sformatf("%0d", timing_odd_rounds));
    if (timing_odd_rounds > 0)
      figure($sformatf("%s.replaced_extra_kept_late_cycles", timing_tag), $sformatf(
             "%0d", timing_shift_most));
    check(timing_odd_rounds == 0, $sformatf(
          "%s: %0d rounds do not follow the specification as read, for example %s", timing_tag,
          timing_odd_rounds, timing_odd_first));
    if (timing_set_one_earliest < 100 && timing_set_zero_latest > -100)
      figure($sformatf("%s.active_set", timing_tag), $sformatf(
             "0 read at E%s, 1 read at E%s", timing_signed(timing_set_zero_latest),
             timing_signed(timing_set_one_earliest)));
    if (timing_clear_zero_earliest < 100)
      figure($sformatf("%s.active_clear", timing_tag), $sformatf(
             "1 read at L%s, 0 read at L%s", timing_signed(timing_clear_one_latest),
             timing_signed(timing_clear_zero_earliest)));
    check(timing_set_zero_latest < timing_set_one_earliest &&
          timing_clear_one_latest < timing_clear_zero_earliest, $sformatf(
          "%s: the slew active bit does not change at one fixed edge from the write (0 up to E%s, 1 from E%s) or from the last extra (1 up to L%s, 0 from L%s)",
          timing_tag, timing_signed(timing_set_zero_latest), timing_signed(timing_set_one_earliest),
          timing_signed(timing_clear_one_latest), timing_signed(timing_clear_zero_earliest)));
    figure($sformatf("%s.rounds", timing_tag), $sformatf("%0d", timing_rounds_checked));
    figure($sformatf("%s.failed_rounds", timing_tag), $sformatf("%0d", timing_failed_rounds));
    figure($sformatf("%s.status_reads_checked", timing_tag), $sformatf("%0d",
                                                                       timing_status_checked));
    if (timing_reach_high > 0)
      figure($sformatf("%s.reach_cycles", timing_tag), $sformatf("%0d to %0d", timing_reach_low,
                                                                timing_reach_high));
    if (timing_reach_busy_high > 0)
      figure($sformatf("%s.reach_busy_most", timing_tag), $sformatf("%0d",
                                                                    timing_reach_busy_high));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  localparam int TimingFirstWrite = 40;

  // Lone slews with the rate unit idle, each run to its end. The status is
  // read in the cycle after each write and every second cycle across the
  // clear, on alternate parities.
  task automatic test_timing_reach(string tag);
    int offsets[6] = '{1, -1, 3, -7, 2, -2};
    timing_setup(tag);
    foreach (offsets[k]) begin
      timing_begin($sformatf("lone slew of %0d ns", offsets[k]));
      timing_reads_until(TimingFirstWrite - 2);
      timing_status_read();
      timing_slew(offsets[k]);
      timing_idle(k % 2);
      timing_status_read();
      timing_status_read();
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end($sformatf("lone slew of %0d ns", offsets[k]));
    end
    timing_figures();
  endtask

  // A slew of +1 ns replaced by one of -1 ns at every point of its life: in
  // its computation, as the ports get it, in the lead, while time takes it,
  // around the cycle the ports lose it and in time's last cycles
  task automatic test_timing_replace(string tag);
    int gaps[$];
    int run_gaps[23] = '{120, 180, 250, 254, 255, 256, 257, 258, 300, 340, 341, 343, 344, 345, 346,
                         350, 356, 357, 400, 500, 600, 700, 800};
    int end_gaps[15] = '{850, 900, 1000, 1040, 1058, 1060, 1062, 1063, 1064, 1065, 1066, 1067,
                         1070, 1100, 1200};
    int spacings[5] = '{90, 100, 120, 150, 86};
    for (int g = 2; g <= 12; g++) gaps.push_back(g);
    for (int g = 40; g <= 80; g += 20) gaps.push_back(g);
    for (int g = 82; g <= 104; g++) gaps.push_back(g);
    foreach (run_gaps[k]) gaps.push_back(run_gaps[k]);
    for (int g = 802; g <= 818; g++) gaps.push_back(g);
    foreach (end_gaps[k]) gaps.push_back(end_gaps[k]);
    timing_setup(tag);
    foreach (gaps[k]) begin
      int first_edge;
      timing_begin($sformatf("replaced after %0d cycles", gaps[k]));
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(1);
      first_edge = timing_edge;
      timing_reads_until(first_edge + gaps[k] - 2);
      timing_slew(-1);
      timing_status_read();
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end($sformatf("replaced after %0d cycles", gaps[k]));
    end

    // Three or four slews ended within one lead, in alternate directions
    foreach (spacings[k]) begin
      int spacing;
      int target;
      spacing = spacings[k];
      timing_begin($sformatf("writes %0d cycles apart", spacing));
      timing_reads_until(TimingFirstWrite - 2);
      for (int w = 0; w < 5; w++) begin
        timing_slew((w % 2 == 0) ? 1 : -1);
        target = timing_edge;
        if (w < 4) timing_reads_until(target + spacing + 2 * (w % 2) - 2);
      end
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end($sformatf("writes %0d cycles apart", spacing));
    end
    timing_figures();
  endtask

  // SLEW_OFFSET written 0 to 500 cycles after a FREQ_ADJ or ADDEND_INT
  // write. The rate unit busy bit, read just before the slew write, picks
  // the bound: 435 cycles while a frequency job runs, 356 once it is idle.
  typedef enum int {
    TimingWordSame,
    TimingBaseSame,
    TimingWordChanged,
    TimingBaseChanged
  } timing_frequency_e;

  localparam longint TimingBaseMoved = AddendNominal + 64'sd100_000;
  localparam int TimingWordMoved = 32'h000A_0000;

  task automatic timing_frequency_round(timing_frequency_e kind, int idle, int sign);
    bit [31:0] word;
    bit        busy;
    int        written;
    string     label;
    label = $sformatf("%s, slew %0d cycles after", kind.name(), idle);
    timing_begin(label);
    timing_reads_until(TimingFirstWrite - 4);
    case (kind)
      TimingWordSame: begin
        // Words 1 and 2 differ, but neither moves the addend
        word = (regs.mirror_of(RegFreqAdj) == 32'd1) ? 32'd2 : 32'd1;
        timing_frequency_write(RegFreqAdj, word);
      end
      TimingWordChanged: begin
        word = (regs.mirror_of(RegFreqAdj) == 32'(TimingWordMoved)) ? 32'd0 : 32'(TimingWordMoved);
        timing_frequency_write(RegFreqAdj, word);
      end
      TimingBaseSame: begin
        timing_idle(2);
        timing_frequency_write(RegAddendInt, 32'(regs.addend_base >> 32));
      end
      default: begin
        longint base;
        bit [31:0] unused;
        base = (regs.addend_base == TimingBaseMoved) ? AddendNominal : TimingBaseMoved;
        timing_access(1'b1, RegAddendFrac, base[31:0], unused);
        timing_frequency_write(RegAddendInt, 32'(base >> 32));
      end
    endcase
    written = timing_edge;
    // A read in the cycle after the write does not show the job yet, so
    // the job is taken to be under way for a slew written within 4 cycles
    busy = 1;
    if (idle >= 4) begin
      timing_reads_until(written + idle - 2);
      timing_status_read();
      busy = timing_status_busy[timing_status_busy.size()-1];
    end else begin
      timing_idle(idle);
    end
    timing_slew(sign, busy ? TimingReachBusy : TimingReachIdle, busy ? "busy" : "idle");
    timing_run_out();
    timing_addend_settled();
    timing_end(label);
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingSlew && timing_events[i].fitted >= 0)
        figure($sformatf("%s.%s_%0d_reach", timing_tag, kind.name(), idle), $sformatf(
               "%0d%s", timing_events[i].fitted + TimingLead - timing_events[i].edge_at,
               busy ? " busy" : ""));
  endtask

  // A frequency write after the slew write, before its extra is ready: the
  // slew is computed again after the word and must not be lost
  task automatic timing_restart_round(int idle, int sign);
    bit [31:0] word;
    int        written;
    string     label;
    label = $sformatf("word written %0d cycles after the slew", idle);
    timing_begin(label);
    timing_reads_until(TimingFirstWrite - 2);
    timing_slew(sign, 1000, "restarted");
    written = timing_edge;
    timing_reads_until(written + idle);
    word = (regs.mirror_of(RegFreqAdj) == 32'd1) ? 32'd2 : 32'd1;
    timing_frequency_write(RegFreqAdj, word);
    timing_run_out();
    timing_addend_settled();
    timing_end(label);
    foreach (timing_events[i])
      if (timing_events[i].kind == TimingSlew && timing_events[i].fitted >= 0)
        figure($sformatf("%s.restart_%0d_reach", timing_tag, idle), $sformatf(
               "%0d", timing_events[i].fitted + TimingLead - timing_events[i].edge_at));
  endtask

  task automatic test_timing_freq(string tag);
    int idles[$];
    int short_idles[10] = '{0, 2, 10, 50, 76, 80, 90, 120, 300, 500};
    int long_idles[7] = '{110, 130, 160, 200, 300, 400, 500};
    int restart_idles[10] = '{0, 2, 10, 40, 70, 80, 84, 86, 90, 100};
    for (int i = 0; i <= 12; i++) idles.push_back(i);
    for (int i = 20; i <= 60; i += 20) idles.push_back(i);
    for (int i = 64; i <= 100; i += 2) idles.push_back(i);
    foreach (long_idles[k]) idles.push_back(long_idles[k]);
    timing_setup(tag);
    foreach (idles[k]) timing_frequency_round(TimingWordSame, idles[k], (k % 2 == 0) ? 1 : -1);
    foreach (short_idles[k]) timing_frequency_round(TimingBaseSame, short_idles[k], 1);
    foreach (short_idles[k]) timing_frequency_round(TimingWordChanged, short_idles[k], -1);
    foreach (short_idles[k]) timing_frequency_round(TimingBaseChanged, short_idles[k], 1);
    foreach (restart_idles[k]) timing_restart_round(restart_idles[k], 1);
    timing_figures();
  endtask

  // Zero writes, the largest offsets, the rate bounds and rate or base
  // writes while a slew runs
  task automatic test_timing_edges(string tag);
    bit [31:0] value;
    int        target;
    int        zero_gaps[8] = '{20, 60, 90, 200, 600, 806, 812, 1000};
    bit [31:0] largest[2] = '{32'h7FFF_FFFF, 32'h8000_0000};
    bit [31:0] rates[3] = '{32'd0, 32'd1023, 32'd501};
    timing_setup(tag);

    // A zero write with no slew starts none
    timing_begin("zero write alone");
    timing_reads_until(TimingFirstWrite - 2);
    timing_slew(0);
    timing_status_read();
    timing_reads_until(timing_edge + 600);
    timing_end("zero write alone");

    // A zero write ends a slew in its computation, lead, run or last cycles
    foreach (zero_gaps[k]) begin
      string label;
      label = $sformatf("zero write %0d cycles after", zero_gaps[k]);
      timing_begin(label);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(1);
      target = timing_edge;
      timing_reads_until(target + zero_gaps[k] - 2);
      timing_slew(0);
      timing_status_read();
      if (zero_gaps[k] < TimingPortsFirst) begin
        int cleared;
        cleared = -1;
        timing_idle(k % 2);
        while (timing_edge < target + zero_gaps[k] + 120) begin
          timing_status_read();
          if (cleared < 0 && !timing_status_active[timing_status_active.size()-1])
            cleared = timing_status_edge[timing_status_edge.size()-1] - target - zero_gaps[k];
        end
        figure($sformatf("%s.cancel_%0d_clear_seen", tag, zero_gaps[k]), $sformatf(
               "E%s", timing_signed(cleared)));
      end
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end(label);
    end

    // The largest offsets both ways, ended by a zero write
    foreach (largest[k]) begin
      string label;
      label = $sformatf("offset %08h", largest[k]);
      timing_begin(label);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(int'(largest[k]));
      target = timing_edge;
      timing_reads_until(target + 3000);
      timing_slew(0);
      timing_status_read();
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end(label);
    end

    // Rate bounds: 0 is kept as 1 and 1023 or 501 as 500
    foreach (rates[k]) begin
      string label;
      bit [31:0] rate;
      rate = rates[k];
      label = $sformatf("SLEW_RATE written %0d", rate);
      timing_begin(label);
      timing_rate_write(rate);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(1);
      timing_status_read();
      timing_poll_clear(0, 256);
      timing_run_out(256);
      timing_end(label);
      read_reg(RegSlewRate, value);
      check(value == ((rate == 0) ? 1 : 500), $sformatf("%s: SLEW_RATE written %0d reads %0d", tag,
                                                        rate, value));
    end

    // Rate writes while a slew is computed and while it runs leave it as it
    // is, and the next slew takes the rate of its own write
    timing_begin("rate writes under a slew");
    timing_rate_write(500);
    timing_reads_until(TimingFirstWrite - 2);
    timing_slew(2);
    target = timing_edge;
    timing_reads_until(target + 40);
    timing_rate_write(100);
    timing_reads_until(target + 600);
    timing_rate_write(250);
    timing_reads_until(target + 1200);
    timing_slew(-1);
    timing_poll_clear(1);
    timing_run_out();
    timing_end("rate writes under a slew");
    timing_rate_write(500);

    // A base write while the slew runs leaves its extra as it is
    timing_begin("base write under a running slew");
    timing_reads_until(TimingFirstWrite - 2);
    timing_slew(2);
    target = timing_edge;
    timing_reads_until(target + 600);
    timing_access(1'b1, RegAddendFrac, TimingBaseMoved[31:0], value);
    timing_frequency_write(RegAddendInt, 32'(TimingBaseMoved >> 32));
    timing_run_out();
    timing_addend_settled();
    timing_end("base write under a running slew");

    // A base write while the extra is computed restarts the computation,
    // which then takes the new base
    timing_begin("base write under a slew's computation");
    timing_reads_until(TimingFirstWrite - 2);
    timing_slew(2, 1000, "base restart");
    target = timing_edge;
    timing_reads_until(target + 30);
    timing_access(1'b1, RegAddendFrac, AddendNominal[31:0], value);
    timing_frequency_write(RegAddendInt, 32'(AddendNominal >> 32));
    timing_events[0].extra = timing_extra_of(timing_base, timing_rate);
    timing_run_out();
    timing_addend_settled();
    timing_end("base write under a slew's computation");
    timing_figures();
  endtask

  // A core reset in a slew's computation, lead and run. Everything is reset:
  // time takes no more of the slew, SLEW_RATE is 100 again and a slew written
  // while the rate unit computes the word after the reset has the 435-cycle
  // bound.
  task automatic test_timing_reset(string tag);
    bit [31:0] value;
    int        target;
    int        reset_gaps[4] = '{30, 200, 600, 2000};
    timing_setup(tag);
    foreach (reset_gaps[k]) begin
      string label;
      label = $sformatf("core reset %0d cycles after", reset_gaps[k]);
      timing_begin(label);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(5);
      target = timing_edge;
      timing_reads_until(target + reset_gaps[k]);
      timing_end(label);

      reset_all();
      timing_base = AddendNominal;
      timing_addend = AddendNominal;
      timing_rate = 100;
      timing_begin({label, ", after it"}, 0);
      timing_status_read();
      check(!timing_status_active[0] && timing_status_busy[0], $sformatf(
            "%s: PHC_STATUS slew active %0b, rate unit busy %0b just after the core reset", tag,
            timing_status_active[0], timing_status_busy[0]));
      timing_access(1'b0, RegSlewRate, 32'h0, value);
      check(value == 100, $sformatf("%s: SLEW_RATE %0d after the core reset", tag, value));
      timing_slew(-1, TimingReachBusy, "after reset");
      timing_status_read();
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end({label, ", after it"});

      // Back to the test's time and rate
      time_write(64'd1000, 32'd250_000_000);
      wait_step_done();
      calibrate_time();
      timing_rate_write(500);
      cycles(200);
    end
    timing_figures();
  endtask

  // Steps and a time write in the middle of slews. The specification does
  // not say what a step does to a slew: we expect the slew to go on as
  // before, because steps move the phase and not the rate.
  task automatic test_timing_step(string tag);
    int target;
    int step_gaps[6] = '{20, 200, 600, 1000, 1500, 1700};
    int write_gaps[2] = '{200, 1000};
    timing_setup(tag);
    foreach (step_gaps[k]) begin
      string label;
      bit    negative;
      negative = k % 2;
      label = $sformatf("%s step %0d cycles after", negative ? "-1 us" : "+1 us",
                        step_gaps[k]);
      timing_begin(label);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(negative ? -3 : 3);
      target = timing_edge;
      timing_reads_until(target + step_gaps[k] - 6);
      if (negative) timing_step_write(0, -64'sd1, 32'd999_999_000);
      else timing_step_write(0, 64'sd0, 32'd1000);
      timing_reads_until(timing_edge + 1000);
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end(label);
      wait_step_done();
    end

    foreach (write_gaps[k]) begin
      string    label;
      longint   now_ns;
      label = $sformatf("time write %0d cycles after", write_gaps[k]);
      timing_begin(label);
      timing_reads_until(TimingFirstWrite - 2);
      timing_slew(3);
      target = timing_edge;
      timing_reads_until(target + write_gaps[k] - 10);
      now_ns = timing_read_value[timing_read_value.size()-1] / NfPerNs;
      timing_step_write(1, 64'd1000, 32'((now_ns + 50_000) % 1_000_000_000));
      timing_reads_until(timing_edge + 1000);
      timing_poll_clear(k % 2);
      timing_run_out();
      timing_end(label);
      wait_step_done();
    end
    timing_figures();
  endtask

  localparam int TimingTrainWrites = 400;
  localparam int TimingTrainGap = 100;
  localparam int TimingTrainNs = 20;

  int timing_unlocked_reads;
  real timing_worst_phase_ns;

  task automatic slew_poll_ports(string tag);
    bit [31:0] value;
    real       phase_ns;
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(port_reg(p, PortStatus), value);
      if (!value[PortLockedBit]) begin
        if (timing_unlocked_reads == 0)
          check(0, $sformatf("%s: port %0d unlocked (PORT_STATUS %02h)", tag, p, value[7:0]));
        timing_unlocked_reads++;
      end
      read_reg(port_reg(p, PortPhaseErr), value);
      phase_ns = real'(int'(value)) / 65536.0;
      if (magnitude(phase_ns) > timing_worst_phase_ns) timing_worst_phase_ns = magnitude(phase_ns);
    end
  endtask

  // The same replacements under line-rate traffic at the rate bounds, where
  // every stamp and the port locks judge the slews instead of the reads
  task automatic test_timing_stamps(string tag);
    int gaps[14] = '{4, 60, 86, 90, 100, 150, 255, 300, 345, 400, 700, 1000, 1400, 1500};
    slew_reversals_start(tag, 1);
    foreach (gaps[k]) begin
      write_reg(RegSlewOffset, 32'(-2));
      cycles(gaps[k] - 2);
      write_reg(RegSlewOffset, 32'(2));
      cycles(4000);
      slew_time_check($sformatf("%s gap %0d", tag, gaps[k]), 1);
      slew_poll_ports(tag);
    end
    // Slews in FREQ_ADJ's direction, each replaced 100 cycles after its
    // write. Time and the ports must take the same cycles of every one. The
    // model takes a few cycles more of each than the design may, so it is
    // moved onto the design's time every tenth write.
    for (int k = 0; k < TimingTrainWrites; k++) begin
      write_reg(RegSlewOffset, 32'(TimingTrainNs));
      cycles(TimingTrainGap - 3);
      if (k % 10 == 9) slew_time_check($sformatf("%s train write %0d", tag, k + 1), 1);
      if (k % 100 == 99) slew_poll_ports(tag);
    end
    write_reg(RegSlewOffset, 32'h0);
    cycles(4000);
    slew_time_check($sformatf("%s train", tag), 1);
    slew_poll_ports(tag);
    wait_ns(5000.0);
    drain();
    check_edge_end(tag);
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
    figure($sformatf("%s.worst_phase_error_ns", tag), $sformatf("%.3f", timing_worst_phase_ns));
    figure($sformatf("%s.unlocked_reads", tag), $sformatf("%0d", timing_unlocked_reads));
  endtask

  initial begin
    wait (test_started);
    case (test_name)
      "slew_timing_reach": test_timing_reach("slew_timing_reach");
      "slew_timing_replace": test_timing_replace("slew_timing_replace");
      "slew_timing_freq": test_timing_freq("slew_timing_freq");
      "slew_timing_edges": test_timing_edges("slew_timing_edges");
      "slew_timing_reset": test_timing_reset("slew_timing_reset");
      "slew_timing_step": test_timing_step("slew_timing_step");
      "slew_timing_stamps": test_timing_stamps("slew_timing_stamps");
      default: ;
    endcase
    if (slew_timing_test(test_name)) test_finished = 1;
  end
