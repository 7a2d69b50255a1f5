// PHC step scheduler
//
// A step, time write or servo step is turned into a signed step and an
// application time T = now + 2 us, and the stepped time at T is prepared in
// the next six cycles, with every seconds add split in two halves. While the
// step waits we track the integer distance of the accumulator from T, so the
// cycle that crosses T only picks the prepared time plus that cycle's small
// advance past T.
module elt_phc_step
  import elt_pkg::*;
#(
  parameter int unsigned NumPorts = 4
) (
  input logic clk,
  input logic rst_n,

  input elt_step_t                step_value,
  input logic                     step_load,
  input logic      [SecWidth-1:0] set_sec,
  input logic      [ NsWidth-1:0] set_ns,
  input logic                     set_load,
  input elt_step_t                servo_step,
  input logic                     servo_step_load,

  // Accumulator view
  input logic [      SecWidth-1:0] now_sec,
  input logic [       NsWidth-1:0] now_ns,
  input logic [AddendIntWidth-1:0] addend_int,
  input logic [AddendIntWidth-1:0] addend_next_int,
  input logic                      frac_carry,
  input logic [    EpochWidth-1:0] epoch,

  // Swap into the accumulator
  output logic                  swap,
  output logic [  SecWidth-1:0] swap_sec,
  output logic [SecWidth/8-1:0] swap_sec_groups,
  output logic [   NsWidth-1:0] swap_ns,
  output logic [   NsWidth-1:0] swap_ns_carry0,
  output logic [   NsWidth-1:0] swap_ns_carry1,
  output logic [  SecWidth-1:0] step_sec,
  output logic                  step_sec_carry0,
  output logic                  step_sec_carry1,

  output logic                         step_pending,
  output logic                         step_refused,
  output logic                         servo_step_refused,
  output logic                         step_done,
  output elt_step_cmd_t                step_cmd,
  output logic                         step_cmd_valid,
  input  logic          [NumPorts-1:0] step_echo,
  input  logic          [NumPorts-1:0] port_included
);

  localparam int unsigned DistWidth = 16;
  localparam int unsigned NsSumWidth = NsWidth + 2;
  localparam int unsigned HalfWidth = SecWidth / 2;
  localparam int unsigned Stages = 5;
  localparam int unsigned WrapWidth = 10;
  localparam logic signed [NsSumWidth-1:0] LandSecond = NsSumWidth'(NsPerSec);
  localparam logic signed [NsSumWidth-1:0] LandSecondLess = LandSecond - 1;
  localparam int unsigned SecGroupWidth = 8;
  localparam int unsigned SecGroups = SecWidth / SecGroupWidth;

  // Request
  logic                          any_load;
  logic                          accept;
  logic                          multiple;
  logic                          pending_q;
  elt_step_t                     request;
  logic                          request_is_set;

  // Preparation. The request and time_now are taken as they are, then turned
  // in place into T, the step and the stepped time at T, one stage a cycle:
  // T.ns and the raw ns difference of a time write, then the ns difference
  // under a second and the low seconds, then the high seconds and the
  // stepped ns, then the stepped seconds in two halves.
  logic        [     Stages-1:0] stage_q;
  logic                          is_set_q;
  logic                          lead_wrap_q;
  logic                          set_borrow_q;
  logic        [            1:0] half_carry_q;
  logic                          target_carry_q;
  logic        [   SecWidth-1:0] sec_q;
  logic        [  HalfWidth-1:0] sec_low_q;
  logic        [  HalfWidth-1:0] sec_high_q;
  logic        [    NsWidth-1:0] delta_ns_q;
  logic        [  HalfWidth-1:0] delta_low_q;
  logic        [  HalfWidth-1:0] delta_high_q;
  logic        [LowSecWidth-1:0] apply_low_q;
  logic        [    NsWidth-1:0] apply_ns_q;
  elt_step_t                     delta_q;

  // Stage arithmetic
  logic        [      NsWidth:0] lead_wrapped;
  logic        [      NsWidth:0] set_diff;
  logic        [      NsWidth:0] target_wrapped;
  logic        [    HalfWidth:0] sec_low_diff;
  logic        [  HalfWidth+1:0] target_low;

  logic                          cmd_q;
  logic                          armed_q;
  logic        [  SecGroups-1:0] target_groups_q;

  // Distance tracking
  logic                          tracking_q;
  logic signed [  DistWidth-1:0] dist_q;
  logic signed [  DistWidth-1:0] dist_init;
  logic signed [  DistWidth-1:0] dist_d;
  logic signed [ NsSumWidth-1:0] land_q;
  logic signed [ NsSumWidth-1:0] land_d;
  logic        [  WrapWidth-1:0] land_wrapped;
  logic        [  WrapWidth-1:0] land_wrapped1;
  logic        [    NsWidth-1:0] target_plain;
  logic                          land_clk;
  logic                          land_wrap;
  logic                          land_wrap0;
  logic                          land_wrap1;
  logic                          reach;
  logic                          crossing;

  // Completion
  logic                          passed_q;
  logic        [   NumPorts-1:0] included_q;
  logic        [   NumPorts-1:0] echoed_q;
  logic                          complete;

  // Seconds plus a late bit: bit i flips when every bit below it is one. The
  // flags of whole lower bytes are registered, so only one byte's chain
  // follows the late bit.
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

  // Request select, step first, then time write, then servo
  assign any_load = step_load || set_load || servo_step_load;
  assign accept   = any_load && !pending_q;
  assign multiple = (step_load && (set_load || servo_step_load)) || (set_load && servo_step_load);

  always_comb begin
    request_is_set = 1'b0;
    if (step_load) begin
      request = step_value;
    end else if (set_load) begin
      request        = '{sec: set_sec, ns: set_ns};
      request_is_set = 1'b1;
    end else begin
      request = servo_step;
    end
  end

  // Stage arithmetic, one adder each
  assign lead_wrapped = {1'b0, apply_ns_q} + (NsWidth + 1)'(StepLeadNs) - (NsWidth + 1)'(NsPerSec);
  assign set_diff = {1'b0, delta_q.ns} - {1'b0, apply_ns_q};
  assign sec_low_diff = {1'b0, delta_q.sec[HalfWidth-1:0]} - {1'b0, sec_q[HalfWidth-1:0]}
                      - (HalfWidth + 1)'(set_borrow_q);
  assign target_wrapped = {1'b0, apply_ns_q} + {1'b0, delta_q.ns} - (NsWidth + 1)'(NsPerSec);
  assign target_low = (HalfWidth + 2)'(sec_low_q) + (HalfWidth + 2)'(delta_low_q)
                    + (HalfWidth + 2)'(lead_wrap_q) + (HalfWidth + 2)'(target_carry_q);

  // Distance of time_now from T, in whole ns, plus the addend of this cycle
  assign dist_init = DistWidth'(addend_int) + DistWidth'(frac_carry) + DistWidth'(addend_next_int)
                   - DistWidth'(StepLeadNs);
  assign dist_d = dist_q + DistWidth'(frac_carry) + DistWidth'(addend_next_int);

  // Landing ns: the stepped ns at T plus the distance, so this cycle's
  // time_next after the step, less the fraction carry. The stepped ns is
  // written in stage 2, the distance added in stage 3, and from then on the
  // landing moves with the distance.
  elt_clock_gate u_land_gate (
    .clk        (clk),
    .enable     (tracking_q),
    .test_enable(1'b0),
    .gated_clk  (land_clk)
  );

  assign target_plain = apply_ns_q + delta_ns_q;

  always_comb begin
    if (stage_q[2]) begin
      land_d = NsSumWidth'(target_wrapped[NsWidth] ? target_plain : target_wrapped[NsWidth-1:0]);
    end else if (stage_q[3]) begin
      land_d = land_q + NsSumWidth'(dist_d);
    end else begin
      land_d = land_q + NsSumWidth'(addend_next_int) + NsSumWidth'(frac_carry);
    end
  end

  // Whether the landing passes the second is registered with it. A landing
  // past the second is within 256 ns of it at the crossing, so its wrapped
  // value needs only the low bits.
  always_ff @(posedge land_clk) begin
    land_q     <= land_d;
    land_wrap0 <= (land_d >= LandSecond);
    land_wrap1 <= (land_d >= LandSecondLess);
  end

  assign land_wrapped   = land_q[WrapWidth-1:0] - NsPerSec[WrapWidth-1:0];
  assign land_wrapped1  = land_q[WrapWidth-1:0] - NsPerSec[WrapWidth-1:0] + 1'b1;

  // Crossing: time_next reaches T with this cycle's advance. The landing ns
  // is given for both fraction carries, so the rollover lookahead need not
  // wait for the carry.
  assign reach          = (dist_q >= 0) || ((dist_q == -1) && frac_carry);
  assign crossing       = armed_q && reach;
  assign swap_ns_carry0 = land_wrap0 ? NsWidth'(land_wrapped) : NsWidth'(land_q);
  assign swap_ns_carry1 = land_wrap1 ? NsWidth'(land_wrapped1) : NsWidth'(land_q + 1'b1);
  assign land_wrap      = frac_carry ? land_wrap1 : land_wrap0;
  assign swap           = crossing;
  assign swap_sec       = sec_q ^ (carry_mask(sec_q, target_groups_q) & {SecWidth{land_wrap}});
  assign swap_ns        = frac_carry ? swap_ns_carry1 : swap_ns_carry0;

  // Byte flags of the stepped seconds, which are ready long before T. After
  // a swap that lands past the boundary they are a second behind, which is
  // safe because the next rollover is a second away.
  always_ff @(posedge clk) begin
    target_groups_q <= lower_groups_ones(sec_q);
  end

  assign swap_sec_groups = target_groups_q;

  // The stepped seconds minus the unstepped ones is the step's seconds or one
  // more. The parity of T's seconds, the two carries and the unstepped
  // seconds tells which, so no wide subtract is needed at the swap. Both
  // fraction carries are given, to keep the carry off the selects before it.
  assign step_sec        = delta_q.sec;
  assign step_sec_carry0 = target_carry_q ^ land_wrap0 ^ apply_low_q[0];
  assign step_sec_carry1 = target_carry_q ^ land_wrap1 ^ apply_low_q[0];

  // A port excluded after the request (clock stopped, reset) is no longer
  // waited for, because its reacquisition starts from the current PHC
  assign complete        = pending_q && passed_q && (&(echoed_q | ~(included_q & port_included)));

  // Request and completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q          <= 1'b0;
      step_refused       <= 1'b0;
      servo_step_refused <= 1'b0;
      step_done          <= 1'b0;
      stage_q            <= '0;
      cmd_q              <= 1'b0;
      armed_q            <= 1'b0;
      tracking_q         <= 1'b0;
      passed_q           <= 1'b0;
      included_q         <= '0;
      echoed_q           <= '0;
    end else begin
      step_refused       <= (any_load && pending_q) || (accept && multiple);
      servo_step_refused <= servo_step_load && (pending_q || step_load || set_load);
      step_done          <= complete;
      stage_q            <= {stage_q[Stages-2:0], accept};
      cmd_q              <= stage_q[Stages-1];

      if (accept) begin
        pending_q  <= 1'b1;
        included_q <= port_included;
        echoed_q   <= '0;
        passed_q   <= 1'b0;
        tracking_q <= 1'b1;
      end else begin
        if (complete) begin
          pending_q <= 1'b0;
        end
        echoed_q <= echoed_q | step_echo;
        if (swap) begin
          passed_q   <= 1'b1;
          tracking_q <= 1'b0;
        end
      end

      // Arm once the landing values come from the prepared time
      if (cmd_q) begin
        armed_q <= 1'b1;
      end else if (swap) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Distance from T, data only
  logic dist_clk;

  elt_clock_gate u_dist_gate (
    .clk        (clk),
    .enable     (accept | tracking_q),
    .test_enable(1'b0),
    .gated_clk  (dist_clk)
  );

  always_ff @(posedge dist_clk) begin
    dist_q <= accept ? dist_init : dist_d;
  end

  // Preparation flags
  always_ff @(posedge clk) begin
    if (accept) begin
      is_set_q <= request_is_set;
    end

    // T.ns, and the raw ns difference of a time write
    if (stage_q[0]) begin
      lead_wrap_q <= !lead_wrapped[NsWidth];
      if (is_set_q) begin
        set_borrow_q <= set_diff[NsWidth];
      end
    end

    // Time write difference under a second and its low seconds, and the low
    // seconds of T for the ports
    if (stage_q[1]) begin
      apply_low_q <= sec_q[LowSecWidth-1:0] + LowSecWidth'(lead_wrap_q);
      if (is_set_q) begin
        set_borrow_q <= sec_low_diff[HalfWidth];
      end
    end

    if (stage_q[2]) begin
      target_carry_q <= !target_wrapped[NsWidth];
    end

    // Both carries into the low half of the stepped seconds can be one, so
    // its carry out can be two
    if (stage_q[3]) begin
      half_carry_q <= target_low[HalfWidth+1:HalfWidth];
    end
  end

  assign sec_q   = {sec_high_q, sec_low_q};
  assign delta_q = '{sec: {delta_high_q, delta_low_q}, ns: delta_ns_q};

  // Preparation values, each written in its own stages through a clock gate
  logic [5:0] bank_load;
  logic [5:0] bank_clk;

  assign bank_load[0] = accept | stage_q[0];
  assign bank_load[1] = accept | (is_set_q & (stage_q[0] | (stage_q[1] & set_borrow_q)));
  assign bank_load[2] = accept | (is_set_q & stage_q[1]);
  assign bank_load[3] = accept | (is_set_q & stage_q[2]);
  assign bank_load[4] = accept | stage_q[3];
  assign bank_load[5] = accept | stage_q[4];

  for (genvar b = 0; b < 6; b++) begin : g_bank_gate
    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (bank_load[b]),
      .test_enable(1'b0),
      .gated_clk  (bank_clk[b])
    );
  end

  // T.ns
  always_ff @(posedge bank_clk[0]) begin
    if (accept) begin
      apply_ns_q <= now_ns;
    end else begin
      apply_ns_q <= lead_wrapped[NsWidth] ? apply_ns_q + StepLeadNs : lead_wrapped[NsWidth-1:0];
    end
  end

  // Step ns, a time write's under a second a cycle after its raw difference
  always_ff @(posedge bank_clk[1]) begin
    if (accept) begin
      delta_ns_q <= request.ns;
    end else if (stage_q[0]) begin
      delta_ns_q <= set_diff[NsWidth-1:0];
    end else begin
      delta_ns_q <= delta_ns_q + NsPerSec;
    end
  end

  // Step seconds, a time write's in two halves
  always_ff @(posedge bank_clk[2]) begin
    if (accept) begin
      delta_low_q <= request.sec[HalfWidth-1:0];
    end else begin
      delta_low_q <= sec_low_diff[HalfWidth-1:0];
    end
  end

  always_ff @(posedge bank_clk[3]) begin
    if (accept) begin
      delta_high_q <= request.sec[SecWidth-1:HalfWidth];
    end else begin
      delta_high_q <= delta_high_q - sec_high_q - HalfWidth'(set_borrow_q);
    end
  end

  // Seconds of the request, then of the stepped time at T, in two halves
  always_ff @(posedge bank_clk[4]) begin
    if (accept) begin
      sec_low_q <= now_sec[HalfWidth-1:0];
    end else begin
      sec_low_q <= target_low[HalfWidth-1:0];
    end
  end

  always_ff @(posedge bank_clk[5]) begin
    if (accept) begin
      sec_high_q <= now_sec[SecWidth-1:HalfWidth];
    end else begin
      sec_high_q <= sec_high_q + delta_high_q + HalfWidth'(half_carry_q);
    end
  end

  assign step_pending   = pending_q;
  assign step_cmd_valid = cmd_q;

  always_comb begin
    step_cmd              = '0;
    step_cmd.apply_sec    = apply_low_q;
    step_cmd.apply_ns     = apply_ns_q;
    step_cmd.add_sec      = delta_q.sec[LowSecWidth-1:0];
    step_cmd.add_ns       = delta_q.ns;
    step_cmd.new_epoch    = epoch + 1'b1;
    step_cmd.new_high_sec = sec_q[SecWidth-1:LowSecWidth];
  end

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !pending_q);

  a_cmd_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) step_cmd_valid |-> step_pending);

  a_swap_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> pending_q && !passed_q && tracking_q);

  a_prepared_before_arm :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> stage_q == '0);

  a_one_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> !armed_q && !swap);

  a_no_early_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_q && !armed_q |-> !reach);

  a_done_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) step_done |-> !step_pending && passed_q);

  a_landing_wrap_low_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap && land_wrap1 |-> land_q < LandSecond + (1 <<< WrapWidth) - 1);

  a_landing_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> swap_ns < NsPerSec);
`endif

endmodule
