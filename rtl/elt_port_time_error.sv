// Marker error sequencer of the port time core: mirror advance and PHC compare
//
// We serve one marker at a time over a short sequence that reuses a single
// adder. The PHC capture, less the synchronizer delay and the marker's wait,
// is taken first, then the port's mirror is read from the state register file,
// advanced by 256 addends and by any step in flight, and compared with the
// capture in the capture's own epoch. The result is a signed error for the loop
// and, for a large one, the step that takes it out. Idle cycles refresh the
// feed-forward term.
module elt_port_time_error
  import elt_pkg::*;
#(
  parameter int unsigned NumPorts       = 4,
  parameter int unsigned PortIdWidth    = (NumPorts > 1) ? $clog2(NumPorts) : 1,
  parameter int unsigned AgeWidth       = 6,
  parameter int unsigned NsFracWidth    = NsWidth + 16,
  parameter int unsigned LoopErrorWidth = 24,
  parameter int unsigned FeedWidth      = TrimWidth + 2,
  // Whole core cycles between the port edge and the marker at the core
  parameter int unsigned SyncCycles     = 2
) (
  input logic clk,
  input logic rst_n,

  // Marker served this cycle
  output logic                           serve_ready,
  input  logic                           serve_valid,
  input  logic         [PortIdWidth-1:0] serve_port,
  input  logic         [   AgeWidth-1:0] serve_age,
  input  elt_pt_echo_t                   serve_echo,
  input  elt_time_t                      phc_time,
  input  logic         [ EpochWidth-1:0] phc_epoch,
  input  logic signed  [  RateWidth-1:0] rate_offset,
  input  logic         [   NumPorts-1:0] in_reset,

  // Per-port state in flip-flops
  input logic [NumPorts-1:0]                  state_valid,
  input logic [NumPorts-1:0][ EpochWidth-1:0] mirror_epoch,
  input logic [NumPorts-1:0]                  step_seq,
  input logic [NumPorts-1:0]                  echo_trim_seq,
  input logic [NumPorts-1:0]                  out_valid,
  input logic [NumPorts-1:0]                  out_phc,
  input logic [NumPorts-1:0][LowSecWidth-1:0] out_csec,
  input logic [NumPorts-1:0][    NsWidth-1:0] out_cns,
  input logic [NumPorts-1:0][ EpochWidth-1:0] out_epoch,

  // State rows of the served port. Each read strobe gives its row's fields
  // on the inputs below in the next cycle.
  output logic                   read_mirror,
  output logic                   read_base,
  output logic                   read_loop,
  output logic                   use_row,
  output logic                   clear_loop,
  output logic                   drop_invalid,
  input  logic [NsFracWidth-1:0] row_nsf,
  input  logic [LowSecWidth-1:0] row_sec,
  input  logic [PtTrimWidth-1:0] row_trim0,
  input  logic [PtTrimWidth-1:0] row_trim1,

  // Feed-forward of the PHC rate, in trim units
  output logic signed [FeedWidth-1:0] feed_forward,

  // First marker after a port reset
  output logic                   cap_first,
  output logic [PortIdWidth-1:0] cap_port,

  // Mirror update
  output logic                   diff_valid,
  output logic [PortIdWidth-1:0] diff_port,
  output logic                   diff_first,
  output logic                   diff_applied,
  output logic                   diff_trim_seq,
  output logic                   diff_step_seq,
  output logic [LowSecWidth-1:0] store_sec,
  output logic [NsFracWidth-1:0] store_nsf,
  output logic [ EpochWidth-1:0] store_epoch,

  // Error and the step that takes it out. The error units stay valid for
  // the two cycles after err_valid, for the loop and trim stages.
  output logic                             err_valid,
  output logic        [   PortIdWidth-1:0] err_port,
  output logic                             err_epoch_ok,
  output logic                             err_small,
  output logic signed [LoopErrorWidth-1:0] err_units,
  output logic        [    EpochWidth-1:0] err_cap_epoch,
  output logic        [   LowSecWidth-1:0] step_add_sec,
  output logic        [       NsWidth-1:0] step_add_ns
);

  localparam int unsigned WideWidth = NsFracWidth + 2;
  // The shared adder is carry-selected at half width to stay inside a cycle
  localparam int unsigned HalfWidth = WideWidth / 2;
  localparam int unsigned UnitShift = NsFracWidth - NsWidth;
  localparam int unsigned SecAccWidth = LowSecWidth + 1;

  localparam logic [WideWidth-1:0] SecondUnits = WideWidth'(NsPerSec) << UnitShift;
  localparam logic [NsFracWidth-1:0] AcquireUnits = NsFracWidth'(100) << UnitShift;

  // Core addend in 2^-32 ns, moved to the error units with enough extra bits
  // that the sum over a long wait still rounds well
  localparam int unsigned AddendShift = FracWidth - UnitShift;
  localparam logic [WideWidth-1:0] DelayUnits = WideWidth'(
      ((64'(2 * SyncCycles + 1) * 64'(CoreAddendNominal)) >> (AddendShift + 1)));

  function automatic logic [WideWidth-1:0] age_units(input int unsigned bit_index);
    return WideWidth'((64'(CoreAddendNominal) << bit_index) >> AddendShift);
  endfunction

  localparam int unsigned AgeIndexWidth = $clog2(AgeWidth);

  // Feed-forward: rate offset x 0.9216, taken as 1 - 2^-4 - 2^-6 - 2^-12 -
  // 2^-15 (0.9216003). The PHC's 2^-32 ns addend LSB is 2^-8 of the trim LSB.
  localparam int unsigned FeedShift = FracWidth - PortFracWidth;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqCapture,
    SeqAge0,
    SeqAge1,
    SeqAge2,
    SeqAge3,
    SeqAge4,
    SeqAge5,
    SeqMirror,
    SeqSpan,
    SeqWrap,
    SeqStep,
    SeqStepWrap,
    SeqDiff,
    SeqNorm,
    SeqError
  } seq_e;

  localparam int unsigned FeedSteps = 5;
  localparam int unsigned FeedStepWidth = $clog2(FeedSteps);

  typedef enum int unsigned {
    OpFeedFirst,
    OpFeed,
    OpCapture,
    OpAge,
    OpMirror,
    OpSpan,
    OpStep,
    OpStepOut,
    OpHold,
    OpDiff,
    OpNorm,
    OpCount
  } operand_e;

  localparam logic [OpCount-1:0] OperandFeed = OpCount'(1) << OpFeedFirst;

  seq_e                             state;
  logic                             error_hold;
  logic         [FeedStepWidth-1:0] feed_step_next;
  seq_e                             state_next;
  logic         [      OpCount-1:0] operand;
  logic         [      OpCount-1:0] operand_next;
  logic         [FeedStepWidth-1:0] feed_step;
  logic         [  PortIdWidth-1:0] port;
  elt_pt_echo_t                     echo;
  logic         [     AgeWidth-1:0] age;
  logic         [   EpochWidth-1:0] cap_epoch;
  logic         [  LowSecWidth-1:0] cap_sec;
  logic         [    WideWidth-1:0] cap_neg;
  logic         [    WideWidth-1:0] acc;
  logic         [  SecAccWidth-1:0] acc_sec;
  logic                             second_pass;
  logic                             step_again;
  logic                             applied;
  logic                             epoch_ok;
  logic signed  [    WideWidth-1:0] rate_wide;

  assign rate_wide = WideWidth'(rate_offset);

  // Marker wait, one age bit a step
  logic [AgeIndexWidth-1:0] age_index;
  logic [    WideWidth-1:0] age_add;

  always_comb begin
    age_index = AgeIndexWidth'(state - SeqAge0);
    age_add   = '0;
    for (int unsigned i = 0; i < AgeWidth; i++) begin
      if (age_index == AgeIndexWidth'(i) && age[i]) begin
        age_add = age_units(i);
      end
    end
  end

  // Shared adder
  logic [  WideWidth-1:0] add_a;
  logic [  WideWidth-1:0] add_b;
  logic                   add_sub;
  logic [  WideWidth-1:0] add_sum;
  logic [  WideWidth-1:0] add_b_signed;
  logic                   add_carry;
  logic [WideWidth-HalfWidth-1:0] add_high0;
  logic [WideWidth-HalfWidth-1:0] add_high1;
  logic                   over_second;

  // Mirror advanced by 256 addends, from zero on a port's first marker. The
  // nominal addend goes in with the mirror row, and the trim in force a step
  // later with the base row, which also gives the seconds.
  logic [NsFracWidth-1:0] mirror_start;
  logic [LowSecWidth-1:0] mirror_start_sec;
  logic [PtTrimWidth-1:0] trim_start;
  logic [  WideWidth-1:0] span;

  // The port's step is picked by a one-hot register, which keeps a decode of
  // the port number out of the adder's operand path
  logic [   NumPorts-1:0] port_pick;
  logic                   trim_pick;
  logic [    NsWidth-1:0] step_ns;
  logic [LowSecWidth-1:0] step_sec;

  always_comb begin
    step_ns  = '0;
    step_sec = '0;
    for (int p = 0; p < NumPorts; p++) begin
      step_ns  |= port_pick[p] ? out_cns[p] : '0;
      step_sec |= port_pick[p] ? out_csec[p] : '0;
    end
    mirror_start     = {NsFracWidth{use_row}} & row_nsf;
    mirror_start_sec = {LowSecWidth{use_row}} & row_sec;
    trim_start       = {PtTrimWidth{use_row}} & (trim_pick ? row_trim1 : row_trim0);
    span             = WideWidth'($signed(trim_start));
  end

  // A PHC step counts in the comparison once the PHC has applied it, and a
  // port-only step once the port has
  logic                   compare_step;
  logic                   compare_step_q;
  logic [ EpochWidth-1:0] epoch_before;
  logic [NsFracWidth-1:0] compare_nsf;
  logic [LowSecWidth-1:0] compare_sec;
  logic                   compare_epoch_ok;
  logic                   base_epoch_ok;

  always_comb begin
    if (out_phc[port]) begin
      compare_step = out_valid[port] & (cap_epoch == out_epoch[port]);
    end else begin
      compare_step = out_valid[port] & applied;
    end
    epoch_before  = echo.first ? '0 : mirror_epoch[port];
    store_nsf     = acc[NsFracWidth-1:0];
    store_sec     = acc_sec[LowSecWidth-1:0];
    store_epoch   = applied ? out_epoch[port] : epoch_before;
    compare_nsf   = acc[NsFracWidth-1:0];
    compare_sec   = acc_sec[LowSecWidth-1:0];
    compare_epoch_ok = compare_step_q ? out_epoch[port] == cap_epoch : base_epoch_ok;
  end

  // Operands of each step, selected by a register loaded with the next state,
  // so that no state decode sits in front of the adder
  logic [WideWidth-1:0] feed_b;

  always_comb begin
    case (feed_step)
      FeedStepWidth'(0): feed_b = rate_wide >>> 4;
      FeedStepWidth'(1): feed_b = rate_wide >>> 6;
      FeedStepWidth'(2): feed_b = rate_wide >>> 12;
      default: feed_b = rate_wide >>> 15;
    endcase
  end

  // AND-OR selects on the one-hot register. A step with no select bit (the
  // second wrap) takes the accumulator less a second, and so does a negative
  // one in normalization, with the sign flipped.
  localparam logic [OpCount-1:0] AccMask = ~(
      (OpCount'(1) << OpFeedFirst) | (OpCount'(1) << OpCapture) | (OpCount'(1) << OpAge) |
      (OpCount'(1) << OpMirror) | (OpCount'(1) << OpDiff));
  localparam logic [OpCount-1:0] SecondMask = (OpCount'(1) << OpNorm);
  localparam logic [OpCount-1:0] AddMask = (OpCount'(1) << OpAge) | (OpCount'(1) << OpMirror) |
      (OpCount'(1) << OpSpan) | (OpCount'(1) << OpStep) | (OpCount'(1) << OpHold) |
      (OpCount'(1) << OpDiff);

  logic a_acc;
  logic b_second;
  logic b_feed;
  logic b_cap;
  logic b_step;

  always_comb begin
    a_acc    = (operand & ~AccMask) == '0;
    b_second = (operand & ~SecondMask) == '0;
    b_feed   = operand[OpFeedFirst] | operand[OpFeed];
    b_cap    = operand[OpCapture] | operand[OpDiff];
    b_step   = operand[OpStep] | operand[OpStepOut];

    add_a = ({WideWidth{a_acc}} & acc)
          | ({WideWidth{operand[OpFeedFirst]}} & rate_wide)
          | ({WideWidth{operand[OpCapture]}} & DelayUnits)
          | ({WideWidth{operand[OpAge]}} & cap_neg)
          | ({WideWidth{operand[OpMirror]}} & WideWidth'(mirror_start))
          | ({WideWidth{operand[OpDiff]}} & WideWidth'(compare_nsf));
    add_b = ({WideWidth{b_second}} & SecondUnits)
          | ({WideWidth{b_feed}} & feed_b)
          | ({WideWidth{b_cap}} & cap_neg)
          | ({WideWidth{operand[OpAge]}} & age_add)
          | ({WideWidth{operand[OpMirror]}} & WideWidth'(PortAddendNominal))
          | ({WideWidth{operand[OpSpan]}} & span)
          | ({WideWidth{b_step}} & (WideWidth'(step_ns) << UnitShift));
    if (operand[OpNorm]) begin
      add_sub = ~acc[WideWidth-1];
    end else begin
      add_sub = (operand & AddMask) == '0;
    end

    add_b_signed = add_sub ? ~add_b : add_b;
    {add_carry, add_sum[HalfWidth-1:0]} = (HalfWidth + 1)'(add_a[HalfWidth-1:0])
                                        + (HalfWidth + 1)'(add_b_signed[HalfWidth-1:0])
                                        + (HalfWidth + 1)'(add_sub);
    add_high0 = add_a[WideWidth-1:HalfWidth] + add_b_signed[WideWidth-1:HalfWidth];
    add_high1 = add_a[WideWidth-1:HalfWidth] + add_b_signed[WideWidth-1:HalfWidth]
              + (WideWidth - HalfWidth)'(1);
    add_sum[WideWidth-1:HalfWidth] = add_carry ? add_high1 : add_high0;
  end

  // Marker taken and feed-forward, each in a clock-gated bank
  logic take;
  logic feed_done;
  logic take_clk;
  logic feed_clk;

  assign take      = (state == SeqIdle) && serve_valid && !in_reset[serve_port];
  assign feed_done = (state == SeqIdle) && !serve_valid && !error_hold
                   && feed_step == FeedStepWidth'(FeedSteps - 1);

  elt_clock_gate u_take_gate (
    .clk        (clk),
    .enable     (take | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (take_clk)
  );

  elt_clock_gate u_feed_gate (
    .clk        (clk),
    .enable     (feed_done | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (feed_clk)
  );

  // The rows are read only for a port whose state is valid. A first marker
  // starts from the initial state instead, and any other marker of a port
  // without valid state is dropped at the mirror step below.
  always_ff @(posedge take_clk or negedge rst_n) begin
    if (!rst_n) begin
      port      <= '0;
      port_pick <= '0;
      use_row   <= 1'b0;
      trim_pick <= 1'b0;
      echo      <= '0;
      age       <= '0;
      cap_epoch <= '0;
      cap_sec   <= '0;
    end else begin
      port      <= serve_port;
      port_pick <= NumPorts'(1) << serve_port;
      use_row   <= ~serve_echo.first & state_valid[serve_port];
      trim_pick <= echo_trim_seq[serve_port];
      echo      <= serve_echo;
      age       <= serve_age;
      cap_epoch <= phc_epoch;
      cap_sec   <= phc_time.sec[LowSecWidth-1:0];
    end
  end

  // The capture is negated less the synchronizer delay a cycle after it is
  // taken, so that the arbiter stays off the adder's operands, and then
  // takes the marker's wait
  logic cap_update;
  logic cap_clk;

  assign cap_update = (state == SeqCapture) || (state >= SeqAge0 && state <= SeqAge5);

  elt_clock_gate u_cap_gate (
    .clk        (clk),
    .enable     (take | cap_update),
    .test_enable(1'b0),
    .gated_clk  (cap_clk)
  );

  always_ff @(posedge cap_clk) begin
    if (take) begin
      cap_neg <= WideWidth'({phc_time.ns, phc_time.frac[FracWidth-1-:UnitShift]});
    end else begin
      cap_neg <= add_sum;
    end
  end

  always_ff @(posedge feed_clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_forward <= '0;
    end else begin
      feed_forward <= FeedWidth'($signed(acc) >>> FeedShift);
    end
  end

  // The mirror is stored with the step if the port applied it, and the
  // comparison takes it if the PHC had. When the two differ, a second pass
  // adds or takes out the step after the store.
  assign step_again = ~second_pass & (applied ^ compare_step_q);

  // A second or more, from the accumulator itself rather than the adder's
  // borrow, which would put the whole carry chain in front of every select
  assign over_second = acc >= SecondUnits;

  // Sequence. Wait steps are skipped once the rest of the age is zero, and
  // idle cycles refresh the feed-forward in the accumulator, except the first
  // after an error, which holds the error for the loop.
  logic abort;
  logic [AgeWidth-1:0] age_left;

  assign age_left = age >> (age_index + 1'b1);

  assign abort = in_reset[port] | (state == SeqMirror & ~echo.first & ~state_valid[port]);
  assign serve_ready = state == SeqIdle;

  // Next state, and the operand select it will need
  always_comb begin
    state_next = state;
    case (state)
      SeqIdle: begin
        if (serve_valid && !in_reset[serve_port]) begin
          state_next = SeqCapture;
        end
      end
      SeqCapture: state_next = (age == '0) ? SeqMirror : SeqAge0;
      SeqAge0, SeqAge1, SeqAge2, SeqAge3, SeqAge4, SeqAge5: begin
        state_next = (age_left == '0) ? SeqMirror : seq_e'(state + 1'b1);
      end
      SeqMirror: state_next = SeqSpan;
      SeqSpan: state_next = SeqWrap;
      SeqWrap: state_next = SeqStep;
      SeqStep: state_next = SeqStepWrap;
      SeqStepWrap: state_next = step_again ? SeqStep : SeqDiff;
      SeqDiff: state_next = SeqNorm;
      SeqNorm: state_next = SeqError;
      default: state_next = SeqIdle;
    endcase
    if (state != SeqIdle && abort) begin
      state_next = SeqIdle;
    end

    // In idle the feed-forward step of the next cycle picks the operands
    feed_step_next = feed_step;
    if (state == SeqIdle && !error_hold) begin
      if (serve_valid || feed_done) begin
        feed_step_next = '0;
      end else begin
        feed_step_next = feed_step + FeedStepWidth'(1);
      end
    end

    operand_next = '0;
    case (state_next)
      SeqIdle: begin
        if (feed_step_next == '0) begin
          operand_next[OpFeedFirst] = 1'b1;
        end else begin
          operand_next[OpFeed] = 1'b1;
        end
      end
      SeqCapture: operand_next[OpCapture] = 1'b1;
      SeqAge0, SeqAge1, SeqAge2, SeqAge3, SeqAge4, SeqAge5: operand_next[OpAge] = 1'b1;
      SeqMirror: operand_next[OpMirror] = 1'b1;
      SeqSpan: operand_next[OpSpan] = 1'b1;
      // A second pass takes out a step that the port applied, and a first
      // pass adds it
      SeqStep: begin
        if (state == SeqStepWrap) begin
          operand_next[OpStepOut] = applied;
          operand_next[OpStep]    = ~applied;
        end else begin
          operand_next[OpStep] = applied;
          operand_next[OpHold] = ~applied;
        end
      end
      SeqStepWrap, SeqNorm: operand_next[OpNorm] = 1'b1;
      SeqDiff: operand_next[OpDiff] = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= SeqIdle;
      operand      <= OperandFeed;
      error_hold   <= 1'b0;
      second_pass  <= 1'b0;
      feed_step    <= '0;
      acc_sec      <= '0;
      applied      <= 1'b0;
      compare_step_q <= 1'b0;
      base_epoch_ok  <= 1'b0;
      epoch_ok     <= 1'b0;
    end else begin
      state      <= state_next;
      operand    <= operand_next;
      error_hold <= state == SeqError;
      case (state)
        SeqIdle: begin
          feed_step   <= feed_step_next;
          second_pass <= 1'b0;
        end

        SeqMirror: begin
          applied <= ~echo.first & (echo.step_seq != step_seq[port]);
        end

        // The compare select is registered here, to keep the port's step
        // state off the adder's operand path. The epoch check of a compare
        // without the step is taken here too, because a second pass that
        // takes out a step the port applied stores the mirror, with the
        // step's epoch, ahead of the compare.
        SeqSpan: begin
          acc_sec        <= SecAccWidth'(mirror_start_sec);
          compare_step_q <= compare_step;
          base_epoch_ok  <= epoch_before == cap_epoch;
        end

        // Second wrap of the advanced mirror
        SeqWrap: begin
          if (over_second) begin
            acc_sec <= acc_sec + SecAccWidth'(1);
          end
        end

        // Base plus the port's outstanding step, and on a second pass the
        // step added or taken out for the comparison
        SeqStep: begin
          if (second_pass && applied) begin
            acc_sec <= SecAccWidth'(acc_sec[LowSecWidth-1:0] - step_sec);
          end else if (second_pass || applied) begin
            acc_sec <= SecAccWidth'(acc_sec[LowSecWidth-1:0] + step_sec);
          end else begin
            acc_sec <= SecAccWidth'(acc_sec[LowSecWidth-1:0]);
          end
        end

        SeqStepWrap: begin
          if (acc[WideWidth-1]) begin
            acc_sec <= SecAccWidth'(acc_sec[LowSecWidth-1:0] - LowSecWidth'(1));
          end else if (over_second) begin
            acc_sec <= SecAccWidth'(acc_sec[LowSecWidth-1:0] + LowSecWidth'(1));
          end
          if (step_again) begin
            second_pass <= 1'b1;
          end
        end

        // Mirror minus capture, seconds as a signed difference
        SeqDiff: begin
          second_pass <= 1'b0;
          acc_sec  <= SecAccWidth'(compare_sec - cap_sec);
          epoch_ok <= compare_epoch_ok;
        end

        SeqNorm: begin
          if (acc[WideWidth-1]) begin
            acc_sec <= {acc_sec[LowSecWidth-1], acc_sec[LowSecWidth-1:0]} - SecAccWidth'(1);
          end else if (over_second) begin
            acc_sec <= {acc_sec[LowSecWidth-1], acc_sec[LowSecWidth-1:0]} + SecAccWidth'(1);
          end else begin
            acc_sec <= {acc_sec[LowSecWidth-1], acc_sec[LowSecWidth-1:0]};
          end
        end

        default: ;
      endcase
    end
  end

  // Accumulator, data written through a clock gate. Idle cycles build the
  // feed-forward in it, except while a marker is taken or an error is held.
  logic acc_write;
  logic acc_clk;

  always_comb begin
    case (state)
      SeqIdle: acc_write = !serve_valid && !feed_done && !error_hold;
      SeqMirror, SeqSpan, SeqStep, SeqDiff: acc_write = 1'b1;
      SeqWrap: acc_write = over_second;
      SeqStepWrap, SeqNorm: acc_write = acc[WideWidth-1] || over_second;
      default: acc_write = 1'b0;
    endcase
  end

  elt_clock_gate u_acc_gate (
    .clk        (clk),
    .enable     (acc_write),
    .test_enable(1'b0),
    .gated_clk  (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc <= add_sum;
  end

  // State rows: the mirror before the mirror step and again for the
  // planner at the error, the base row during the mirror step, and the loop
  // row for the loop stage. The loop row of a port starting afresh is
  // cleared while its base row is read.
  assign read_mirror = (state != SeqIdle && state_next == SeqMirror) || state == SeqNorm;
  assign read_base   = state == SeqMirror && !abort;
  assign read_loop   = state == SeqError;
  assign clear_loop  = state == SeqSpan && !use_row && !in_reset[port];

  // A marker that is not the first after a reset, from a port without valid
  // state, is dropped here
  assign drop_invalid = state == SeqMirror && !echo.first && !state_valid[port] &&
      !in_reset[port];

  // Step outputs
  assign cap_first     = (state == SeqMirror) & echo.first & ~in_reset[port];
  assign cap_port      = port;
  assign diff_valid    = ((state == SeqDiff && !second_pass) || (state == SeqStep && second_pass))
                       & ~in_reset[port];
  assign diff_port     = port;
  assign diff_first    = echo.first;
  assign diff_applied  = applied;
  assign diff_trim_seq = echo.trim_seq;
  assign diff_step_seq = echo.step_seq;

  // Error as signed seconds and a part in [0, 1 s)
  logic signed [SecAccWidth-1:0] err_sec;
  logic        [NsFracWidth-1:0] err_ns;
  logic        [    NsWidth-1:0] err_whole_ns;

  always_comb begin
    err_sec = acc_sec;
    err_ns = acc[NsFracWidth-1:0];
    err_valid = (state == SeqError) & ~in_reset[port];
    err_port = port;
    err_epoch_ok = epoch_ok;
    err_cap_epoch = cap_epoch;
    err_small = ((err_sec == '0) && (err_ns < AcquireUnits)) ||
        ((err_sec == '1) && (err_ns > NsFracWidth'(SecondUnits) - AcquireUnits));

    // The second is a multiple of 2^25 units, so the low bits are already
    // the signed error whenever it is small
    err_units = err_ns[LoopErrorWidth-1:0];

    // Step that takes the error out, as a positive add modulo 1,024 s
    err_whole_ns = err_ns[NsFracWidth-1-:NsWidth];
    if (err_whole_ns == '0) begin
      step_add_sec = -err_sec[LowSecWidth-1:0];
      step_add_ns  = '0;
    end else begin
      step_add_sec = -err_sec[LowSecWidth-1:0] - LowSecWidth'(1);
      step_add_ns  = NsPerSec - err_whole_ns;
    end
  end

`ifndef SYNTHESIS
  // The shared adder serves one marker at a time
  assert property (@(posedge clk) disable iff (!rst_n) serve_valid |-> serve_ready)
  else $error("marker served while the sequence is busy");
`endif

endmodule
