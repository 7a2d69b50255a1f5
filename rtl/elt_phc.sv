// PTP hardware clock: accumulator, rate unit, scheduled step, slew and epoch
//
// The accumulator adds the addend to {ns, frac} every cycle and keeps a
// registered copy one cycle behind, so time_next and time_now both come from
// flops. The ns sum is carry-selected on the fraction carry, and the second
// rollover of the next cycle is decided from the selected ns one cycle ahead.
// The addend runs through a short pipeline that joins the frequency-adjusted
// addend from the rate unit and the per-cycle slew extra.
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
  localparam int unsigned SlewLeftWidth = SlewOffsetWidth + FracWidth;
  localparam int unsigned SlewExtraWidth = 31;
  localparam int unsigned SlewWidth = SlewExtraWidth + 1;
  localparam int unsigned AdjustWidth = 38;
  localparam int unsigned OffsetSumWidth = AdjustWidth + 1;
  localparam logic [SlewRateWidth-1:0] SlewRateMax = 10'd500;
  localparam logic signed [RateWidth-1:0] RateMax = {1'b0, {(RateWidth - 1) {1'b1}}};
  localparam logic signed [RateWidth-1:0] RateMin = {1'b1, {(RateWidth - 1) {1'b0}}};

  // Rollover test: with at most 256 ns added per cycle, ns can only pass
  // 10^9 from the last 1024-ns block, at its offset 512.
  localparam int unsigned BlockShift = 10;
  localparam logic [NsWidth-BlockShift-1:0] LastBlock = NsPerSec[NsWidth-1:BlockShift];
  localparam logic [BlockShift:0] LastBlockOffset = {1'b0, NsPerSec[BlockShift-1:0]};

  // Seconds plus a late bit. Bit i flips when every bit below it is one, and
  // the late bit enters only at the last gate. A plain + puts it at the
  // start of a 48-bit carry chain.
  function automatic logic [SecWidth-1:0] ones_below(input logic [SecWidth-1:0] value);
    logic [SecWidth-1:0] ones;
    ones[0] = 1'b1;
    for (int unsigned i = 1; i < SecWidth; i++) begin
      ones[i] = ones[i-1] & value[i-1];
    end
    return ones;
  endfunction

  // Rate unit
  logic        [    AddendWidth-1:0] freq_addend;
  logic signed [    AdjustWidth-1:0] freq_offset;
  logic                              slew_valid;
  logic        [ SlewExtraWidth-1:0] slew_extra;
  logic        [  SlewRateWidth-1:0] slew_rate_clamped;
  logic        [  SlewRateWidth-1:0] slew_rate_q;
  logic                              slew_start;

  // Slew
  logic                              slew_wait_q;
  logic                              slew_run_q;
  logic                              slew_negative_q;
  logic        [  SlewLeftWidth-1:0] slew_left_q;
  logic        [  SlewLeftWidth-1:0] slew_left_after;
  logic                              slew_last_next;
  logic        [SlewOffsetWidth-1:0] slew_magnitude;
  logic        [      FracWidth:0]   slew_frac_after;
  logic        [SlewOffsetWidth-1:0] slew_whole_less;

  // Addend pipeline, the rate unit and slew outputs are three stages ahead
  logic                              slew_last_q;
  logic        [ SlewExtraWidth-1:0] slew_ahead_q;
  logic                              slew_ahead_negative;
  logic        [    AddendWidth-1:0] slew_ahead_addend;
  logic        [ OffsetSumWidth-1:0] slew_ahead_offset;
  logic        [    AddendWidth-1:0] addend_ahead_q;
  logic        [    AddendWidth-1:0] addend_next_q;
  logic        [    AddendWidth-1:0] addend_q;
  logic signed [ OffsetSumWidth-1:0] offset_sum_q;
  logic                              freq_valid;
  logic                              freq_valid_q;
  logic        [    AddendWidth-1:0] freq_q;
  logic signed [ OffsetSumWidth-1:0] offset_sum;
  logic signed [      RateWidth-1:0] offset_clamped;

  // Accumulator, time_now is the state and time_next its sum
  elt_time_t                         next_d;
  logic        [ AddendIntWidth-1:0] addend_int;
  logic        [ AddendIntWidth-1:0] addend_next_int;
  logic        [      FracWidth-1:0] frac_sum;
  logic                              carry;
  logic        [        NsWidth-1:0] ns_plain0;
  logic        [        NsWidth-1:0] ns_plain1;
  logic        [        NsWidth-1:0] ns_wrapped0;
  logic        [        NsWidth-1:0] ns_wrapped1;
  logic                              wrap0_q;
  logic                              wrap1_q;
  logic                              wrap;
  logic        [       SecWidth-1:0] sec_ones;

  // Rollover lookahead
  logic                              now_last_block;
  logic        [       BlockShift:0] now_block_sum;
  logic                              plain_wrap0;
  logic                              plain_wrap1;
  logic                              swap_last_block0;
  logic                              swap_last_block1;
  logic        [       BlockShift:0] swap_block_sum0;
  logic        [       BlockShift:0] swap_block_sum1;
  logic                              swap_wrap0;
  logic                              swap_wrap1;

  // Step
  logic                              swap;
  logic        [       SecWidth-1:0] swap_sec;
  logic        [        NsWidth-1:0] swap_ns;
  logic        [        NsWidth-1:0] swap_ns_carry0;
  logic        [        NsWidth-1:0] swap_ns_carry1;
  logic        [       SecWidth-1:0] step_sec;
  logic                              step_sec_carry0;
  logic                              step_sec_carry1;
  logic        [       SecWidth-1:0] step_sec_ones;
  logic                              sec_offset_carry0;
  logic                              sec_offset_carry1;
  logic        [     EpochWidth-1:0] epoch_q;
  logic        [       SecWidth-1:0] prev_sec_offset_q;

  // Slew command, rate 0 means 1 ppm and the rate is capped at 500 ppm
  always_comb begin
    slew_rate_clamped = slew_rate;
    if (slew_rate == '0) begin
      slew_rate_clamped = SlewRateWidth'(1);
    end else if (slew_rate > SlewRateMax) begin
      slew_rate_clamped = SlewRateMax;
    end
  end

  assign slew_magnitude = slew_offset[SlewOffsetWidth-1] ? -slew_offset : slew_offset;
  assign slew_start     = slew_load && (slew_offset != '0);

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
    .freq_addend(freq_addend),
    .freq_offset(freq_offset),
    .freq_valid (freq_valid),
    .slew_valid (slew_valid),
    .slew_extra (slew_extra),
    .busy       (rate_busy)
  );

  // Slew consumption. The extra only reaches the fraction, so the whole ns
  // take the fraction's borrow through a select between a ready decrement
  // and no change. The last-cycle test runs one cycle ahead, because the
  // remainder after this cycle's extra is at most one extra exactly when the
  // remainder before it is at most two.
  assign slew_frac_after = {1'b0, slew_left_q[FracWidth-1:0]} - (FracWidth + 1)'(slew_extra);
  assign slew_whole_less = slew_left_q[SlewLeftWidth-1:FracWidth] - 1'b1;
  assign slew_left_after = {slew_frac_after[FracWidth] ? slew_whole_less
                                                       : slew_left_q[SlewLeftWidth-1:FracWidth],
                            slew_frac_after[FracWidth-1:0]};
  assign slew_last_next  = (slew_left_q[SlewLeftWidth-1:FracWidth] == '0)
                        && (slew_left_q[FracWidth-1:0] <= {slew_extra, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_rate_q     <= SlewRateWidth'(1);
      slew_wait_q     <= 1'b0;
      slew_run_q      <= 1'b0;
      slew_last_q     <= 1'b0;
      slew_negative_q <= 1'b0;
      slew_left_q     <= '0;
      slew_ahead_q    <= '0;
    end else begin
      slew_ahead_q <= '0;
      if (slew_load) begin
        // A new slew replaces the running one at once
        slew_rate_q     <= slew_rate_clamped;
        slew_wait_q     <= slew_start;
        slew_run_q      <= 1'b0;
        slew_negative_q <= slew_offset[SlewOffsetWidth-1];
        slew_left_q     <= {slew_magnitude, {FracWidth{1'b0}}};
      end else if (slew_wait_q && slew_valid) begin
        // The offset is at least 1 ns and the extra below 1 ns, so the first
        // cycle is never the last
        slew_wait_q <= 1'b0;
        slew_run_q  <= 1'b1;
        slew_last_q <= 1'b0;
      end else if (slew_run_q) begin
        slew_ahead_q <= slew_last_q ? SlewExtraWidth'(slew_left_q) : slew_extra;
        slew_left_q  <= slew_last_q ? '0 : slew_left_after;
        slew_last_q  <= slew_last_next;
        if (slew_last_q) begin
          slew_run_q <= 1'b0;
        end
      end
    end
  end

  assign slew_active = slew_wait_q || slew_run_q;

  // Addend pipeline. The slew sign is applied in the adders. A new slew
  // changes slew_negative_q only in a cycle that leaves slew_ahead_q zero.
  assign slew_ahead_negative = slew_negative_q;
  assign slew_ahead_addend = AddendWidth'(slew_ahead_q) ^ {AddendWidth{slew_ahead_negative}};
  assign slew_ahead_offset = OffsetSumWidth'(slew_ahead_q) ^ {OffsetSumWidth{slew_ahead_negative}};
  assign offset_sum = OffsetSumWidth'(freq_offset) + slew_ahead_offset
                    + OffsetSumWidth'(slew_ahead_negative);

  always_comb begin
    offset_clamped = RateWidth'(offset_sum_q);
    if (offset_sum_q > OffsetSumWidth'(RateMax)) begin
      offset_clamped = RateMax;
    end else if (offset_sum_q < OffsetSumWidth'(RateMin)) begin
      offset_clamped = RateMin;
    end
  end

  // addend_q resets to zero so that time_next reads zero in the first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_ahead_q <= CoreAddendNominal;
      addend_next_q  <= CoreAddendNominal;
      addend_q       <= '0;
      freq_valid_q   <= 1'b0;
      offset_sum_q   <= '0;
      rate_offset    <= '0;
      rate_change    <= 1'b0;
    end else begin
      addend_ahead_q <= freq_addend + slew_ahead_addend + AddendWidth'(slew_ahead_negative);
      addend_next_q  <= addend_ahead_q;
      addend_q       <= addend_next_q;
      freq_valid_q   <= freq_valid;
      offset_sum_q <= offset_sum;
      rate_offset  <= offset_clamped;
      rate_change  <= (offset_clamped != rate_offset);
    end
  end

  // Addend readback, in step with the addend pipeline
  logic freq_clk;

  elt_clock_gate u_freq_gate (
    .clk        (clk),
    .enable     (freq_valid_q | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (freq_clk)
  );

  always_ff @(posedge freq_clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= CoreAddendNominal;
    end else begin
      freq_q <= freq_addend;
    end
  end

  assign addend_current    = freq_q;
  assign addend_int        = addend_q[AddendWidth-1:FracWidth];
  assign addend_next_int   = addend_next_q[AddendWidth-1:FracWidth];

  // Fraction add, ns carry-selected on its carry
  assign {carry, frac_sum} = {1'b0, time_now.frac} + {1'b0, addend_q[FracWidth-1:0]};
  assign ns_plain0         = time_now.ns + NsWidth'(addend_int);
  assign ns_plain1         = time_now.ns + NsWidth'(addend_int) + 1'b1;
  assign ns_wrapped0       = time_now.ns + NsWidth'(addend_int) - NsPerSec;
  assign ns_wrapped1       = time_now.ns + NsWidth'(addend_int) + 1'b1 - NsPerSec;
  assign wrap              = carry ? wrap1_q : wrap0_q;
  assign sec_ones          = ones_below(time_now.sec);

  always_comb begin
    next_d.frac = frac_sum;
    next_d.sec  = time_now.sec ^ (sec_ones & {SecWidth{wrap}});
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= '0;
      wrap0_q  <= 1'b0;
      wrap1_q  <= 1'b0;
    end else begin
      time_now <= next_d;
      wrap0_q  <= swap ? swap_wrap0 : plain_wrap0;
      wrap1_q  <= swap ? swap_wrap1 : plain_wrap1;
    end
  end

  // Step scheduler
  elt_phc_step #(
    .NumPorts(Cfg.NumPorts)
  ) u_step (
    .clk            (clk),
    .rst_n          (rst_n),
    .step_value     (step_value),
    .step_load      (step_load),
    .set_sec        (set_sec),
    .set_ns         (set_ns),
    .set_load       (set_load),
    .servo_step     (servo_step),
    .servo_step_load(servo_step_load),
    .now_sec        (time_now.sec),
    .now_ns         (time_now.ns),
    .addend_int     (addend_int),
    .addend_next_int(addend_next_int),
    .frac_carry     (carry),
    .epoch          (epoch_q),
    .swap           (swap),
    .swap_sec       (swap_sec),
    .swap_ns        (swap_ns),
    .swap_ns_carry0 (swap_ns_carry0),
    .swap_ns_carry1 (swap_ns_carry1),
    .step_sec       (step_sec),
    .step_sec_carry0(step_sec_carry0),
    .step_sec_carry1(step_sec_carry1),
    .step_pending   (step_pending),
    .step_refused   (step_refused),
    .servo_step_refused(servo_step_refused),
    .step_done      (step_done),
    .step_cmd       (step_cmd),
    .step_cmd_valid (step_cmd_valid),
    .step_echo      (step_echo),
    .port_included  (port_included)
  );

  // Epoch and seconds offset change with time_now, a cycle after the swap.
  // The offset is the step's seconds or one more, chosen last by the carry.
  // The step's seconds are prepared microseconds before T, so the carry mask is taken from
  // a register and only the carry select is left in the swap cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sec_ones <= '0;
    end else begin
      step_sec_ones <= ones_below(step_sec);
    end
  end

  assign sec_offset_carry0 = step_sec_carry0 ^ time_now.sec[0] ^ wrap0_q;
  assign sec_offset_carry1 = step_sec_carry1 ^ time_now.sec[0] ^ wrap1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q           <= '0;
      prev_sec_offset_q <= '0;
    end else if (swap) begin
      epoch_q           <= epoch_q + 1'b1;
      prev_sec_offset_q <= step_sec ^ (step_sec_ones
                                     & {SecWidth{carry ? sec_offset_carry1 : sec_offset_carry0}});
    end
  end

  assign epoch           = epoch_q;
  assign prev_sec_offset = prev_sec_offset_q;

`ifndef SYNTHESIS
  localparam int unsigned LinearWidth = 128;

  function automatic logic [LinearWidth-1:0] linear(elt_time_t value);
    return ((LinearWidth'(value.sec) * LinearWidth'(NsPerSec)) + LinearWidth'(value.ns)) << FracWidth
           | LinearWidth'(value.frac);
  endfunction

  logic                        past_valid_q;
  logic signed [SlewWidth-1:0] slew_next_q;
  logic signed [SlewWidth-1:0] slew_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      slew_next_q  <= '0;
      slew_q       <= '0;
    end else begin
      past_valid_q <= 1'b1;
      slew_next_q  <= slew_negative_q ? -SlewWidth'(slew_ahead_q) : SlewWidth'(slew_ahead_q);
      slew_q       <= slew_next_q;
    end
  end

  a_ns_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_now.ns < NsPerSec && time_next.ns < NsPerSec);

  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |-> linear(
      time_next
  ) == linear(
      time_now
  ) + LinearWidth'(addend_q));

  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && (epoch == $past(
      epoch
  )) |-> linear(
      time_now
  ) >= $past(
      linear(time_now)
  ));

  a_addend_sum :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      {1'b0, addend_next_q}
  ) == $signed(
      {1'b0, freq_q}
  ) + (AddendWidth + 1)'(slew_q));

  a_slew_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((slew_q < 0 ? -64'(slew_q) : 64'(slew_q)) * 64'(2000)) <= 64'(addend_base));

  a_step_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> step_pending ##1 !swap);

  a_rate_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q |-> rate_change == (rate_offset != $past(
      rate_offset
  )));
`endif

endmodule
