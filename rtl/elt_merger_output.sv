// Record output: order check, extension, gap records and compaction
//
// Released records are checked against the last released key, queued, extended to 48-bit
// seconds and written to the log buffer, 8 bytes where the delta from the previous written
// record fits and 16 bytes otherwise. Losses from every source are summed into one pending
// count, which is written as a gap record before the next record once the log has room. The
// gap takes the time of the last record actually written, so it never moves log time.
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

  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FlushWidth = $clog2(GapFlushCycles + 1);
  localparam int unsigned StreamSumWidth = EntryLossWidth + 1 + $clog2(Streams);

  // Order check of the released record against the last released key
  logic            check_below;
  logic            check_drop;
  elt_merger_rec_t check_rec;

  // An inclusion takes the last released time. Before any release that is the reset
  // value, epoch 0 and time 0, which at_last carries on to the extension.
  always_comb begin
    check_below = last_valid && capture_before(pop_rec.key, last_key);
    check_rec   = pop_rec;
    check_drop  = 1'b0;
    if (pop_rec.at_last) begin
      if (last_valid) begin
        check_rec.key     = last_key;
        check_rec.at_last = 1'b0;
      end else begin
        check_rec.key = '0;
      end
    end else if (pop_rec.kind == KindExcl) begin
      if (check_below) begin
        check_rec.key = last_key;
      end
    end else if (check_below) begin
      check_drop = 1'b1;
    end
  end

  logic check_push;
  logic last_load;

  assign check_push = pop_valid && !check_drop;
  assign last_load  = check_push && !check_rec.two_step && !check_rec.at_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      if (last_load) begin
        last_valid <= 1'b1;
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

  always_ff @(posedge last_clk) begin
    last_key <= check_rec.key;
  end

  // Record queue
  elt_merger_rec_t [     QueueDepth-1:0] queue_q;
  logic            [QueueIndexWidth-1:0] queue_head_q;
  logic            [QueueIndexWidth-1:0] queue_tail_q;
  logic            [QueueCountWidth-1:0] queue_count_q;
  logic                                  queue_pop;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    logic            entry_clk;
    elt_merger_rec_t entry_q;

    elt_clock_gate u_gate (
        .clk        (clk),
        .enable     (check_push && queue_tail_q == QueueIndexWidth'(entry)),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= check_rec;
    end

    assign queue_q[entry] = entry_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (check_push) begin
        queue_tail_q <= (queue_tail_q == QueueIndexWidth'(QueueDepth - 1)) ? '0 :
                        queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= (queue_head_q == QueueIndexWidth'(QueueDepth - 1)) ? '0 :
                        queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountWidth'(check_push) - QueueCountWidth'(queue_pop);
    end
  end

  // Release credit. The matrix pop of this cycle is assumed, which keeps the late pop
  // decision out of this path. The queue pop of this cycle is counted, so three entries
  // carry one record per cycle.
  logic [QueueCountWidth:0] in_flight;

  assign in_flight = (QueueCountWidth + 1)'(queue_count_q) +
                     (QueueCountWidth + 1)'(pop_valid) + 1'b1 -
                     (QueueCountWidth + 1)'(queue_pop);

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
  logic                  ref_changed;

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

  logic                               ext_valid_q;
  logic                               cpl_valid_q;
  elt_merger_out_t                    ext_q;
  logic                               ext_take;
  logic                               ext_free;

  elt_merger_rec_t                    queue_head;
  logic                               queue_valid;
  logic                               head_current;
  logic                               head_previous;
  logic                               head_stale;
  logic            [    SecWidth-1:0] ref_sec;
  logic            [ LowSecWidth-1:0] ref_low;
  logic            [ LowSecWidth-1:0] sec_step;
  logic                               sec_up;
  logic                               sec_down;
  logic            [HighSecWidth-1:0] sec_high;
  elt_merger_out_t                    extended;

  assign queue_head = queue_q[queue_head_q];
  // A record of the next epoch, from a port that reached the step before the PHC, waits
  // for the PHC to apply it
  assign queue_valid   = queue_count_q != '0 && !ref_changed && settle_q == '0 &&
                         !(step_pending && queue_head.key.epoch == phc_epoch + 1'b1);
  assign head_current = queue_head.key.epoch == phc_epoch;
  assign head_previous = queue_head.key.epoch == phc_epoch - 1'b1;
  assign head_stale = !head_current && !head_previous && !queue_head.at_last;
  assign ref_sec = head_current ? phc_sec : prev_sec_q;
  assign ref_low = ref_sec[LowSecWidth-1:0];
  assign sec_step = queue_head.key.sec - ref_low;
  assign ext_free = !ext_valid_q || ext_take;
  assign queue_pop = queue_valid && ext_free;

  // The low seconds are the capture's own. The high part moves by one when the nearest
  // value lies across a wrap of the low seconds.
  assign sec_up = !sec_step[LowSecWidth-1] && queue_head.key.sec < ref_low;
  assign sec_down = sec_step[LowSecWidth-1] && queue_head.key.sec > ref_low;

  // Neighbour of each reference, registered while the queue settles after a change, so
  // the head only selects and no carry chain follows the head. Captures lie within 512 s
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
    if (queue_head.at_last) begin
      sec_high = '0;
    end else if (sec_up || sec_down) begin
      sec_high = head_current ? current_next_q : previous_next_q;
    end else begin
      sec_high = ref_sec[SecWidth-1:LowSecWidth];
    end
  end

  always_comb begin
    extended             = '0;
    extended.kind        = queue_head.kind;
    extended.port        = queue_head.port;
    extended.speculative = queue_head.speculative;
    extended.unlocked    = queue_head.unlocked;
    extended.stamp.epoch = queue_head.key.epoch;
    extended.stamp.sec   = {sec_high, queue_head.key.sec};
    extended.stamp.ns    = queue_head.key.ns;
    extended.stamp.subns = queue_head.key.subns;
    extended.payload     = queue_head.payload;
  end

  logic ext_load;
  logic stale_drop;
  logic cpl_load;

  assign stale_drop = queue_pop && head_stale;
  // Only TX events set two_step, so no stream check is needed.
  assign cpl_load = queue_pop && !head_stale && queue_head.two_step && queue_head.kind == KindTxSof;
  assign ext_load = queue_pop && !head_stale && !cpl_load;

  // A two-step completion passes through the extension register for one cycle and
  // leaves it empty for the log
  logic ext_clk;

  elt_clock_gate u_ext_gate (
      .clk        (clk),
      .enable     (ext_load || cpl_load),
      .test_enable(1'b0),
      .gated_clk  (ext_clk)
  );

  // The time plus one second, for compaction across a second rollover
  logic [FineWidth:0] ext_next_q;

  always_ff @(posedge ext_clk) begin
    ext_q      <= extended;
    ext_next_q <= {1'b0, queue_head.key.ns, queue_head.key.subns} + {1'b0, FinePerSec};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      if (ext_load) begin
        ext_valid_q <= 1'b1;
      end else if (ext_take) begin
        ext_valid_q <= 1'b0;
      end
      cpl_valid_q <= cpl_load;
    end
  end

  assign ts_cpl.valid    = cpl_valid_q;
  assign ts_cpl.port     = ext_q.port;
  assign ts_cpl.frame_id = ext_q.payload;
  assign ts_cpl.stamp    = ext_q.stamp;

  // Output register: what is offered to the log buffer this cycle
  logic               out_valid_q;
  logic               out_gap_q;
  logic               out_long_q;
  logic       [127:0] out_data_q;
  elt_stamp_t         out_stamp_q;

  logic               written;
  logic               record_lost;
  elt_kind_e          out_kind;

  // Exclusion and inclusion records are not events, so one that finds the log full is
  // dropped without a count. The kind is the low field of both record forms.
  assign out_kind         = elt_kind_e'(out_data_q[$bits(elt_kind_e)-1:0]);
  assign written          = out_valid_q && log_ready;
  assign record_lost      = out_valid_q && !out_gap_q && !log_ready &&
                            out_kind != KindExcl && out_kind != KindIncl;

  assign log_rec.valid    = written;
  assign log_rec.long_rec = out_long_q;
  assign gap_written      = written && out_gap_q;

  // Previous written record. After a core reset it reads as epoch 0, time 0.
  logic       prev_valid_q;
  elt_stamp_t prev_q;
  logic       prev_valid;
  elt_stamp_t prev;

  always_comb begin
    prev_valid = prev_valid_q;
    prev       = prev_q;
    if (written) begin
      prev_valid = 1'b1;
      prev       = out_stamp_q;
    end
  end

  // Loss accounting
  logic [StreamSumWidth-1:0] stream_sum;
  logic [StreamSumWidth-1:0] stream_sum_q;
  logic [               1:0] local_lost;
  logic [              31:0] pending_q;
  logic [              32:0] pending_add;
  logic [              31:0] pending_next;
  logic [              32:0] total_add;

  always_comb begin
    stream_sum = '0;
    for (int s = 0; s < Streams; s++) begin
      stream_sum = stream_sum + StreamSumWidth'(stream_lost[s]);
    end
    stream_sum = stream_sum + StreamSumWidth'($countones(source_lost));
  end

  // Records dropped by the order check or as stale are counted a cycle later, which keeps
  // the queue and the check out of the count adders. Two-step captures are not counted,
  // as in the readers.
  logic check_lost_q;
  logic stale_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_lost_q <= 1'b0;
      stale_lost_q <= 1'b0;
    end else begin
      check_lost_q <= pop_valid && check_drop && !pop_rec.two_step;
      stale_lost_q <= stale_drop && !queue_head.two_step;
    end
  end

  assign local_lost   = 2'(check_lost_q) + 2'(stale_lost_q) + 2'(record_lost);

  // An offered gap record carries the pending count, which holds still while it is offered
  // because it was registered in the cycle the gap was chosen. Taking it here keeps the
  // count adders out of the offered record's register.
  assign log_rec.data = out_gap_q ? {pending_q, out_data_q[95:0]} : out_data_q;

  always_comb begin
    pending_add  = {1'b0, (written && out_gap_q) ? 32'd0 : pending_q} +
                   33'(stream_sum_q) + 33'(local_lost);
    pending_next = pending_add[32] ? '1 : pending_add[31:0];
    total_add = {1'b0, lost_count} + 33'(stream_sum_q) + 33'(local_lost);
  end

  // Next item: a gap when losses are pending and the log has room, else the next record
  logic       [FlushWidth-1:0] flush_q;
  logic                        losses_known;
  logic                        gap_due;
  elt_stamp_t                  gap_time;
  logic                        next_gap;
  logic                        next_record;

  // A record offered while the log was full is lost, not released, so the gap does not
  // take its time
  assign gap_time = prev;
  // Stale drops of this cycle are left out of the decision, to keep the queue pop out of it
  assign losses_known = pending_q != '0 || stream_sum_q != '0 || record_lost || check_lost_q ||
                        stale_lost_q;
  assign gap_due        = losses_known && log_ready && !(out_valid_q && out_gap_q) &&
                          (ext_valid_q || flush_q == GapFlushCycles[FlushWidth-1:0]);
  assign next_gap = gap_due;
  assign next_record = !gap_due && ext_valid_q;
  assign ext_take = next_record;

  // Compaction against the previous written record. Both candidates are checked, the
  // record offered now and the one before it, and log_ready only picks the result.
  // The subtractions are split at bit 17, with the upper half formed for both borrows,
  // and the next-second test uses no carry chain, so the whole check fits in a cycle.
  localparam int unsigned SplitLow = 17;
  localparam int unsigned WideFine = FineWidth + 1;

  function automatic logic [WideFine:0] fine_sub(logic [WideFine-1:0] a, logic [WideFine-1:0] b);
    logic [         SplitLow:0] low;
    logic [WideFine-SplitLow:0] high;
    logic [WideFine-SplitLow:0] high_borrow;
    low = {1'b0, a[SplitLow-1:0]} - {1'b0, b[SplitLow-1:0]};
    high = {1'b0, a[WideFine-1:SplitLow]} - {1'b0, b[WideFine-1:SplitLow]};
    high_borrow = {1'b0, a[WideFine-1:SplitLow]} + {1'b1, ~b[WideFine-1:SplitLow]};
    return {low[SplitLow] ? high_borrow : high, low[SplitLow-1:0]};
  endfunction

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

  function automatic logic [DeltaWidth:0] compact_delta(
      elt_stamp_t stamp, logic [WideFine-1:0] stamp_next, elt_stamp_t base);
    logic              same_sec;
    logic              next_sec;
    logic [WideFine:0] difference;
    same_sec = stamp.sec == base.sec;
    next_sec = sec_is_next(stamp.sec, base.sec);
    if (next_sec) begin
      difference = fine_sub(stamp_next, {1'b0, base.ns, base.subns});
    end else begin
      difference = fine_sub({1'b0, stamp.ns, stamp.subns}, {1'b0, base.ns, base.subns});
    end
    return {
      stamp.epoch == base.epoch && (same_sec || next_sec) && difference[WideFine:DeltaWidth] == '0,
      difference[DeltaWidth-1:0]
    };
  endfunction

  logic                  event_record;
  logic [  DeltaWidth:0] after_offered;
  logic [  DeltaWidth:0] after_previous;
  logic                  compact;
  logic [DeltaWidth-1:0] delta;

  always_comb begin
    event_record   = ext_q.kind == KindTxSof || ext_q.kind == KindCommit ||
                     ext_q.kind == KindAbort || ext_q.kind == KindRxPtp;
    after_offered = compact_delta(ext_q.stamp, ext_next_q, out_stamp_q);
    after_previous = compact_delta(ext_q.stamp, ext_next_q, prev_q);
    if (written) begin
      compact = event_record && after_offered[DeltaWidth];
      delta   = after_offered[DeltaWidth-1:0];
    end else begin
      compact = event_record && prev_valid_q && after_previous[DeltaWidth];
      delta   = after_previous[DeltaWidth-1:0];
    end
  end

  elt_rec16_t long_form;
  elt_rec8_t  short_form;

  always_comb begin
    long_form  = '0;
    short_form = '0;
    if (next_gap) begin
      long_form.kind     = KindGap;
      long_form.size     = 1'b1;
      long_form.epoch    = gap_time.epoch;
      long_form.subns    = gap_time.subns;
      long_form.ns       = gap_time.ns;
      long_form.sec_high = gap_time.sec[SecWidth-1:32];
      long_form.sec_low  = gap_time.sec[31:0];
    end else begin
      long_form.kind        = ext_q.kind;
      long_form.size        = 1'b1;
      long_form.port        = ext_q.port;
      long_form.speculative = ext_q.speculative;
      long_form.unlocked    = ext_q.unlocked;
      long_form.epoch       = ext_q.stamp.epoch;
      long_form.subns       = ext_q.stamp.subns;
      long_form.ns          = ext_q.stamp.ns;
      long_form.sec_high    = ext_q.stamp.sec[SecWidth-1:32];
      long_form.sec_low     = ext_q.stamp.sec[31:0];
      long_form.payload     = ext_q.payload;
    end
    short_form.kind        = ext_q.kind;
    short_form.size        = 1'b0;
    short_form.port        = ext_q.port;
    short_form.speculative = ext_q.speculative;
    short_form.unlocked    = ext_q.unlocked;
    short_form.delta       = delta;
    short_form.payload     = ext_q.payload;
  end

  // Offered record
  logic out_clk;

  elt_clock_gate u_out_gate (
      .clk        (clk),
      .enable     (next_gap || next_record),
      .test_enable(1'b0),
      .gated_clk  (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (next_gap) begin
      out_long_q  <= 1'b1;
      out_data_q  <= long_form;
      out_stamp_q <= gap_time;
    end else begin
      out_long_q  <= !compact;
      out_data_q  <= compact ? {64'd0, short_form} : long_form;
      out_stamp_q <= ext_q.stamp;
    end
  end

  logic prev_clk;

  elt_clock_gate u_prev_gate (
      .clk        (clk),
      .enable     (written || !rst_n),
      .test_enable(1'b0),
      .gated_clk  (prev_clk)
  );

  always_ff @(posedge prev_clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
    end else begin
      prev_q <= out_stamp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_gap_q    <= 1'b0;
      prev_valid_q <= 1'b0;
      pending_q    <= '0;
      stream_sum_q <= '0;
      lost_count   <= '0;
      flush_q      <= '0;
    end else begin
      out_valid_q <= next_gap || next_record;
      out_gap_q   <= next_gap;

      prev_valid_q <= prev_valid;

      stream_sum_q <= stream_sum;
      pending_q    <= pending_next;
      lost_count   <= total_add[32] ? '1 : total_add[31:0];

      if (pending_q == '0 || next_gap) begin
        flush_q <= '0;
      end else if (flush_q != GapFlushCycles[FlushWidth-1:0]) begin
        flush_q <= flush_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Queue and handshake checks
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_push |-> queue_count_q < QueueCountWidth'(QueueDepth) || queue_pop);

  // The one neighbour kept per reference is on the side the capture wraps to
  a_neighbour_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_pop && !queue_head.at_last && !head_stale |->
      !(sec_up && !ref_low[LowSecWidth-1]) && !(sec_down && ref_low[LowSecWidth-1]));

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count_q != '0);

  // Log order: released keys never go back
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_push && !check_rec.two_step && last_valid |-> !capture_before(
      check_rec.key, last_key
  ));

  // Gap records carry a nonzero count and never come twice in a row
  a_gap_count :
  assert property (@(posedge clk) disable iff (!rst_n) gap_written |-> pending_q != '0);

  a_gap_at_last_written :
  assert property (@(posedge clk) disable iff (!rst_n) gap_written |-> out_stamp_q == prev_q);

  a_one_gap_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) gap_written |=> !gap_written);

  a_log_valid_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) log_rec.valid |-> log_ready);
`endif

endmodule
