// Record output: order check, extension, gap records and compaction
//
// Released records go straight from the matrix into a three-entry queue, and the queue
// entry is the record's only copy until the packer takes it. Every entry is read twice: as
// the lookahead it is checked against the last released key, its seconds are extended and
// its compaction against the record written before it is decided, and a cycle later it is
// formed into an 8 or 16-byte record from the entry and those few registered results and
// handed to the packer. Losses are summed into
// one pending count, written as a gap record before the next record at the time of the last
// record written, so a gap never moves log time.
module elt_merger_output
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Streams = 8,
    parameter int unsigned Sources = 4,
    parameter int unsigned QueueDepth = 3,
    parameter int unsigned GapFlushCycles = 16
) (
    input logic clk,
    input logic rst_n,

    // Released record from the matrix
    input  logic            pop_valid,
    input  elt_merger_rec_t pop_rec,
    output logic            release_enable,

    // Last released key, for the readers
    output logic         last_valid,
    output elt_capture_t last_key,

    // Losses reported by the readers and the port sources
    input logic [Streams-1:0][EntryLossWidth:0] stream_lost,
    input logic [Sources-1:0]                   source_lost,
    input logic [Sources-1:0]                   reader_lost,

    // PHC
    input logic [EpochWidth-1:0] phc_epoch,
    input logic [  SecWidth-1:0] phc_sec,
    input logic [  SecWidth-1:0] prev_sec_offset,
    input logic                  step_pending,

    // Log buffer and completions
    output elt_log_rec_t        log_rec,
    input  logic                log_ready,
    output elt_ts_cpl_t         ts_cpl,
    output logic         [31:0] lost_count,
    output logic                gap_written
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FlushWidth = $clog2(GapFlushCycles + 1);
  localparam int unsigned StreamSumWidth = EntryLossWidth + 1 + $clog2(Streams);

  logic last_load;
  logic ref_changed;

  // Age of the last released key. The key compares with live records on the narrowed key
  // only while they are less than a second apart. A record below it can come only from a
  // port that was closing when it was released, within the drain of 256 cycles. So once
  // the PHC has passed a second boundary or a step and StaleCycles have gone by since the
  // release, we drop the key (last_valid low) until the next release.
  localparam int unsigned StaleCycles = 512;
  localparam int unsigned AgeWidth = $clog2(StaleCycles) + 1;

  logic [AgeWidth-1:0] age_q;
  logic                moved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      age_q      <= '0;
      moved_q    <= 1'b0;
    end else begin
      if (last_load) begin
        last_valid <= 1'b1;
        age_q      <= '0;
        moved_q    <= ref_changed;
      end else begin
        if (!age_q[AgeWidth-1]) begin
          age_q <= age_q + 1'b1;
        end
        if (ref_changed) begin
          moved_q <= 1'b1;
        end
        if (moved_q && age_q[AgeWidth-1]) begin
          last_valid <= 1'b0;
        end
      end
    end
  end

  // Data registers below have no reset. The previous written record is the exception,
  // because a gap record before any record takes its reset value.
  logic last_clk;

  elt_clock_gate u_last_gate (
      .clk        (clk),
      .enable     (last_load),
      .test_enable(1'b0),
      .gated_clk  (last_clk)
  );

  // Record queue. An entry is taken by the lookahead and freed a cycle later, when the
  // record it holds goes to the log.
  // The pointers are one-hot, so each read is an AND-OR over the entries and no select
  // is decoded on the lookahead path.
  elt_merger_rec_t [     QueueDepth-1:0] queue_q;
  logic            [     QueueDepth-1:0] queue_tail_q;
  logic            [     QueueDepth-1:0] queue_look_q;
  logic            [     QueueDepth-1:0] queue_head_q;
  logic            [QueueCountWidth-1:0] queue_count_q;
  logic                                  look_take;
  logic                                  queue_free;

  function automatic logic [QueueDepth-1:0] queue_next(logic [QueueDepth-1:0] index);
    return {index[QueueDepth-2:0], index[QueueDepth-1]};
  endfunction

  function automatic elt_merger_rec_t queue_read(logic [QueueDepth-1:0] index);
    elt_merger_rec_t rec;
    rec = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      rec = elt_merger_rec_t'(rec | ({$bits(elt_merger_rec_t) {index[entry]}} & queue_q[entry]));
    end
    return rec;
  endfunction

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    logic            entry_clk;
    elt_merger_rec_t entry_q;

    elt_clock_gate u_gate (
        .clk        (clk),
        .enable     (pop_valid && queue_tail_q[entry]),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= pop_rec;
    end

    assign queue_q[entry] = entry_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tail_q  <= QueueDepth'(1);
      queue_look_q  <= QueueDepth'(1);
      queue_head_q  <= QueueDepth'(1);
      queue_count_q <= '0;
    end else begin
      if (pop_valid) begin
        queue_tail_q <= queue_next(queue_tail_q);
      end
      if (look_take) begin
        queue_look_q <= queue_next(queue_look_q);
      end
      if (queue_free) begin
        queue_head_q <= queue_next(queue_head_q);
      end
      queue_count_q <= queue_count_q + QueueCountWidth'(pop_valid) - QueueCountWidth'(queue_free);
    end
  end

  // Release credit. The matrix pop of this cycle is assumed, which keeps the late pop
  // decision out of this path. The entries freed in this cycle and the next are counted.
  // A record holds its entry for two cycles, so two entries carry one record per cycle,
  // and the third keeps release going through a gap record, which holds the lookahead
  // back for a cycle.
  logic [QueueCountWidth:0] in_flight;

  assign in_flight = (QueueCountWidth + 1)'(queue_count_q) + 1'b1 -
                     (QueueCountWidth + 1)'(queue_free) - (QueueCountWidth + 1)'(look_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_enable <= 1'b0;
    end else begin
      release_enable <= in_flight < (QueueCountWidth + 1)'(QueueDepth);
    end
  end

  // Extension: nearest 48-bit seconds in the epoch of the capture. The previous epoch's
  // seconds are a 48-bit subtraction, split over two cycles at bit 24. The queue waits two
  // cycles after the epoch or the seconds change, so no capture meets a half-updated value.
  localparam int unsigned SplitWidth = SecWidth / 2;
  localparam int unsigned SettleCycles = 2;

  logic [EpochWidth-1:0] seen_epoch_q;
  logic                  seen_sec_odd_q;
  logic [           1:0] settle_q;
  logic [SplitWidth-1:0] prev_low_q;
  logic                  prev_borrow_q;
  logic [  SecWidth-1:0] prev_sec_q;

  assign ref_changed = phc_epoch != seen_epoch_q || phc_sec[0] != seen_sec_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_epoch_q   <= '0;
      seen_sec_odd_q <= 1'b0;
      settle_q       <= '0;
      prev_low_q     <= '0;
      prev_borrow_q  <= 1'b0;
      prev_sec_q     <= '0;
    end else begin
      seen_epoch_q <= phc_epoch;
      seen_sec_odd_q <= phc_sec[0];
      {prev_borrow_q, prev_low_q} <= {1'b0, phc_sec[SplitWidth-1:0]} -
                                     {1'b0, prev_sec_offset[SplitWidth-1:0]};
      prev_sec_q <= {
        phc_sec[SecWidth-1:SplitWidth] - prev_sec_offset[SecWidth-1:SplitWidth] -
            SplitWidth'(prev_borrow_q),
        prev_low_q
      };
      if (ref_changed) begin
        settle_q <= 2'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Lookahead entry. The entry in the write stage is not counted.
  logic                               write_take_q;
  logic                               head_at_last;
  logic                               look_present;
  logic                               look_ready;
  elt_merger_rec_t                    look;
  logic                               look_current;
  logic                               look_previous;
  logic                               look_stale;
  logic                               look_below;
  logic                               look_drop;
  logic                               look_lost;
  logic                               look_at_last;
  logic                               look_completion;
  logic                               look_event;
  logic            [    SecWidth-1:0] ref_sec;
  logic            [ LowSecWidth-1:0] ref_low;
  logic            [ LowSecWidth-1:0] sec_step;
  logic                               sec_up;
  logic                               sec_down;
  logic            [HighSecWidth-1:0] sec_high;

  assign look = queue_read(queue_look_q);
  assign look_present = queue_count_q > QueueCountWidth'(write_take_q);
  // A record of the next epoch, from a port that reached the step before the PHC, waits
  // for the PHC to apply it.
  assign look_ready = look_present && !ref_changed && settle_q == '0 &&
                      !(step_pending && look.key.epoch == phc_epoch + 1'b1);
  assign look_current = look.key.epoch == phc_epoch;
  assign look_previous = look.key.epoch == phc_epoch - 1'b1;
  assign look_event = look.kind == KindTxSof || look.kind == KindCommit ||
                      look.kind == KindAbort || look.kind == KindRxPtp;
  // Only events are dropped as stale. A record marked at_last is written at the time of
  // the last record written, whatever its epoch.
  assign look_stale = look_event && !look_current && !look_previous;

  // Order check against the last released key. An inclusion, and an exclusion below the
  // key, are marked at_last and written at the time of the last record written, so their
  // own key is not used for it. Anything else below the key is dropped.
  assign look_below = last_valid && capture_before(look.key, last_key);
  assign look_at_last = look.kind == KindExcl ? look_below : look.at_last;
  assign look_drop = look_below && !look_at_last;
  assign look_lost = look_stale || look_drop;
  assign last_load = look_take && !look_drop && !look.two_step && !look_at_last;

  always_ff @(posedge last_clk) begin
    last_key <= look.key;
  end

  // Only TX events set two_step, so no stream check is needed.
  assign look_completion = !look_lost && look.two_step && look.kind == KindTxSof;
  assign ref_sec = look_current ? phc_sec : prev_sec_q;
  assign ref_low = ref_sec[LowSecWidth-1:0];
  assign sec_step = look.key.sec - ref_low;

  // The low seconds are the capture's own. The high part moves by one when the nearest
  // value lies across a wrap of the low seconds.
  assign sec_up = !sec_step[LowSecWidth-1] && look.key.sec < ref_low;
  assign sec_down = sec_step[LowSecWidth-1] && look.key.sec > ref_low;

  // Neighbour of each reference, registered while the queue settles after a change, so
  // the lookahead only selects and no carry chain follows it. Captures lie within 512 s
  // of the reference, so the low seconds can wrap upwards only when the reference is in
  // the upper half of its 1,024 s and downwards only in the lower half, and one
  // neighbour per reference is enough.
  logic                    neighbour_clk;
  logic [HighSecWidth-1:0] current_next_q;
  logic [HighSecWidth-1:0] previous_next_q;

  // An increment flips every bit up to the lowest zero and a decrement every bit up to
  // the lowest one. Written as flips the chain is AND gates, where a plain +1 or -1 was
  // mapped to a carry chain of full adders that missed the core clock.
  function automatic logic [HighSecWidth-1:0] neighbour(logic [SecWidth-1:0] sec);
    logic [HighSecWidth-1:0] high;
    logic [HighSecWidth-1:0] flip;
    logic                    ones_below;
    logic                    zeros_below;
    high        = sec[SecWidth-1:LowSecWidth];
    ones_below  = 1'b1;
    zeros_below = 1'b1;
    for (int i = 0; i < HighSecWidth; i++) begin
      flip[i]     = sec[LowSecWidth-1] ? ones_below : zeros_below;
      ones_below  = ones_below && high[i];
      zeros_below = zeros_below && !high[i];
    end
    return high ^ flip;
  endfunction

  elt_clock_gate u_neighbour_gate (
      .clk        (clk),
      .enable     (ref_changed || settle_q != '0 || !rst_n),
      .test_enable(1'b0),
      .gated_clk  (neighbour_clk)
  );

  always_ff @(posedge neighbour_clk or negedge rst_n) begin
    if (!rst_n) begin
      current_next_q  <= '1;
      previous_next_q <= '1;
    end else begin
      current_next_q  <= neighbour(phc_sec);
      previous_next_q <= neighbour(prev_sec_q);
    end
  end

  always_comb begin
    if (sec_up || sec_down) begin
      sec_high = look_current ? current_next_q : previous_next_q;
    end else begin
      sec_high = ref_sec[SecWidth-1:LowSecWidth];
    end
  end

  // Write stage: the entry at the queue head with what the lookahead found for it
  logic                               write_valid_q;
  logic                               write_gap_q;
  logic                               write_log_q;
  logic                               write_completion_q;
  logic                               write_at_last_q;
  logic                               write_compact_q;
  logic            [  DeltaWidth-1:0] write_delta_q;
  logic            [HighSecWidth-1:0] write_sec_high_q;
  elt_merger_rec_t                    head;
  elt_stamp_t                         head_stamp;
  elt_stamp_t                         record_stamp;

  assign head = queue_read(queue_head_q);
  assign head_at_last = write_at_last_q;
  assign queue_free = write_take_q;

  always_comb begin
    head_stamp.epoch = head.key.epoch;
    head_stamp.sec   = {write_sec_high_q, head.key.sec};
    head_stamp.ns    = head.key.ns;
    head_stamp.subns = head.key.subns;
  end

  assign ts_cpl.valid    = write_completion_q;
  assign ts_cpl.port     = head.port;
  assign ts_cpl.frame_id = head.payload;
  assign ts_cpl.stamp    = head_stamp;

  logic written;
  logic gap_taken;
  logic record_lost;

  // Exclusion and inclusion records are not events, so one that finds the log full is
  // dropped without a count
  assign written     = write_log_q && log_ready;
  assign gap_taken   = write_gap_q && log_ready;
  assign record_lost = write_log_q && !log_ready && head.kind != KindExcl && head.kind != KindIncl;
  assign gap_written = gap_taken;

  // Previous written record. After a core reset it reads as epoch 0, time 0. A record
  // marked at_last is written at this time and leaves it unchanged.
  logic       prev_valid_q;
  elt_stamp_t prev_q;
  logic       prev_clk;

  assign record_stamp = write_gap_q || head_at_last ? prev_q : head_stamp;

  elt_clock_gate u_prev_gate (
      .clk        (clk),
      .enable     ((written && !head_at_last) || !rst_n),
      .test_enable(1'b0),
      .gated_clk  (prev_clk)
  );

  always_ff @(posedge prev_clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
    end else begin
      prev_q <= head_stamp;
    end
  end

  // Loss accounting. The readers and the port sources register their losses, so the sum
  // goes straight into the counts.
  logic [StreamSumWidth-1:0]                     stream_sum;
  logic [               1:0]                     local_lost;
  logic [              31:0]                     pending_q;

  // Summed as a tree of pairs, because a running sum put eight adders in a row on a path
  // that starts in the readers
  logic [       Streams-1:0][StreamSumWidth-1:0] stream_level;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      stream_level[s] = StreamSumWidth'(stream_lost[s]);
    end
    for (int width = Streams / 2; width > 0; width = width / 2) begin
      for (int s = 0; s < width; s++) begin
        stream_level[s] = stream_level[2*s] + stream_level[2*s+1];
      end
    end
    stream_sum = stream_level[0] + StreamSumWidth'($countones(source_lost));
  end

  // Records dropped by the order check or as stale are counted a cycle later, which keeps
  // the queue and the check out of the count adders. Two-step captures are not counted,
  // as in the readers.
  logic look_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_lost_q <= 1'b0;
    end else begin
      look_lost_q <= look_take && look_lost && !look.two_step;
    end
  end

  assign local_lost = 2'(look_lost_q) + 2'(record_lost);

  // Saturating count plus the new losses. The increment fits the low bits, so only they
  // take a carry chain, and the high part is selected from its own increment.
  function automatic logic [31:0] count_add(logic [31:0] count, logic [StreamSumWidth-1:0] sum,
                                            logic [1:0] extra);
    logic [StreamSumWidth:0] low;
    logic [31-StreamSumWidth:0] high;
    low  = {1'b0, count[StreamSumWidth-1:0]} + {1'b0, sum} + (StreamSumWidth + 1)'(extra);
    high = count[31:StreamSumWidth];
    if (!low[StreamSumWidth]) begin
      return {high, low[StreamSumWidth-1:0]};
    end
    if (high == '1) begin
      return '1;
    end
    return {high + 1'b1, low[StreamSumWidth-1:0]};
  endfunction

  logic [StreamSumWidth:0] fresh_lost;

  assign fresh_lost = {1'b0, stream_sum} + (StreamSumWidth + 1)'(local_lost);

  // Next item: a gap when losses are pending and the log has room, else the lookahead
  logic [FlushWidth-1:0] flush_q;
  logic                  losses_known;
  logic                  gap_due;

  // Stale drops of this cycle are left out of the decision, to keep the queue out of it
  assign losses_known = pending_q != '0 || reader_lost != '0 || source_lost != '0 || record_lost ||
                        look_lost_q;
  assign gap_due = losses_known && log_ready && !(write_valid_q && write_gap_q) &&
                   ((look_ready && !look_lost && !look_completion) ||
                    flush_q == GapFlushCycles[FlushWidth-1:0]);
  assign look_take = look_ready && !gap_due;

  // Compaction of the lookahead against the record written before it: the head if it is
  // written in this cycle, else the previous written record. The delta is taken in its own
  // 24 bits, and the bits above only have to be equal or one apart, so no carry runs
  // through the whole time.
  localparam int unsigned FineHighWidth = FineWidth - DeltaWidth;
  localparam logic [DeltaWidth-1:0] SecondLow = FinePerSec[DeltaWidth-1:0];
  localparam logic [FineHighWidth-1:0] SecondHigh = FinePerSec[FineWidth-1:DeltaWidth];

  // a equals b + 1: a ^ b is a run of ones from bit 0, b has ones below the top of the run
  // and a has the one at its top
  function automatic logic sec_is_next(logic [SecWidth-1:0] a, logic [SecWidth-1:0] b);
    logic [SecWidth-1:0] run;
    logic                next;
    run  = a ^ b;
    next = run[0];
    for (int i = 0; i < SecWidth; i++) begin
      if (i + 1 < SecWidth && run[i] && run[i+1] && !b[i]) begin
        next = 1'b0;
      end
      if (run[i] && (i + 1 == SecWidth || !run[i+1]) && !a[i]) begin
        next = 1'b0;
      end
      if (i > 0 && run[i] && !run[i-1]) begin
        next = 1'b0;
      end
    end
    return next;
  endfunction

  // The delta to a time in the same second is a - b, and to one in the next second
  // a + (1 s - b), where 1 s - b fits the delta only for a base in the last 2^24 of its
  // second
  function automatic logic [DeltaWidth:0] compact_against(
      elt_capture_t key, logic [HighSecWidth-1:0] high_sec, elt_stamp_t base);
    logic [ FineWidth-1:0] fine;
    logic [ FineWidth-1:0] base_fine;
    logic [  SecWidth-1:0] sec;
    logic [  DeltaWidth:0] same_low;
    logic [  DeltaWidth:0] next_low;
    logic [DeltaWidth-1:0] base_left;
    logic                  same_fits;
    logic                  next_fits;
    logic                  same_sec;
    logic                  next_sec;
    fine = {key.ns, key.subns};
    base_fine = {base.ns, base.subns};
    sec = {high_sec, key.sec};
    same_sec = sec == base.sec;
    next_sec = sec_is_next(sec, base.sec);
    same_low = {1'b0, fine[DeltaWidth-1:0]} - {1'b0, base_fine[DeltaWidth-1:0]};
    same_fits = same_low[DeltaWidth] ?
        fine[FineWidth-1:DeltaWidth] == base_fine[FineWidth-1:DeltaWidth] + 1'b1 :
        fine[FineWidth-1:DeltaWidth] == base_fine[FineWidth-1:DeltaWidth];
    base_left = SecondLow - base_fine[DeltaWidth-1:0];
    next_low = {1'b0, fine[DeltaWidth-1:0]} + {1'b0, base_left};
    next_fits = fine[FineWidth-1:DeltaWidth] == '0 && !next_low[DeltaWidth] &&
        (base_fine[FineWidth-1:DeltaWidth] == SecondHigh ||
         (base_fine[FineWidth-1:DeltaWidth] == SecondHigh - 1'b1 &&
          base_fine[DeltaWidth-1:0] > SecondLow));
    return {
      key.epoch == base.epoch && ((same_sec && same_fits) || (next_sec && next_fits)),
      next_sec ? next_low[DeltaWidth-1:0] : same_low[DeltaWidth-1:0]
    };
  endfunction

  logic [  DeltaWidth:0] after_head;
  logic [  DeltaWidth:0] after_previous;
  logic                  look_compact;
  logic [DeltaWidth-1:0] look_delta;

  // Both bases are worked out and the log's room picks one at the end, which keeps that
  // late select off the subtractions. A gap, or a record marked at_last, in the write stage
  // carries the previous record's time and makes it valid.
  always_comb begin
    after_head     = compact_against(look.key, sec_high, head_stamp);
    after_previous = compact_against(look.key, sec_high, prev_q);
    if (written && !head_at_last) begin
      look_compact = look_event && after_head[DeltaWidth];
      look_delta   = after_head[DeltaWidth-1:0];
    end else begin
      look_compact = look_event && (written || gap_taken || prev_valid_q) &&
                     after_previous[DeltaWidth];
      look_delta   = after_previous[DeltaWidth-1:0];
    end
  end

  // Write stage registers, loaded only when the lookahead is taken
  logic look_clk;

  elt_clock_gate u_look_gate (
      .clk        (clk),
      .enable     (look_take),
      .test_enable(1'b0),
      .gated_clk  (look_clk)
  );

  always_ff @(posedge look_clk) begin
    write_compact_q  <= look_compact;
    write_delta_q    <= look_delta;
    write_sec_high_q <= sec_high;
    write_at_last_q  <= look_at_last;
  end

  // Record forms
  elt_rec16_t long_form;
  elt_rec8_t  short_form;

  always_comb begin
    long_form          = '0;
    short_form         = '0;
    long_form.size     = 1'b1;
    long_form.epoch    = record_stamp.epoch;
    long_form.subns    = record_stamp.subns;
    long_form.ns       = record_stamp.ns;
    long_form.sec_high = record_stamp.sec[SecWidth-1:32];
    long_form.sec_low  = record_stamp.sec[31:0];
    if (write_gap_q) begin
      long_form.kind    = KindGap;
      long_form.payload = pending_q;
    end else begin
      long_form.kind        = head.kind;
      long_form.port        = head.port;
      long_form.speculative = head.speculative;
      long_form.unlocked    = head.unlocked;
      long_form.payload     = head.payload;
    end
    short_form.kind        = head.kind;
    short_form.size        = 1'b0;
    short_form.port        = head.port;
    short_form.speculative = head.speculative;
    short_form.unlocked    = head.unlocked;
    short_form.delta       = write_delta_q;
    short_form.payload     = head.payload;
  end

  logic compact_out;

  assign compact_out      = !write_gap_q && write_compact_q;
  assign log_rec.valid    = written || gap_taken;
  assign log_rec.long_rec = !compact_out;
  assign log_rec.data     = compact_out ? {64'd0, short_form} : long_form;

  // Counts and control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q      <= 1'b0;
      write_gap_q        <= 1'b0;
      write_take_q       <= 1'b0;
      write_log_q        <= 1'b0;
      write_completion_q <= 1'b0;
      prev_valid_q       <= 1'b0;
      pending_q          <= '0;
      lost_count         <= '0;
      flush_q            <= '0;
    end else begin
      write_valid_q      <= gap_due || look_take;
      write_gap_q        <= gap_due;
      write_take_q       <= look_take;
      write_log_q        <= look_take && !look_lost && !look_completion;
      write_completion_q <= look_take && look_completion;

      if (written || gap_taken) begin
        prev_valid_q <= 1'b1;
      end

      // The offered gap carries pending_q, so the count it reports is cleared as it goes
      if (gap_taken) begin
        pending_q <= 32'(fresh_lost);
      end else begin
        pending_q <= count_add(pending_q, stream_sum, local_lost);
      end
      lost_count <= count_add(lost_count, stream_sum, local_lost);

      if (pending_q == '0 || gap_due) begin
        flush_q <= '0;
      end else if (flush_q != GapFlushCycles[FlushWidth-1:0]) begin
        flush_q <= flush_q + 1'b1;
      end
    end
  end

  // The lookahead reads only the key and the kind, the write stage the rest
  logic unused_fields;
  assign unused_fields = ^{look.port, look.speculative, look.unlocked, look.payload, head.two_step,
                           head.at_last};

`ifndef SYNTHESIS
  // Queue and handshake checks
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid |-> queue_count_q < QueueCountWidth'(QueueDepth) || queue_free);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_free |-> queue_count_q != '0);

  // The write stage holds the entry the lookahead took a cycle before
  a_write_behind_look :
  assert property (@(posedge clk) disable iff (!rst_n) write_take_q |-> queue_next(
      queue_head_q
  ) == queue_look_q);

  // The one neighbour kept per reference is on the side the capture wraps to
  a_neighbour_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_take && !look_at_last && !look_lost |->
      !(sec_up && !ref_low[LowSecWidth-1]) && !(sec_down && ref_low[LowSecWidth-1]));

  // Log order: released keys never go back
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    look_take && !look_lost && !look.two_step && !look_at_last && last_valid |-> !capture_before(
      look.key, last_key
  ));

  // Gap records carry a nonzero count and never come twice in a row
  a_gap_count :
  assert property (@(posedge clk) disable iff (!rst_n) gap_written |-> pending_q != '0);

  a_one_gap_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) gap_written |=> !gap_written);

  a_log_valid_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) log_rec.valid |-> log_ready);
`endif

endmodule
