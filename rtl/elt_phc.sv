// PTP hardware clock: accumulator, rate unit, scheduled step, slew and epoch
//
// The accumulator adds the addend to {ns, frac} every cycle. The fraction
// carry and the second rollover of the next cycle are both decided a cycle
// ahead, and the ns sum is carry-selected on the carry. The addend runs
// through a two-stage pipeline that joins the frequency-adjusted addend from
// the rate unit and the per-cycle slew extra, so the rollover lookahead sees
// the next addend.
module elt_phc
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // Host and servo commands
  input logic      [AddendWidth-1:0] addend_base,
  input logic      [  FreqWidth-1:0] freq_adj,
  input logic                        freq_load,
  input elt_step_t                   step_value,
  input logic                        step_load,
  input logic      [   SecWidth-1:0] set_sec,
  input logic      [    NsWidth-1:0] set_ns,
  input logic                        set_load,
  input elt_step_t                   servo_step,
  input logic                        servo_step_load,
  input logic      [           31:0] slew_offset,
  input logic      [            9:0] slew_rate,
  input logic                        slew_load,

  // Time
  output elt_time_t                   time_now,
  output elt_time_t                   time_next,
  output logic      [ EpochWidth-1:0] epoch,
  output logic      [   SecWidth-1:0] prev_sec_offset,
  output logic      [AddendWidth-1:0] addend_current,

  // Status
  output logic step_pending,
  output logic step_refused,
  output logic servo_step_refused,
  output logic step_done,
  output logic slew_active,
  output logic rate_busy,

  // Rate announcement for the port feed-forward
  output logic signed [RateWidth-1:0] rate_offset,
  output logic                        rate_change,

  // Step broadcast and echo
  output elt_step_cmd_t                    step_cmd,
  output logic                             step_cmd_valid,
  input  logic          [Cfg.NumPorts-1:0] step_echo,
  input  logic          [Cfg.NumPorts-1:0] port_included
);

  localparam int unsigned SlewRateWidth = 10;
  localparam int unsigned SlewOffsetWidth = 32;
  localparam int unsigned SlewExtraWidth = 31;
  localparam int unsigned SlewWidth = SlewExtraWidth + 1;
  localparam int unsigned SlewLeadWidth = 8;
  localparam int unsigned SlewSettleCycles = 4;
  localparam int unsigned SlewQueueDepth = 3;
  localparam int unsigned SlewQueueIndexWidth = 2;
  localparam int unsigned SlewQueueExtraWidth = 24;
  localparam int unsigned AdjustWidth = 38;
  localparam int unsigned OffsetSumWidth = AdjustWidth + 1;
  localparam int unsigned FracTotalWidth = FracWidth + 2;
  localparam int unsigned SplitLow = 20;
  localparam int unsigned SumGroupWidth = 8;
  localparam int unsigned SumGroups = (OffsetSumWidth + SumGroupWidth - 1) / SumGroupWidth;
  localparam logic [SlewRateWidth-1:0] SlewRateMax = 10'd500;
  localparam logic signed [RateWidth-1:0] RateMax = {1'b0, {(RateWidth - 1) {1'b1}}};
  localparam logic signed [RateWidth-1:0] RateMin = {1'b1, {(RateWidth - 1) {1'b0}}};

  // A slew extra the ports had, with the counter values of its first cycle
  // and of the write that ended it
  typedef struct packed {
    logic [SlewQueueExtraWidth-1:0] extra;
    logic                           negative;
    logic [SlewLeadWidth-1:0]       start;
    logic [SlewLeadWidth-1:0]       stop;
  } slew_segment_t;

  // Rollover test: with at most 256 ns added per cycle, ns can only pass
  // 10^9 from the last 1024-ns block, at its offset 512.
  localparam int unsigned BlockShift = 10;
  localparam logic [NsWidth-BlockShift-1:0] LastBlock = NsPerSec[NsWidth-1:BlockShift];
  localparam logic [BlockShift:0] LastBlockOffset = {1'b0, NsPerSec[BlockShift-1:0]};

  // Seconds plus a late bit. Bit i flips when every bit below it is one. The
  // test is split into bytes: whether every lower byte is all ones comes from
  // a register, so only a chain within one byte follows the late bit. A plain
  // + puts the late bit at the start of a 48-bit carry chain.
  localparam int unsigned SecGroupWidth = 8;
  localparam int unsigned SecGroups = SecWidth / SecGroupWidth;

  function automatic logic [SecGroups-1:0] lower_groups_ones(input logic [SecWidth-1:0] value);
    logic [SecGroups-1:0] ones;
    ones[0] = 1'b1;
    for (int unsigned g = 1; g < SecGroups; g++) begin
      ones[g] = ones[g-1] & (&value[g*SecGroupWidth-1-:SecGroupWidth]);
    end
    return ones;
  endfunction

  function automatic logic [SecWidth-1:0] carry_mask(input logic [SecWidth-1:0] value,
                                                     input logic [SecGroups-1:0] groups);
    logic [SecWidth-1:0] ones;
    for (int unsigned i = 0; i < SecWidth; i++) begin
      if (i % SecGroupWidth == 0) begin
        ones[i] = groups[i/SecGroupWidth];
      end else begin
        ones[i] = ones[i-1] & value[i-1];
      end
    end
    return ones;
  endfunction

  // Rate unit
  logic        [         AddendWidth-1:0] freq_addend;
  logic signed [         AdjustWidth-1:0] freq_offset;
  logic                                   slew_valid;
  logic        [      SlewExtraWidth-1:0] slew_extra;
  logic        [       SlewRateWidth-1:0] slew_rate_clamped;
  logic        [       SlewRateWidth-1:0] slew_rate_q;
  logic                                   slew_start;

  // Slew the ports are given
  logic        [       SlewLeadWidth-1:0] slew_cycle_q;
  logic        [       SlewLeadWidth-1:0] slew_cycle_next;
  logic                                   slew_wait_q;
  logic                                   slew_settle_q;
  logic                                   slew_hold_q;
  logic                                   slew_lead_q;
  logic                                   slew_negative_q;
  logic        [       SlewLeadWidth-1:0] slew_open_start_q;
  logic                                   slew_ports_take;
  logic                                   slew_close;
  logic                                   slew_told;

  // Segments ended in their lead, waiting for the PHC
  logic        [      SlewQueueDepth-1:0] slew_queue_valid_q;
  logic        [ SlewQueueIndexWidth-1:0] slew_queue_write_q;
  logic        [ SlewQueueIndexWidth-1:0] slew_queue_read_q;
  logic                                   slew_head_valid;
  logic                                   slew_push;
  logic                                   slew_head_take;

  // Slew the PHC takes
  logic                                   slew_open_take;
  logic                                   slew_take;
  logic                                   slew_counted_q;
  logic                                   slew_closed_q;
  logic                                   slew_run;
  logic                                   slew_run_done;
  logic                                   slew_close_run;
  logic        [       SlewLeadWidth-1:0] slew_phc_end_q;
  logic                                   slew_last_q;
  logic        [      SlewExtraWidth-1:0] slew_phc_extra_q;
  logic                                   slew_phc_negative_q;
  logic                                   slew_remainder_load;
  logic        [     SlewOffsetWidth-1:0] slew_whole_q;
  logic        [           FracWidth-1:0] slew_frac_q;
  logic                                   slew_borrow_q;
  logic                                   slew_whole_zero;
  logic                                   slew_last_next;
  logic        [     SlewOffsetWidth-1:0] slew_magnitude;
  logic        [             FracWidth:0] slew_frac_after;
  logic        [      SlewExtraWidth-1:0] slew_amount;

  // Addend pipeline. The slew extra of a cycle is held in ones' complement
  // with its sign, so the sign is only a sign extension and a carry-in.
  logic        [      SlewExtraWidth-1:0] slew_bits_q;
  logic                                   slew_sign_q;
  logic                                   slew_tail;
  logic        [      SlewExtraWidth-1:0] slew_rate_bits;
  logic                                   slew_rate_sign;
  logic        [      OffsetSumWidth-1:0] slew_rate_wide;
  logic        [         AddendWidth-1:0] addend_next_q;
  logic        [         AddendWidth-1:0] addend_q;
  logic        [         AddendWidth-1:0] slew_wide;
  logic        [         AddendWidth-1:0] addend_sum;
  logic                                   addend_low_carry;
  logic        [AddendWidth-SplitLow-1:0] addend_high0;
  logic        [AddendWidth-SplitLow-1:0] addend_high1;
  logic signed [      OffsetSumWidth-1:0] offset_sum;
  logic        [      OffsetSumWidth-1:0] offset_wide;
  logic signed [           RateWidth-1:0] offset_clamped;

  // Accumulator, time_now is the state and time_next its sum
  elt_time_t                              next_d;
  logic        [      AddendIntWidth-1:0] addend_int;
  logic        [      AddendIntWidth-1:0] addend_next_int;
  logic        [           FracWidth-1:0] frac_sum;
  logic                                   carry;
  logic        [      FracTotalWidth-1:0] frac_total;
  logic                                   carry_next;
  logic        [             NsWidth-1:0] ns_plain0;
  logic        [             NsWidth-1:0] ns_plain1;
  logic        [             NsWidth-1:0] ns_wrapped0;
  logic        [             NsWidth-1:0] ns_wrapped1;
  logic                                   wrap0_q;
  logic                                   wrap1_q;
  logic                                   wrap;
  logic        [           SecGroups-1:0] sec_groups_q;
  logic        [            SecWidth-1:0] sec_mask;

  // Rollover lookahead
  logic                                   now_last_block;
  logic        [            BlockShift:0] now_block_sum;
  logic                                   plain_wrap0;
  logic                                   plain_wrap1;
  logic                                   swap_last_block0;
  logic                                   swap_last_block1;
  logic        [            BlockShift:0] swap_block_sum0;
  logic        [            BlockShift:0] swap_block_sum1;
  logic                                   swap_wrap0;
  logic                                   swap_wrap1;

  // Step
  logic                                   swap;
  logic        [            SecWidth-1:0] swap_sec;
  logic        [           SecGroups-1:0] swap_sec_groups;
  logic        [             NsWidth-1:0] swap_ns;
  logic        [             NsWidth-1:0] swap_ns_carry0;
  logic        [             NsWidth-1:0] swap_ns_carry1;
  logic        [            SecWidth-1:0] step_sec;
  logic                                   step_sec_carry0;
  logic                                   step_sec_carry1;
  logic        [           SecGroups-1:0] step_sec_groups_q;
  logic                                   sec_offset_carry0;
  logic                                   sec_offset_carry1;
  logic        [          EpochWidth-1:0] epoch_q;
  logic        [            SecWidth-1:0] prev_sec_offset_q;

  // Slew command, rate 0 means 1 ppm and the rate is capped at 500 ppm
  always_comb begin
    slew_rate_clamped = slew_rate;
    if (slew_rate == '0) begin
      slew_rate_clamped = SlewRateWidth'(1);
    end else if (slew_rate > SlewRateMax) begin
      slew_rate_clamped = SlewRateMax;
    end
  end

  // Every write starts its slew at once and ends the extra the ports have.
  // The ports' extras form a sequence of segments, each stamped with a
  // free-running cycle counter, and the PHC replays the sequence 256 cycles
  // later. It starts a segment when the counter comes round to the segment's
  // start and stops it when the counter comes round to its stop.
  assign slew_start      = slew_load && (slew_offset != '0);
  assign slew_magnitude  = slew_offset[SlewOffsetWidth-1] ? -slew_offset : slew_offset;
  assign slew_cycle_next = slew_cycle_q + 1'b1;

  elt_phc_rate #(
    .SlewRateWidth (SlewRateWidth),
    .AdjustWidth   (AdjustWidth),
    .SlewExtraWidth(SlewExtraWidth)
  ) u_rate (
    .clk        (clk),
    .rst_n      (rst_n),
    .addend_base(addend_base),
    .freq_adj   (freq_adj),
    .freq_load  (freq_load),
    .slew_rate  (slew_rate_q),
    .slew_load  (slew_start),
    .slew_cancel(slew_load && !slew_start),
    .freq_addend(freq_addend),
    .freq_offset(freq_offset),
    .slew_valid (slew_valid),
    .slew_extra (slew_extra),
    .busy       (rate_busy)
  );

  // Ports' extra. The ports take a computed extra four cycles after it is
  // ready, 85 cycles after its write at the earliest. Segments then start at
  // least 85 cycles apart, so no more than three ended ones wait for the PHC.
  // The extra stays in the rate unit's register while the ports have it,
  // because only the next write starts a new computation.
  assign slew_ports_take = slew_settle_q && !slew_load && (slew_cycle_q == slew_open_start_q);
  assign slew_close      = slew_load && slew_hold_q;
  assign slew_push       = slew_close && slew_lead_q && !slew_open_take;
  assign slew_told       = slew_counted_q && !slew_lead_q && slew_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_cycle_q  <= '0;
      slew_wait_q   <= 1'b0;
      slew_settle_q <= 1'b0;
      slew_hold_q   <= 1'b0;
      slew_lead_q   <= 1'b0;
    end else begin
      slew_cycle_q <= slew_cycle_next;
      if (slew_load) begin
        slew_wait_q   <= slew_start;
        slew_settle_q <= 1'b0;
        slew_hold_q   <= 1'b0;
        slew_lead_q   <= 1'b0;
      end else begin
        if (slew_wait_q && slew_valid) begin
          slew_wait_q   <= 1'b0;
          slew_settle_q <= 1'b1;
        end
        if (slew_ports_take) begin
          slew_settle_q <= 1'b0;
          slew_hold_q   <= 1'b1;
          slew_lead_q   <= 1'b1;
        end else if (slew_told) begin
          slew_hold_q <= 1'b0;
        end
        if (slew_open_take) begin
          slew_lead_q <= 1'b0;
        end
      end
    end
  end

  // Rate and sign of the ports' slew. The rate unit checks the rate in every
  // cycle, so the rate is reset and its gate opens in reset.
  logic slew_load_clk;

  elt_clock_gate u_slew_load_gate (
    .clk        (clk),
    .enable     (slew_load | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (slew_load_clk)
  );

  always_ff @(posedge slew_load_clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_rate_q <= SlewRateWidth'(1);
    end else begin
      slew_rate_q <= slew_rate_clamped;
    end
  end

  always_ff @(posedge slew_load_clk) begin
    slew_negative_q <= slew_offset[SlewOffsetWidth-1];
  end

  // Start of the ports' segment, data only
  logic slew_open_clk;

  elt_clock_gate u_slew_open_gate (
    .clk        (clk),
    .enable     (slew_wait_q & slew_valid & ~slew_load),
    .test_enable(1'b0),
    .gated_clk  (slew_open_clk)
  );

  always_ff @(posedge slew_open_clk) begin
    slew_open_start_q <= slew_cycle_q + SlewLeadWidth'(SlewSettleCycles);
  end

  // Segments ended in their lead, entries data only
  slew_segment_t [SlewQueueDepth-1:0] slew_queue;
  slew_segment_t                      slew_head;

  for (genvar i = 0; i < SlewQueueDepth; i++) begin : g_slew_queue
    logic          entry_clk;
    slew_segment_t entry_q;

    elt_clock_gate u_entry_gate (
      .clk        (clk),
      .enable     (slew_push && (slew_queue_write_q == SlewQueueIndexWidth'(i))),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q.extra    <= slew_extra[SlewQueueExtraWidth-1:0];
      entry_q.negative <= slew_negative_q;
      entry_q.start    <= slew_open_start_q;
      entry_q.stop     <= slew_cycle_q;
    end

    assign slew_queue[i] = entry_q;
  end

  always_comb begin
    slew_head       = slew_queue[0];
    slew_head_valid = slew_queue_valid_q[0];
    for (int unsigned i = 1; i < SlewQueueDepth; i++) begin
      if (slew_queue_read_q == SlewQueueIndexWidth'(i)) begin
        slew_head       = slew_queue[i];
        slew_head_valid = slew_queue_valid_q[i];
      end
    end
  end

  assign slew_head_take = slew_head_valid && (slew_head.start == slew_cycle_next);

  function automatic logic [SlewQueueIndexWidth-1:0] queue_next(
      input logic [SlewQueueIndexWidth-1:0] index);
    return (index == SlewQueueIndexWidth'(SlewQueueDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_queue_valid_q <= '0;
      slew_queue_write_q <= '0;
      slew_queue_read_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < SlewQueueDepth; i++) begin
        if (slew_head_take && slew_queue_read_q == SlewQueueIndexWidth'(i)) begin
          slew_queue_valid_q[i] <= 1'b0;
        end
        if (slew_push && slew_queue_write_q == SlewQueueIndexWidth'(i)) begin
          slew_queue_valid_q[i] <= 1'b1;
        end
      end
      if (slew_head_take) begin
        slew_queue_read_q <= queue_next(slew_queue_read_q);
      end
      if (slew_push) begin
        slew_queue_write_q <= queue_next(slew_queue_write_q);
      end
    end
  end

  // PHC's segment. The PHC acts a cycle ahead of the stamps, because a taken
  // extra reaches the addend pipeline a cycle later. A segment still open at
  // the end of its lead is taken counted: it runs against the remainder of
  // the offset until a write stops it or the offset is used up. A segment
  // stopped in its lead is taken closed and needs no remainder, because 255
  // extras below 2^24 stay under the least offset of 1 ns.
  assign slew_open_take = slew_lead_q && (slew_open_start_q == slew_cycle_next);
  assign slew_take = slew_head_take || slew_open_take;
  assign slew_run = slew_counted_q || slew_closed_q;
  assign slew_run_done = slew_last_q || (slew_closed_q && (slew_phc_end_q == slew_cycle_next));
  assign slew_close_run = slew_close && !slew_push;

  // Slew consumption. The extra only reaches the fraction. Its borrow is
  // registered and taken from the whole ns a cycle later, so the remainder
  // is whole - borrow : frac. Rippling the borrow through the whole ns in the
  // same cycle missed the core clock. The last-cycle test runs one cycle
  // ahead, because the remainder after this cycle's extra is at most one
  // extra exactly when the remainder before it is at most two.
  assign slew_frac_after = {1'b0, slew_frac_q} - (FracWidth + 1)'(slew_phc_extra_q);
  assign slew_whole_zero = slew_whole_q == SlewOffsetWidth'(slew_borrow_q);
  assign slew_last_next = slew_whole_zero && (slew_frac_q <= {slew_phc_extra_q, 1'b0});
  assign slew_amount = slew_last_q ? SlewExtraWidth'(slew_frac_q) : slew_phc_extra_q;

  // The ports lose the extra once floor(R / 256) is at most the extra, R
  // being the remainder, which is for the last 256 extras of the run. An
  // extra of 2^24 or more, from a base far above nominal, makes all of the
  // last nanosecond the tail.
  assign slew_tail = slew_whole_zero && ((slew_phc_extra_q >> (FracWidth - SlewLeadWidth)) != '0
      || slew_frac_q[FracWidth-1:SlewLeadWidth] <= slew_phc_extra_q[FracWidth-SlewLeadWidth-1:0]);

  // The register holds the offset until the next write, so the remainder
  // takes it in any cycle in which the ports' segment is still ahead of the
  // PHC and no counted segment uses the remainder
  assign slew_remainder_load = (slew_wait_q || slew_settle_q || slew_lead_q) && !slew_load &&
                               !(slew_counted_q && !slew_last_q);

  // The offset is at least 1 ns and the extra below 1 ns, so the first extra
  // of a counted segment is never the last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_counted_q <= 1'b0;
      slew_closed_q  <= 1'b0;
      slew_last_q    <= 1'b0;
      slew_bits_q    <= '0;
      slew_sign_q    <= 1'b0;
    end else begin
      slew_bits_q <= '0;
      slew_sign_q <= 1'b0;
      if (slew_run) begin
        slew_bits_q <= slew_amount ^ {SlewExtraWidth{slew_phc_negative_q}};
        slew_sign_q <= slew_phc_negative_q;
        slew_last_q <= slew_counted_q && slew_last_next;
        if (slew_run_done) begin
          slew_counted_q <= 1'b0;
          slew_closed_q  <= 1'b0;
          slew_last_q    <= 1'b0;
        end else if (slew_close_run) begin
          slew_closed_q <= 1'b1;
        end
      end
      if (slew_take) begin
        slew_counted_q <= slew_open_take && !slew_load;
        slew_closed_q  <= slew_head_take || slew_load;
        slew_last_q    <= 1'b0;
      end
    end
  end

  // PHC's extra and sign, data only
  logic slew_phc_clk;

  elt_clock_gate u_slew_phc_gate (
    .clk        (clk),
    .enable     (slew_take),
    .test_enable(1'b0),
    .gated_clk  (slew_phc_clk)
  );

  always_ff @(posedge slew_phc_clk) begin
    if (slew_head_take) begin
      slew_phc_extra_q    <= SlewExtraWidth'(slew_head.extra);
      slew_phc_negative_q <= slew_head.negative;
    end else begin
      slew_phc_extra_q    <= slew_extra;
      slew_phc_negative_q <= slew_negative_q;
    end
  end

  // PHC's stop stamp, data only
  logic slew_stop_clk;

  elt_clock_gate u_slew_stop_gate (
    .clk        (clk),
    .enable     (slew_head_take | slew_close_run),
    .test_enable(1'b0),
    .gated_clk  (slew_stop_clk)
  );

  always_ff @(posedge slew_stop_clk) begin
    slew_phc_end_q <= slew_head_take ? slew_head.stop : slew_cycle_q;
  end

  // Slew remainder, data only
  logic slew_left_clk;

  elt_clock_gate u_slew_left_gate (
    .clk        (clk),
    .enable     (slew_remainder_load | slew_counted_q),
    .test_enable(1'b0),
    .gated_clk  (slew_left_clk)
  );

  always_ff @(posedge slew_left_clk) begin
    if (slew_remainder_load) begin
      slew_whole_q  <= slew_magnitude;
      slew_frac_q   <= '0;
      slew_borrow_q <= 1'b0;
    end else if (slew_last_q) begin
      slew_whole_q  <= '0;
      slew_frac_q   <= '0;
      slew_borrow_q <= 1'b0;
    end else begin
      slew_whole_q  <= slew_whole_q - SlewOffsetWidth'(slew_borrow_q);
      slew_frac_q   <= slew_frac_after[FracWidth-1:0];
      slew_borrow_q <= slew_frac_after[FracWidth];
    end
  end

  assign slew_active = slew_wait_q || slew_settle_q || slew_lead_q || (|slew_queue_valid_q) ||
                       slew_run;

  // Addend and rate offset, one stage after the slew extra. The addend sum
  // is carry-selected at bit SplitLow, because a 40-bit ripple add does not
  // fit in a core cycle.
  assign slew_wide = {{(AddendWidth - SlewExtraWidth) {slew_sign_q}}, slew_bits_q};
  assign {addend_low_carry, addend_sum[SplitLow-1:0]} =
      (SplitLow + 1)'(freq_addend[SplitLow-1:0]) + (SplitLow + 1)'(slew_wide[SplitLow-1:0])
      + (SplitLow + 1)'(slew_sign_q);
  assign addend_high0 = freq_addend[AddendWidth-1:SplitLow] + slew_wide[AddendWidth-1:SplitLow];
  assign addend_high1 = freq_addend[AddendWidth-1:SplitLow] + slew_wide[AddendWidth-1:SplitLow]
                      + 1'b1;
  assign addend_sum[AddendWidth-1:SplitLow] = addend_low_carry ? addend_high1 : addend_high0;

  // The rate offset is clamped and compared in the cycle of its sum, so that
  // sum is written as a carry lookahead over bytes
  function automatic logic [OffsetSumWidth-1:0] add_lookahead(
      input logic [OffsetSumWidth-1:0] a, input logic [OffsetSumWidth-1:0] b, input logic carry_in);
    logic [OffsetSumWidth-1:0] generate_bit;
    logic [OffsetSumWidth-1:0] propagate_bit;
    logic [OffsetSumWidth-1:0] bit_carry;
    logic [       SumGroups:0] group_carry;
    logic [     SumGroups-1:0] group_generate;
    logic [     SumGroups-1:0] group_propagate;
    generate_bit  = a & b;
    propagate_bit = a ^ b;
    for (int unsigned g = 0; g < SumGroups; g++) begin
      group_generate[g]  = 1'b0;
      group_propagate[g] = 1'b1;
      for (
          int unsigned i = g * SumGroupWidth; i < (g + 1) * SumGroupWidth && i < OffsetSumWidth; i++
      ) begin
        group_generate[g]  = generate_bit[i] | (propagate_bit[i] & group_generate[g]);
        group_propagate[g] = group_propagate[g] & propagate_bit[i];
      end
    end
    group_carry[0] = carry_in;
    for (int unsigned g = 0; g < SumGroups; g++) begin
      group_carry[g+1] = group_generate[g] | (group_propagate[g] & group_carry[g]);
    end
    for (int unsigned i = 0; i < OffsetSumWidth; i++) begin
      if (i % SumGroupWidth == 0) begin
        bit_carry[i] = group_carry[i/SumGroupWidth];
      end else begin
        bit_carry[i] = generate_bit[i-1] | (propagate_bit[i-1] & bit_carry[i-1]);
      end
    end
    return propagate_bit ^ bit_carry;
  endfunction

  assign offset_wide = OffsetSumWidth'(freq_offset);
  // The ports take their extra straight from the rate unit's register
  assign slew_rate_bits = (slew_extra ^ {SlewExtraWidth{slew_negative_q}})
                        & {SlewExtraWidth{slew_hold_q}};
  assign slew_rate_sign = slew_negative_q && slew_hold_q;
  assign slew_rate_wide = {{(OffsetSumWidth - SlewExtraWidth) {slew_rate_sign}}, slew_rate_bits};
  assign offset_sum = add_lookahead(offset_wide, slew_rate_wide, slew_rate_sign);

  always_comb begin
    offset_clamped = RateWidth'(offset_sum);
    if (offset_sum > OffsetSumWidth'(RateMax)) begin
      offset_clamped = RateMax;
    end else if (offset_sum < OffsetSumWidth'(RateMin)) begin
      offset_clamped = RateMin;
    end
  end

  // addend_q resets to zero so that time_next reads zero in the first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_next_q <= CoreAddendNominal;
      addend_q      <= '0;
      rate_offset   <= '0;
      rate_change   <= 1'b0;
    end else begin
      addend_next_q <= addend_sum;
      addend_q <= addend_next_q;
      rate_offset <= offset_clamped;
      rate_change <= (offset_clamped != rate_offset);
    end
  end

  assign addend_current = freq_addend;
  assign addend_int = addend_q[AddendWidth-1:FracWidth];
  assign addend_next_int = addend_next_q[AddendWidth-1:FracWidth];

  // Fraction add, ns carry-selected on its carry. The carry of the next
  // cycle's fraction add is found a cycle ahead from both addends, so every
  // select on it starts at a register. With S the sum of the fraction and
  // both addend fractions, the next carry is floor(S / 2^32) less this carry.
  assign frac_sum = time_now.frac + addend_q[FracWidth-1:0];
  assign frac_total = FracTotalWidth'(time_now.frac) + FracTotalWidth'(addend_q[FracWidth-1:0])
                    + FracTotalWidth'(addend_next_q[FracWidth-1:0]);
  assign carry_next = carry ? frac_total[FracWidth+1]
                            : (frac_total[FracWidth+1] | frac_total[FracWidth]);
  assign ns_plain0 = time_now.ns + NsWidth'(addend_int);
  assign ns_plain1 = time_now.ns + NsWidth'(addend_int) + 1'b1;
  assign ns_wrapped0 = time_now.ns + NsWidth'(addend_int) - NsPerSec;
  assign ns_wrapped1 = time_now.ns + NsWidth'(addend_int) + 1'b1 - NsPerSec;
  assign wrap = carry ? wrap1_q : wrap0_q;
  assign sec_mask = carry_mask(time_now.sec, sec_groups_q);

  always_comb begin
    next_d.frac = frac_sum;
    next_d.sec  = time_now.sec ^ (sec_mask & {SecWidth{wrap}});
    if (carry) begin
      next_d.ns = wrap1_q ? ns_wrapped1 : ns_plain1;
    end else begin
      next_d.ns = wrap0_q ? ns_wrapped0 : ns_plain0;
    end
    if (swap) begin
      next_d.sec = swap_sec;
      next_d.ns  = swap_ns;
    end
  end

  assign time_next = next_d;

  // Rollover of the next cycle, for either carry of either cycle. Without a
  // swap or a rollover now, next cycle's ns is time_now plus both addends and
  // carries, which stays within 512 ns of time_now.
  assign now_last_block = (time_now.ns[NsWidth-1:BlockShift] == LastBlock);
  assign now_block_sum = {1'b0, time_now.ns[BlockShift-1:0]} + (BlockShift + 1)'(addend_int)
                       + (BlockShift + 1)'(addend_next_int);
  assign plain_wrap0 = now_last_block && !wrap
                     && (now_block_sum + (BlockShift + 1)'(carry) >= LastBlockOffset);
  assign plain_wrap1 = now_last_block && !wrap
                     && (now_block_sum + (BlockShift + 1)'(carry) + 1'b1 >= LastBlockOffset);

  assign swap_last_block0 = (swap_ns_carry0[NsWidth-1:BlockShift] == LastBlock);
  assign swap_last_block1 = (swap_ns_carry1[NsWidth-1:BlockShift] == LastBlock);
  assign swap_block_sum0 = {1'b0, swap_ns_carry0[BlockShift-1:0]} + (BlockShift + 1)'(addend_next_int);
  assign swap_block_sum1 = {1'b0, swap_ns_carry1[BlockShift-1:0]} + (BlockShift + 1)'(addend_next_int);
  assign swap_wrap0 = carry ? swap_last_block1 && (swap_block_sum1 >= LastBlockOffset)
                            : swap_last_block0 && (swap_block_sum0 >= LastBlockOffset);
  assign swap_wrap1 = carry ? swap_last_block1 && (swap_block_sum1 + 1'b1 >= LastBlockOffset)
                            : swap_last_block0 && (swap_block_sum0 + 1'b1 >= LastBlockOffset);

  // The byte flags of the seconds trail time_now by a cycle. That is safe,
  // because a cycle with a rollover or a swap is never followed by a
  // rollover, except a swap that lands below the boundary, whose seconds the
  // step unit gives ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now     <= '0;
      carry        <= 1'b0;
      wrap0_q      <= 1'b0;
      wrap1_q      <= 1'b0;
      sec_groups_q <= SecGroups'(1);
    end else begin
      time_now     <= next_d;
      carry        <= carry_next;
      wrap0_q      <= swap ? swap_wrap0 : plain_wrap0;
      wrap1_q      <= swap ? swap_wrap1 : plain_wrap1;
      sec_groups_q <= swap ? swap_sec_groups : lower_groups_ones(time_now.sec);
    end
  end

  // Step scheduler
  elt_phc_step #(
    .NumPorts(Cfg.NumPorts)
  ) u_step (
    .clk               (clk),
    .rst_n             (rst_n),
    .step_value        (step_value),
    .step_load         (step_load),
    .set_sec           (set_sec),
    .set_ns            (set_ns),
    .set_load          (set_load),
    .servo_step        (servo_step),
    .servo_step_load   (servo_step_load),
    .now_sec           (time_now.sec),
    .now_ns            (time_now.ns),
    .addend_int        (addend_int),
    .addend_next_int   (addend_next_int),
    .frac_carry        (carry),
    .epoch             (epoch_q),
    .swap              (swap),
    .swap_sec          (swap_sec),
    .swap_sec_groups   (swap_sec_groups),
    .swap_ns           (swap_ns),
    .swap_ns_carry0    (swap_ns_carry0),
    .swap_ns_carry1    (swap_ns_carry1),
    .step_sec          (step_sec),
    .step_sec_carry0   (step_sec_carry0),
    .step_sec_carry1   (step_sec_carry1),
    .step_pending      (step_pending),
    .step_refused      (step_refused),
    .servo_step_refused(servo_step_refused),
    .step_done         (step_done),
    .step_cmd          (step_cmd),
    .step_cmd_valid    (step_cmd_valid),
    .step_echo         (step_echo),
    .port_included     (port_included)
  );

  // Epoch and seconds offset change with time_now, a cycle after the swap.
  // The offset is the step's seconds or one more, chosen last by the carry.
  // The step's seconds are ready microseconds before T, so their byte flags
  // come from a register and only a byte's chain follows the carry select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sec_groups_q <= SecGroups'(1);
    end else begin
      step_sec_groups_q <= lower_groups_ones(step_sec);
    end
  end

  assign sec_offset_carry0 = step_sec_carry0 ^ time_now.sec[0] ^ wrap0_q;
  assign sec_offset_carry1 = step_sec_carry1 ^ time_now.sec[0] ^ wrap1_q;

  // Both change only at a swap, so they sit behind a clock gate. The gate
  // also opens in reset, so they take their reset value on a clock edge.
  logic swap_clk;

  elt_clock_gate u_swap_gate (
    .clk        (clk),
    .enable     (swap | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (swap_clk)
  );

  always_ff @(posedge swap_clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q           <= '0;
      prev_sec_offset_q <= '0;
    end else begin
      epoch_q <= epoch_q + 1'b1;
      prev_sec_offset_q <= step_sec ^ (carry_mask(
          step_sec, step_sec_groups_q
      ) & {SecWidth{carry ? sec_offset_carry1 : sec_offset_carry0}});
    end
  end

  assign epoch           = epoch_q;
  assign prev_sec_offset = prev_sec_offset_q;
`ifndef SYNTHESIS
  localparam int unsigned LinearWidth = 128;

  // Time as one number modulo the 48-bit seconds' span, so that the checks
  // below hold across the wrap to second 0
  localparam logic [LinearWidth-1:0] LinearSpan =
      ((LinearWidth'(1) << SecWidth) * LinearWidth'(NsPerSec)) << FracWidth;

  function automatic logic [LinearWidth-1:0] linear(elt_time_t value);
    return ((LinearWidth'(value.sec) * LinearWidth'(NsPerSec)) + LinearWidth'(value.ns)) << FracWidth
           | LinearWidth'(value.frac);
  endfunction

  function automatic logic [LinearWidth-1:0] linear_add(input logic [LinearWidth-1:0] value,
                                                        input logic [LinearWidth-1:0] amount);
    logic [LinearWidth-1:0] sum;
    sum = value + amount;
    return (sum >= LinearSpan) ? sum - LinearSpan : sum;
  endfunction

  logic                          past_valid_q;
  logic signed [  SlewWidth-1:0] slew_q;
  logic        [AddendWidth-1:0] freq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      slew_q       <= '0;
      freq_q       <= CoreAddendNominal;
    end else begin
      past_valid_q <= 1'b1;
      slew_q       <= $signed({slew_sign_q, slew_bits_q}) + SlewWidth'(slew_sign_q);
      freq_q       <= freq_addend;
    end
  end

  a_carry_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    {32'd0, carry} == (({1'b0, time_now.frac} + {1'b0, addend_q[FracWidth-1:0]}) >> FracWidth));

  a_sec_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrap && !swap |-> sec_groups_q == lower_groups_ones(
      time_now.sec
  ));

  a_ns_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_now.ns < NsPerSec && time_next.ns < NsPerSec);

  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |-> linear(
      time_next
  ) == linear_add(
      linear(time_now), LinearWidth'(addend_q)
  ));

  // Forward by less than half the span
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && (epoch == $past(
      epoch
  )) |-> linear_add(
      linear(time_now), LinearSpan - $past(linear(time_now))
  ) < (LinearSpan >> 1));

  a_addend_sum :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      {1'b0, addend_next_q}
  ) == $signed(
      {1'b0, freq_q}
  ) + (AddendWidth + 1)'(slew_q));

  // A new extra is at most 500 ppm of the base it was computed from. A base
  // load aborts the job, so that is the base of the cycle before the result.
  // Time only takes extras the ports had, so the bound holds for time too.
  a_slew_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_valid |-> 64'(slew_extra) * 64'(2000) <= 64'($past(addend_base)));

  // Slew history. Time's extra of each cycle is the extra the ports had 256
  // cycles before, except for the last part of an offset used up.
  localparam int unsigned SlewHistoryDepth = 2 ** SlewLeadWidth;

  logic signed [      SlewWidth-1:0] ports_extra;
  logic signed [      SlewWidth-1:0] time_extra;
  logic signed [      SlewWidth-1:0] ports_history    [SlewHistoryDepth];
  logic signed [      SlewWidth-1:0] ports_lagged;
  logic        [    SlewLeadWidth:0] history_cycles_q;
  logic                              slew_partial_q;
  logic        [SlewOffsetWidth-1:0] ports_offset_q;
  logic        [  SlewLeadWidth-1:0] segment_length;

  assign ports_extra = $signed({slew_rate_sign, slew_rate_bits}) + SlewWidth'(slew_rate_sign);
  assign time_extra = $signed({slew_sign_q, slew_bits_q}) + SlewWidth'(slew_sign_q);
  assign ports_lagged = ports_history[slew_cycle_q];
  assign segment_length = slew_cycle_q - slew_open_start_q;

  always_ff @(posedge clk) begin
    ports_history[slew_cycle_q] <= ports_extra;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_cycles_q <= '0;
      slew_partial_q   <= 1'b0;
      ports_offset_q   <= '0;
    end else begin
      if (!history_cycles_q[SlewLeadWidth]) begin
        history_cycles_q <= history_cycles_q + 1'b1;
      end
      slew_partial_q <= slew_run && slew_last_q;
      if (slew_load) begin
        ports_offset_q <= slew_magnitude;
      end
    end
  end

  a_slew_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    history_cycles_q[SlewLeadWidth] && !slew_partial_q |-> time_extra == ports_lagged);

  // The offset is never used up while the ports still have the extra
  a_slew_used_up_told :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_run && slew_last_q |-> !(slew_hold_q && !slew_lead_q));

  // One extra at a time, segments in the order the ports had them
  a_slew_one_extra :
  assert property (@(posedge clk) disable iff (!rst_n) slew_take |-> !slew_run || slew_run_done);

  a_slew_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) slew_open_take |-> slew_queue_valid_q == '0);

  a_slew_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_push && slew_queue_valid_q[slew_queue_write_q] |->
        slew_head_take && slew_queue_read_q == slew_queue_write_q);

  // A queued segment ends inside its lead, fits the queue's extra width and
  // never needs the remainder
  a_slew_queue_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_push |-> segment_length >= 1 && segment_length <= SlewLeadWidth'(254));

  a_slew_queue_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_push |-> (slew_extra >> SlewQueueExtraWidth) == '0);

  a_slew_queue_no_remainder :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_push |-> 64'(slew_extra) * 64'(segment_length) < {ports_offset_q, 32'd0});

  // A counted segment starts from the whole offset
  a_slew_remainder_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_open_take && !slew_load |->
        slew_whole_q == slew_magnitude && slew_frac_q == '0 && !slew_borrow_q);

  a_step_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> step_pending ##1 !swap);

  a_rate_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q |-> rate_change == (rate_offset != $past(
      rate_offset
  )));
`endif

endmodule
