// Reference input capture and periodic output against the PHC
//
// The next expected reference edge is kept as PHC nanoseconds and moved on by
// the period whenever the PHC passes it, so the nearest edge to a capture is
// known without a divide. A synchronized rising edge is turned into
// an offset in a few cycles and qualified by its width, then sent to the servo
// or counted as a discard by the window rules of the servo state. The periodic
// output keeps its own rise and fall times in the same way.
module elt_ref_io
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // Pins
  input  logic ref_in,
  output logic pps_out,

  // Settings
  input elt_ref_cfg_t cfg,

  // PHC
  input elt_time_t                  phc_time,
  input elt_time_t                  phc_time_next,
  input logic      [EpochWidth-1:0] phc_epoch,

  // Servo
  input  elt_servo_state_e servo_state,
  output elt_ref_sample_t  sample,

  // Status
  output elt_ref_status_t status
);

  localparam int unsigned SubNsBits = 8;
  localparam int unsigned TimeWidth = NsWidth + 1;
  localparam int unsigned FineWidth = TimeWidth + SubNsBits;
  localparam int unsigned WidthCountWidth = RefWindowWidth + 3;
  localparam int unsigned AdvanceWidth = 3;
  // Offsets stay within half a period, so 30 bits hold them in whole ns
  localparam int unsigned OffsetNsWidth = NsWidth;
  localparam int unsigned JudgeWidth = OffsetNsWidth + 1;

  // Mean delay from the pin to the PHC value seen with the first synchronized
  // high, 2.5 nominal core cycles in 2^-8 ns (6.945 ns). The PHC value held in
  // a cycle is the time of the edge that ends it, as for the stamps and
  // TIME_NS, so this is half a cycle of sampling, the second flop and that
  // last edge.
  localparam logic signed [OffsetWidth-1:0] SyncDelay = 40'sd1778;

  // The width is counted at 2.75 ns a cycle, 11 quarter ns against four times
  // the minimum width, so the threshold is a shift and not a multiply. A pulse
  // must then be 1% longer than the minimum.
  localparam logic [WidthCountWidth-1:0] WidthStep = 11;

  localparam logic [TimeWidth-1:0] SecondNs = TimeWidth'(NsPerSec);
  localparam logic [TimeWidth-1:0] SecondNegated = -SecondNs;

  typedef enum logic [2:0] {
    CapIdle,
    CapDiff,
    CapServe,
    CapSpace,
    CapDone
  } capture_e;

  // Synchronizer and edge
  logic                                ref_sync;
  logic                                ref_prev_q;
  logic                                rise;

  // PHC events
  logic        [       EpochWidth-1:0] epoch_q;
  logic                                epoch_change;
  logic                                rollover;
  logic                                rollover_next;
  logic                                rollover_q;
  logic        [          NsWidth-1:0] now_ns;
  logic        [          NsWidth-1:0] next_ns;

  // Expected edges
  logic        [          NsWidth-1:0] period_q;
  logic        [        TimeWidth-1:0] period_step;
  logic        [        TimeWidth-1:0] edge_next_q;
  logic        [        TimeWidth-1:0] edge_next_d;
  logic                                edge_write;
  logic                                edge_clk;
  logic                                advance;
  logic                                restart;
  logic                                refind;
  logic                                refinding_q;
  logic                                ref_enable_q;
  logic                                free_take_q;
  logic                                start_q;

  // Capture
  capture_e                            cap_q;
  logic        [        FineWidth-1:0] capture_fine;
  logic        [        TimeWidth-1:0] edge_base;
  logic signed [      OffsetWidth-1:0] offset_q;
  logic signed [      OffsetWidth-1:0] offset_d;
  logic                                near_next_q;
  logic                                near_next;
  logic                                capture_write;
  logic                                capture_clk;
  logic                                advanced_q;

  // Pulse width and classification
  logic                                pulse_q;
  logic        [  WidthCountWidth-1:0] width_count_q;
  logic        [  WidthCountWidth-1:0] width_needed;
  logic                                width_valid;
  logic                                pulse_short;
  logic                                pulse_valid;
  logic                                free_mode;
  logic                                check_mode;
  logic                                in_window;
  logic                                early;
  logic                                early_q;
  logic                                late_q;
  logic signed [       JudgeWidth-1:0] judge;
  logic signed [       JudgeWidth-1:0] window_ns;
  logic                                judge_low;
  logic                                judge_high;

  // Missing pulses
  logic                                served_prev_q;
  logic                                served_next_q;
  logic                                serve_prev_q;
  logic                                serve_next_q;
  logic                                missing;

  // Discards and the lost reference
  logic        [DiscardLimitWidth-1:0] discard_count_q;
  logic        [DiscardLimitWidth-1:0] good_count_q;
  logic                                glitch;
  logic                                discard;
  logic                                lost_q;
  logic        [     AdvanceWidth-1:0] advance_count_q;
  logic        [     AdvanceWidth-1:0] advance_snap_q;
  logic                                near_prev_q;
  logic        [     AdvanceWidth+1:0] index_step;
  logic signed [    OffsetNsWidth-1:0] offset_ns_new;
  logic signed [       JudgeWidth-1:0] offset_ns_diff;
  logic                                spacing_right_q;
  logic                                status_write;
  logic signed [    OffsetNsWidth-1:0] offset_ns_q;
  logic                                glitch_q;
  logic                                missing_q;
  logic                                sample_valid_q;
  logic                                status_clk;

  // Periodic output
  logic        [        TimeWidth-1:0] rise_q;
  logic        [        TimeWidth-1:0] fall_q;
  logic        [        TimeWidth-1:0] rise_d;
  logic        [        TimeWidth-1:0] fall_d;
  logic        [        TimeWidth-1:0] out_step;
  logic                                out_write;
  logic        [        TimeWidth-1:0] out_base;
  logic                                fall_carry;
  logic        [        TimeWidth-1:0] fall_wrap_sum;
  logic                                out_clk;
  logic                                out_refind_q;
  logic                                level_q;
  logic                                level_d;
  logic                                rise_due;
  logic                                fall_due;
  logic                                start_due;
  logic                                out_busy;
  logic                                out_search;
  logic                                rise_hit_q;
  logic                                start_hit_q;

  // Synchronizer
  elt_sync_bit u_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (ref_in),
    .q    (ref_sync)
  );

  // PHC events. The PHC's next-cycle time comes straight from its adder, so
  // only the output's compares use it and everything else follows phc_time.
  // A second boundary flips the seconds LSB.
  assign now_ns = phc_time.ns;
  assign next_ns = phc_time_next.ns;
  assign epoch_change = (phc_epoch != epoch_q);
  assign rollover = rollover_q;
  assign rollover_next = (phc_time_next.sec[0] != phc_time.sec[0]);

  // Expected edges
  assign period_step = (cfg.period == '0) ? SecondNs : TimeWidth'(cfg.period);
  assign refind      = epoch_change || start_q || (cfg.period != period_q)
                    || (cfg.ref_enable && !ref_enable_q);
  assign restart = refind || rollover;
  assign advance = !restart && (TimeWidth'(now_ns) >= edge_next_q);
  assign edge_write = restart || advance;

  // Only the next edge is kept. The advance compare needs it, and the last
  // edge is always one period before it, because a period change restarts.
  // An advance leaves the next edge below 2^30, since the PHC is.
  assign edge_next_d = restart ? period_step : TimeWidth'(edge_next_q[NsWidth-1:0]) + period_step;

  // No reset, because start_q restarts the search in the first cycle
  elt_clock_gate u_edge_gate (
    .clk        (clk),
    .enable     (edge_write),
    .test_enable(1'b0),
    .gated_clk  (edge_clk)
  );

  always_ff @(posedge edge_clk) begin
    edge_next_q <= edge_next_d;
  end

  // Capture: the offset to the next edge, then to the nearest one. With D
  // the offset to the last edge and P the period, the first step gives
  // D - P. The nearest edge is the next one when D >= P / 2, which is
  // ~(D - P) < P / 2, and otherwise P goes back on. In the first cycle of a
  // second the next edge is the first one of the new second.
  assign rise = ref_sync && !ref_prev_q;
  assign capture_fine = {1'b0, now_ns, phc_time.frac[FracWidth-1-:SubNsBits]};
  assign edge_base = rollover ? period_step : edge_next_q;
  assign near_next = ($signed(~offset_q) < $signed(OffsetWidth'({period_step, 7'd0})));
  assign capture_write = (cap_q == CapIdle && rise) || (cap_q == CapDiff && !near_next);

  always_comb begin
    if (cap_q == CapIdle) begin
      offset_d = OffsetWidth'(capture_fine) - OffsetWidth'({edge_base, SubNsBits'(0)}) - SyncDelay;
    end else begin
      offset_d = offset_q + OffsetWidth'({period_step, SubNsBits'(0)});
    end
  end

  // Data, read only in the capture sequence and with a sample
  elt_clock_gate u_capture_gate (
    .clk        (clk),
    .enable     (capture_write),
    .test_enable(1'b0),
    .gated_clk  (capture_clk)
  );

  always_ff @(posedge capture_clk) begin
    offset_q <= offset_d;
  end

  // Width
  assign width_needed = WidthCountWidth'({cfg.min_width, 2'd0});
  assign width_valid = (width_count_q >= width_needed);
  assign pulse_valid = pulse_q && (cap_q == CapDone) && width_valid;
  assign pulse_short = pulse_q && !width_valid && !ref_sync;

  // Width count, data read only while pulse_q is set
  logic width_start;
  logic width_step;
  logic width_clk;

  assign width_start = (cap_q == CapIdle) && rise && cfg.ref_enable && !refinding_q && !refind;
  assign width_step  = pulse_q && !width_valid && ref_sync && (cap_q != CapIdle);

  elt_clock_gate u_width_gate (
    .clk        (clk),
    .enable     (width_start | width_step),
    .test_enable(1'b0),
    .gated_clk  (width_clk)
  );

  always_ff @(posedge width_clk) begin
    if (width_start) begin
      width_count_q <= WidthStep;
    end else begin
      width_count_q <= width_count_q + WidthStep;
    end
  end

  // Window rules
  assign free_mode = (servo_state == ServoFreeRun) || (servo_state == ServoAcquire) || free_take_q;
  assign check_mode = cfg.ref_enable && !free_mode && !refinding_q;
  assign glitch = check_mode && !refind && (pulse_short || (pulse_valid && early));
  assign missing = check_mode && (advance || rollover) && !served_prev_q
                && !(pulse_valid && serve_prev_q);
  assign discard = glitch || missing;

  // One pair of window compares judges the offset, then the spacing to the
  // last offset a cycle later. The low side compares the ones' complement,
  // -v - 1 >= W, so that W needs no negation.
  assign offset_ns_new = OffsetNsWidth'(offset_q >>> SubNsBits);
  assign index_step     = (AdvanceWidth + 2)'(advance_snap_q) + (AdvanceWidth + 2)'(near_next_q)
                        - (AdvanceWidth + 2)'(near_prev_q);
  assign offset_ns_diff = JudgeWidth'(offset_ns_new) - JudgeWidth'(offset_ns_q);
  assign judge = (cap_q == CapServe) ? JudgeWidth'(offset_ns_new) : offset_ns_diff;
  assign window_ns = JudgeWidth'(cfg.window);
  assign judge_low = (~judge >= window_ns);
  assign judge_high = (judge > window_ns);
  assign early = early_q;
  assign in_window = !early_q && !late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_prev_q      <= 1'b0;
      start_q         <= 1'b1;
      epoch_q         <= '0;
      rollover_q      <= 1'b0;
      period_q        <= '0;
      ref_enable_q    <= 1'b0;
      refinding_q     <= 1'b1;
      free_take_q     <= 1'b0;
      cap_q           <= CapIdle;
      early_q         <= 1'b0;
      late_q          <= 1'b0;
      spacing_right_q <= 1'b0;
      near_next_q     <= 1'b0;
      advanced_q      <= 1'b0;
      pulse_q         <= 1'b0;
      served_prev_q   <= 1'b1;
      served_next_q   <= 1'b0;
      serve_prev_q    <= 1'b0;
      serve_next_q    <= 1'b0;
      discard_count_q <= '0;
      good_count_q    <= '0;
      lost_q          <= 1'b0;
      advance_count_q <= '0;
      advance_snap_q  <= '0;
      near_prev_q     <= 1'b0;
      sample_valid_q  <= 1'b0;
      glitch_q        <= 1'b0;
      missing_q       <= 1'b0;
    end else begin
      ref_prev_q     <= ref_sync;
      start_q        <= 1'b0;
      epoch_q        <= phc_epoch;
      rollover_q     <= rollover_next;
      period_q       <= cfg.period;
      ref_enable_q   <= cfg.ref_enable;
      sample_valid_q <= 1'b0;
      glitch_q       <= glitch;
      missing_q      <= missing;

      // Edge search after a step, a period change or an enable
      if (refind) begin
        refinding_q <= 1'b1;
      end else if (!advance) begin
        refinding_q <= 1'b0;
      end
      if (cfg.period != period_q) begin
        free_take_q <= 1'b1;
      end

      // Missing-pulse bookkeeping follows the expected edges
      if (refind) begin
        served_prev_q <= 1'b1;
        served_next_q <= 1'b0;
      end else if (advance || rollover) begin
        served_prev_q <= served_next_q;
        served_next_q <= 1'b0;
      end
      if ((advance || rollover) && advance_count_q != '1) begin
        advance_count_q <= advance_count_q + 1'b1;
      end

      // Capture sequence
      case (cap_q)
        CapIdle: begin
          if (width_start) begin
            cap_q          <= CapDiff;
            pulse_q        <= 1'b1;
            advanced_q     <= 1'b0;
            advance_snap_q <= advance_count_q + AdvanceWidth'(rollover && advance_count_q != '1);
          end
        end
        CapDiff: begin
          cap_q       <= CapServe;
          near_next_q <= near_next;
        end
        CapServe: begin
          cap_q   <= CapSpace;
          early_q <= judge_low;
          late_q  <= judge_high;
        end
        CapSpace: begin
          cap_q           <= CapDone;
          spacing_right_q <= (index_step == 1) && !judge_low && !judge_high;
        end
        default: ;
      endcase

      // A capture in the first cycle of a second is already taken against the
      // new second's edges, so that boundary does not count as a move
      if ((advance || rollover) && !(cap_q == CapIdle && rise && rollover)) begin
        advanced_q <= 1'b1;
      end

      // A pulse within the window serves its expected edge once it is valid,
      // so a short pulse at an expected edge leaves that edge missing. Until
      // then the edge it will serve moves back with every passed edge.
      if (advance || rollover) begin
        serve_prev_q <= serve_next_q;
        serve_next_q <= 1'b0;
      end
      if (cap_q == CapServe && !judge_low && !judge_high) begin
        if (near_next_q && !advanced_q && !(advance || rollover)) begin
          serve_next_q <= 1'b1;
        end else if (near_next_q || (!advanced_q && !(advance || rollover))) begin
          serve_prev_q <= 1'b1;
        end
      end
      if (pulse_valid && !refind) begin
        if (advance || rollover) begin
          if (serve_next_q) begin
            served_prev_q <= 1'b1;
          end
        end else begin
          if (serve_next_q) begin
            served_next_q <= 1'b1;
          end
          if (serve_prev_q) begin
            served_prev_q <= 1'b1;
          end
        end
      end
      if (refind || (pulse_q && (pulse_short || pulse_valid))) begin
        serve_prev_q <= 1'b0;
        serve_next_q <= 1'b0;
      end

      // End of a pulse
      if (pulse_q && (pulse_short || pulse_valid || refind)) begin
        pulse_q <= 1'b0;
        cap_q   <= CapIdle;
      end

      if (pulse_valid && !refind) begin
        near_prev_q     <= near_next_q;
        advance_count_q <= advance_count_q - advance_snap_q + AdvanceWidth'(advance || rollover);
        if (free_mode) begin
          sample_valid_q <= 1'b1;
          free_take_q <= 1'b0;
        end else if (in_window) begin
          sample_valid_q <= 1'b1;
        end
      end

      // Discards and the lost reference
      if (!cfg.ref_enable || servo_state == ServoFreeRun || servo_state == ServoAcquire) begin
        discard_count_q <= '0;
        good_count_q    <= '0;
        lost_q          <= 1'b0;
      end else begin
        if (discard) begin
          if (discard_count_q != '1) begin
            discard_count_q <= discard_count_q + 1'b1;
          end
          if (cfg.discard_limit != '0 && discard_count_q + 1'b1 >= cfg.discard_limit) begin
            lost_q <= 1'b1;
          end
        end else if (check_mode && pulse_valid && in_window) begin
          discard_count_q <= '0;
        end
        if (lost_q && pulse_valid && !refind) begin
          if (spacing_right_q) begin
            if (good_count_q + 1'b1 >= cfg.discard_limit) begin
              lost_q          <= 1'b0;
              discard_count_q <= '0;
              good_count_q    <= '0;
            end else begin
              good_count_q <= good_count_q + 1'b1;
            end
          end else begin
            good_count_q <= '0;
          end
        end
      end
    end
  end

  // Offset of the last valid pulse
  assign status_write = pulse_valid && !refind;

  // The gate also opens while rst_n is low, so the status resets on a clock
  // edge even when rst_n is low from power-up with no falling edge
  elt_clock_gate u_status_gate (
    .clk        (clk),
    .enable     (status_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (status_clk)
  );

  always_ff @(posedge status_clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_ns_q <= '0;
    end else begin
      offset_ns_q <= offset_ns_new;
    end
  end

  assign sample = '{valid: sample_valid_q, offset: offset_q};
  assign status = '{
          offset_ns: 32'(offset_ns_q),
          glitch: glitch_q,
          missing: missing_q,
          lost: lost_q
      };

  // Periodic output, first stage: the level from the next-cycle time. It
  // skips the cycle in which the second stage moves the rise and fall times.
  assign out_step = TimeWidth'(cfg.out_period);
  assign out_busy = rise_hit_q || start_hit_q || rollover || out_refind_q || epoch_change || start_q;
  assign rise_due = !out_busy && !rollover_next && (TimeWidth'(next_ns) >= rise_q);
  assign fall_due = !out_busy && (TimeWidth'(next_ns) >= fall_q);
  // In the two cycles after a second boundary the rise time is not yet loaded.
  // The nanoseconds are then below 4 and 8, so a few low bits of the start
  // decide whether it is due.
  assign start_due = !out_refind_q && !epoch_change && !start_q
                  && ((rollover_next && (cfg.out_start[NsWidth-1:2] == '0)
                       && (cfg.out_start[1:0] <= next_ns[1:0]))
                   || (rollover && !start_hit_q && (cfg.out_start[NsWidth-1:3] == '0)
                       && (cfg.out_start[2:0] <= next_ns[2:0])));

  always_comb begin
    level_d = level_q;
    if (epoch_change || start_q) begin
      level_d = 1'b0;
    end else if (rise_due || start_due) begin
      level_d = 1'b1;
    end else if (fall_due) begin
      level_d = 1'b0;
    end
  end

  // The pin follows level_q, not level_d, so it changes at the edge whose PHC
  // time (the value held in the cycle before it) first reaches the rise or
  // fall time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q     <= 1'b0;
      pps_out     <= 1'b0;
      rise_hit_q  <= 1'b0;
      start_hit_q <= 1'b0;
    end else begin
      level_q     <= level_d;
      pps_out     <= level_q && cfg.out_enable;
      rise_hit_q  <= rise_due;
      start_hit_q <= start_due;
    end
  end

  // Second stage: the next rise and this pulse's fall
  assign out_base   = start_hit_q ? TimeWidth'(cfg.out_start) : rise_q;
  assign out_search = out_refind_q && (TimeWidth'(now_ns) >= rise_q);

  // A fall time in the new second loses a second at the boundary. The carry
  // of that constant add replaces the compare against a second, and the add
  // stays apart from the width add because rollover has a large fanout and
  // must only pick the result.
  assign {fall_carry, fall_wrap_sum} = (TimeWidth + 1)'(fall_q) + (TimeWidth + 1)'(SecondNegated);

  always_comb begin
    out_write = 1'b1;
    rise_d    = out_base + out_step;
    // With a period of 0 the next rise is past every nanosecond of the second
    if (cfg.out_period == '0) begin
      rise_d[NsWidth] = 1'b1;
    end
    fall_d    = out_base + TimeWidth'(cfg.out_width);
    if (epoch_change || start_q) begin
      rise_d = TimeWidth'(cfg.out_start);
      fall_d = '0;
    end else if (rollover && !start_hit_q) begin
      rise_d = TimeWidth'(cfg.out_start);
      fall_d = fall_carry ? fall_wrap_sum : '0;
    end else if (out_search) begin
      fall_d = '0;
    end else if (!rise_hit_q && !start_hit_q) begin
      out_write = 1'b0;
    end
  end

  // No reset, because start_q holds the output off and loads both times in
  // the first cycle
  elt_clock_gate u_out_gate (
    .clk        (clk),
    .enable     (out_write),
    .test_enable(1'b0),
    .gated_clk  (out_clk)
  );

  always_ff @(posedge out_clk) begin
    rise_q <= rise_d;
    fall_q <= fall_d;
  end

  // After a step the rise times are found again before the output resumes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_refind_q <= 1'b1;
    end else if (epoch_change || start_q) begin
      out_refind_q <= 1'b1;
    end else if (!out_search && !rollover) begin
      out_refind_q <= 1'b0;
    end
  end

  logic unused;
  assign unused = ^{Cfg.NumPorts, phc_time.sec[SecWidth-1:1], phc_time_next.sec[SecWidth-1:1], phc_time_next.frac,
                    phc_time.frac[FracWidth-SubNsBits-1:0]};

`ifndef SYNTHESIS
  // Expected edges never run behind the PHC once found
  assert property (@(posedge clk) disable iff (!rst_n)
    !refinding_q && !edge_write |-> (TimeWidth'(now_ns) < edge_next_q));

  // A sample carries an offset within half a gap
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid_q |-> (offset_q <= $signed(
      OffsetWidth'({NsPerSec, 7'd0})
  )) && (offset_q >= -$signed(
      OffsetWidth'({NsPerSec, 7'd0})
  )));

  // Discards are reported only under the window rules
  assert property (@(posedge clk) disable iff (!rst_n) (glitch_q || missing_q) |-> $past(
      check_mode
  ));
`endif

endmodule
