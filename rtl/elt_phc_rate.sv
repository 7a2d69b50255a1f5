// PHC rate unit: serial multiplier for the frequency word and the slew extra
//
// The adjustment base x word x 2^-16 x 10^-6 is formed in two serial passes
// through one shift-add datapath. The first pass scales the word by a fixed
// reciprocal of 2^16 x 10^6, the second multiplies that by the addend base.
// A frequency job returns the rounded adjustment and the new addend, a slew
// job returns the truncated extra, so a slew never exceeds its programmed rate.
// A new frequency word is reached in steps of 32 ppm, one job each, and while
// steps remain the adjustment given to the ports runs ahead of the addend.
module elt_phc_rate
  import elt_pkg::*;
#(
  parameter int unsigned SlewRateWidth  = 10,
  parameter int unsigned AdjustWidth    = 38,
  parameter int unsigned SlewExtraWidth = 31
) (
  input logic clk,
  input logic rst_n,

  input logic [  AddendWidth-1:0] addend_base,
  input logic [    FreqWidth-1:0] freq_adj,
  input logic                     freq_load,
  input logic [SlewRateWidth-1:0] slew_rate,
  input logic                     slew_load,
  input logic                     slew_cancel,

  output logic        [   AddendWidth-1:0] freq_addend,
  output logic signed [   AdjustWidth-1:0] freq_offset,
  output logic                             slew_valid,
  output logic        [SlewExtraWidth-1:0] slew_extra,
  output logic                             busy
);

  // floor(2^76 / (2^16 x 10^6))
  localparam int unsigned RecipShift = 76;
  localparam int unsigned RecipWidth = 41;
  localparam logic [RecipWidth-1:0] Recip = 41'd1_152_921_504_606;

  // The first pass keeps floor(word x Recip / 2^32), so the second pass
  // leaves the product at 2^-(RecipShift - 32 - QuotWidth) LSB.
  localparam int unsigned QuotWidth = 41;
  localparam int unsigned AccWidth = 43;
  localparam int unsigned RoundShift = RecipShift - FreqWidth - QuotWidth;
  localparam int unsigned CountWidth = 6;
  // Written words are bounded at 900 ppm (58,982,400), so they fit in 27 bits
  localparam int unsigned WordWidth = 27;
  localparam int unsigned PpmScaleShift = 16;

  // Ramp, one step of 2^21 (32 ppm) every 79 cycles. A port adopts a new trim
  // about 1.5 marker periods after the core reads the rate, so the rate the
  // ports are given leads by that much ramp, 4.3 steps at the nominal base.
  localparam int unsigned RampShift = 21;
  localparam int unsigned RampWidth = WordWidth - RampShift;
  localparam logic [AccWidth-1:0] RampLead = AccWidth'(1_638_400);

  // Low term bits held ready in a register
  localparam int unsigned TermLow = 15;
  localparam logic [AccWidth-1:0] RoundHalf = AccWidth'(1) << (RoundShift - 1);

  typedef enum logic [2:0] {
    StIdle,
    StScale,
    StApply,
    StRound,
    StLead,
    StSum,
    StUnlead,
    StFinish
  } rate_state_e;

  rate_state_e                  state_q;
  logic                         job_slew_q;
  logic                         freq_req_q;
  logic                         slew_req_q;
  logic                         ramp_req_q;
  logic                         lead_on_q;
  logic                         lead_down_q;
  logic signed [ RampWidth-1:0] ramp_q;
  logic        [CountWidth-1:0] count_q;
  logic                         last_q;
  logic signed [  AccWidth-1:0] acc_q;
  logic        [ QuotWidth-1:0] mult_q;

  logic                         start;
  logic                         start_slew;
  logic        [ FreqWidth-1:0] start_word;
  logic signed [  AccWidth-1:0] term;
  logic                         use_recip;
  logic                         use_base;
  logic                         use_round;
  logic                         use_lead;
  logic                         use_invert;
  logic                         recip_q;
  logic                         base_q;
  logic                         round_q;
  logic                         lead_q;
  logic                         invert_q;
  logic                         negate_q;
  logic                         negate;
  logic                         next_last;
  logic signed [  AccWidth-1:0] sum;
  logic        [   TermLow-1:0] term_low_d;
  logic        [   TermLow-1:0] term_low_q;
  logic                         abort;
  logic signed [ RampWidth-1:0] ramp_target;
  logic                         ramp_down;
  logic                         ramp_more;
  logic signed [ RampWidth-1:0] ramp_next;
  logic        [ WordWidth-1:0] word_next;
  logic        [ FreqWidth-1:0] word_wide;

  // The word in force has the low bits of freq_adj and its own high bits,
  // which move by one towards those of freq_adj with every job
  assign ramp_target = freq_adj[WordWidth-1:RampShift];
  assign ramp_down = ramp_target < ramp_q;
  assign ramp_next = (ramp_target == ramp_q) ? ramp_q : ramp_q + (ramp_down ? '1 : RampWidth'(1));
  assign ramp_more = ramp_target != ramp_next;
  assign word_next = {ramp_next, freq_adj[RampShift-1:0]};

  // Job selection: a new word first, then a slew, then the ramp's next step.
  // A slew load or cancel holds back a slew job for a cycle, so that the job
  // takes the new rate or is not run. A frequency load holds back every job
  // for the cycle in which its request is not yet registered, because a job
  // started then is past the abort and would keep the new word waiting.
  assign start_slew = !freq_req_q && slew_req_q;
  assign start = (state_q == StIdle) && (freq_req_q || slew_req_q || ramp_req_q) && !freq_load &&
                 !(start_slew && (slew_load || slew_cancel));
  assign word_wide = FreqWidth'($signed(word_next));
  assign start_word = start_slew ? FreqWidth'(slew_rate) << PpmScaleShift : word_wide;

  // Term of the next step. The top bit of each multiplier has negative
  // weight. The rounding and the final add to the base use the same adder.
  always_comb begin
    next_last  = (state_q == StScale) ? count_q == CountWidth'(FreqWidth - 2)
                                      : count_q == CountWidth'(QuotWidth - 2);
    use_recip = 1'b0;
    use_base = 1'b0;
    use_round = 1'b0;
    use_lead = 1'b0;
    use_invert = 1'b0;
    case (state_q)
      StIdle:  use_recip = start && start_word[0];
      StScale: begin
        if (last_q) begin
          use_base = sum[1];
        end else begin
          use_recip  = mult_q[1];
          use_invert = mult_q[1] && next_last;
        end
      end
      StApply: begin
        if (last_q) begin
          use_round = !job_slew_q;
        end else begin
          use_base   = mult_q[1];
          use_invert = mult_q[1] && next_last;
        end
      end
      StRound: begin
        use_lead   = lead_on_q && !job_slew_q;
        use_invert = use_lead && lead_down_q;
      end
      StLead:  use_base = 1'b1;
      StSum: begin
        use_lead   = lead_on_q && !job_slew_q;
        use_invert = use_lead && !lead_down_q;
      end
      default: ;
    endcase
  end

  // Adder with a carry lookahead over bytes. Synthesis maps a + as a ripple
  // of about 55 ps a bit, and 43 bits of it with the term logic in front do
  // not fit in a core cycle, so the carries are written out as logic.
  localparam int unsigned GroupWidth = 8;
  localparam int unsigned Groups = (AccWidth + GroupWidth - 1) / GroupWidth;

  function automatic logic [AccWidth-1:0] add_lookahead(
      input logic [AccWidth-1:0] a, input logic [AccWidth-1:0] b, input logic carry_in);
    logic [AccWidth-1:0] generate_bit;
    logic [AccWidth-1:0] propagate_bit;
    logic [AccWidth-1:0] carry;
    logic [Groups:0] group_carry;
    logic [Groups-1:0] group_generate;
    logic [Groups-1:0] group_propagate;
    generate_bit  = a & b;
    propagate_bit = a ^ b;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_generate[g]  = 1'b0;
      group_propagate[g] = 1'b1;
      for (int unsigned i = g * GroupWidth; i < (g + 1) * GroupWidth && i < AccWidth; i++) begin
        group_generate[g]  = generate_bit[i] | (propagate_bit[i] & group_generate[g]);
        group_propagate[g] = group_propagate[g] & propagate_bit[i];
      end
    end
    group_carry[0] = carry_in;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_carry[g+1] = group_generate[g] | (group_propagate[g] & group_carry[g]);
    end
    for (int unsigned i = 0; i < AccWidth; i++) begin
      if (i % GroupWidth == 0) begin
        carry[i] = group_carry[i/GroupWidth];
      end else begin
        carry[i] = generate_bit[i-1] | (propagate_bit[i-1] & carry[i-1]);
      end
    end
    return propagate_bit ^ carry;
  endfunction

  // Shift-add step. The low term bits come straight from a register and the
  // rest from two gates on registered choices.
  always_comb begin
    term_low_d = ({TermLow{use_recip}} & Recip[TermLow-1:0])
               | ({TermLow{use_base}} & addend_base[TermLow-1:0])
               | ({TermLow{use_round}} & RoundHalf[TermLow-1:0]);
    term_low_d = term_low_d ^ {TermLow{use_invert}};

    term = AccWidth'(term_low_q);
    term[AccWidth-1:TermLow] = ({(AccWidth - TermLow) {recip_q}} & (AccWidth - TermLow)'(Recip >> TermLow))
                             | ({(AccWidth - TermLow) {base_q}} & (AccWidth - TermLow)'(addend_base >> TermLow))
                             | ({(AccWidth - TermLow) {round_q}} & RoundHalf[AccWidth-1:TermLow])
                             | ({(AccWidth - TermLow) {lead_q}} & RampLead[AccWidth-1:TermLow]);
    term[AccWidth-1:TermLow] = term[AccWidth-1:TermLow] ^ {(AccWidth - TermLow) {invert_q}};
    negate = negate_q;
    sum = add_lookahead(acc_q, term, negate);
  end

  always_ff @(posedge clk) begin
    term_low_q <= term_low_d;
  end

  logic finish;
  logic freq_done;
  logic slew_done;

  assign finish    = (state_q == StFinish) && !abort;
  assign freq_done = finish && !job_slew_q;
  assign slew_done = finish && job_slew_q;

  // A frequency load restarts any job, a slew load restarts a slew job and a
  // cancel drops it. The new word then lands within one job time, and a slew
  // extra is never taken from a base that changed under it.
  assign abort = (state_q != StIdle) &&
                 (freq_load || ((slew_load || slew_cancel) && job_slew_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      job_slew_q  <= 1'b0;
      freq_req_q  <= 1'b1;
      slew_req_q  <= 1'b0;
      ramp_req_q  <= 1'b0;
      lead_on_q   <= 1'b0;
      lead_down_q <= 1'b0;
      count_q     <= '0;
      last_q      <= 1'b0;
      slew_valid  <= 1'b0;
      recip_q     <= 1'b0;
      base_q      <= 1'b0;
      round_q     <= 1'b0;
      lead_q      <= 1'b0;
      invert_q    <= 1'b0;
      negate_q    <= 1'b0;
    end else begin
      slew_valid <= 1'b0;
      recip_q    <= use_recip && !abort;
      base_q     <= use_base && !abort;
      round_q    <= use_round && !abort;
      lead_q     <= use_lead && !abort;
      invert_q   <= use_invert && !abort;
      negate_q   <= use_invert && !abort;

      // Requests
      if (freq_load) begin
        freq_req_q <= 1'b1;
      end else if (start && !start_slew) begin
        freq_req_q <= 1'b0;
      end
      if (slew_load || (abort && job_slew_q && !slew_cancel)) begin
        slew_req_q <= 1'b1;
      end else if (slew_cancel || (start && start_slew)) begin
        slew_req_q <= 1'b0;
      end
      if (freq_done && lead_on_q) begin
        ramp_req_q <= 1'b1;
      end else if (start && !start_slew) begin
        ramp_req_q <= 1'b0;
      end

      if (abort) begin
        state_q <= StIdle;
      end else begin
        case (state_q)
          StIdle: begin
            if (start) begin
              state_q    <= StScale;
              job_slew_q <= start_slew;
              count_q    <= '0;
              last_q     <= 1'b0;
              if (!start_slew) begin
                lead_on_q   <= ramp_more;
                lead_down_q <= ramp_down;
              end
            end
          end

          StScale: begin
            count_q <= count_q + 1'b1;
            last_q  <= next_last;
            if (last_q) begin
              state_q <= StApply;
              count_q <= '0;
              last_q  <= 1'b0;
            end
          end

          StApply: begin
            count_q <= count_q + 1'b1;
            last_q  <= next_last;
            if (last_q) begin
              state_q <= StRound;
              last_q  <= 1'b0;
            end
          end

          StRound: state_q <= StLead;

          StLead: state_q <= StSum;

          StSum: state_q <= StUnlead;

          StUnlead: state_q <= StFinish;

          StFinish: begin
            state_q <= StIdle;
            if (job_slew_q) begin
              slew_valid <= 1'b1;
            end
          end

          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // Multiplier datapath, data only. The first pass leaves its quotient in
  // mult_q as the multiplier of the second.
  logic datapath_write;
  logic datapath_clk;

  assign datapath_write = start || (!abort && (state_q inside {StScale, StApply, StRound, StLead,
                                                                StSum, StUnlead}));

  elt_clock_gate u_datapath_gate (
    .clk        (clk),
    .enable     (datapath_write),
    .test_enable(1'b0),
    .gated_clk  (datapath_clk)
  );

  always_ff @(posedge datapath_clk) begin
    case (state_q)
      StScale: begin
        acc_q  <= sum >>> 1;
        mult_q <= mult_q >> 1;
        if (last_q) begin
          acc_q  <= '0;
          mult_q <= QuotWidth'(sum >>> 1);
        end
      end
      StApply: begin
        acc_q  <= sum >>> 1;
        mult_q <= mult_q >> 1;
      end
      StRound: acc_q <= sum >>> RoundShift;
      StSum: begin
        mult_q <= QuotWidth'(acc_q);
        acc_q  <= sum;
      end
      StLead, StUnlead: acc_q <= sum;
      default: begin
        acc_q  <= '0;
        mult_q <= QuotWidth'(start_word);
      end
    endcase
  end

  // Results, each in its own clock-gated bank
  logic freq_clk;
  logic slew_clk;

  elt_clock_gate u_freq_gate (
    .clk        (clk),
    .enable     (freq_done | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (freq_clk)
  );

  elt_clock_gate u_slew_gate (
    .clk        (clk),
    .enable     (slew_done),
    .test_enable(1'b0),
    .gated_clk  (slew_clk)
  );

  // The adjustment is below 3.3% of the base, so only the top can overflow.
  // The job's step is still ramp_next here, because a new word aborts.
  always_ff @(posedge freq_clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_addend <= CoreAddendNominal;
      freq_offset <= '0;
      ramp_q      <= '0;
    end else begin
      ramp_q <= ramp_next;
      if (acc_q[AddendWidth]) begin
        freq_addend <= '1;
        freq_offset <= AdjustWidth'({AddendWidth{1'b1}}) - AdjustWidth'(addend_base);
      end else begin
        freq_addend <= acc_q[AddendWidth-1:0];
        freq_offset <= AdjustWidth'(mult_q);
      end
    end
  end

  // A zero extra would never finish the slew, so take one LSB
  always_ff @(posedge slew_clk) begin
    slew_extra <= (mult_q == '0) ? SlewExtraWidth'(1) : SlewExtraWidth'(mult_q);
  end

  assign busy = (state_q != StIdle) || freq_req_q || slew_req_q || ramp_req_q;

`ifndef SYNTHESIS
  localparam int unsigned JobCycles = FreqWidth + QuotWidth + 5;
  logic [CountWidth+1:0] job_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cycles_q <= '0;
    end else if (state_q == StIdle) begin
      job_cycles_q <= '0;
    end else begin
      job_cycles_q <= job_cycles_q + 1'b1;
    end
  end

  a_job_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) job_cycles_q <= (CountWidth + 2)'(JobCycles));

  logic [FreqWidth-1:0] freq_adj_narrow;
  assign freq_adj_narrow = FreqWidth'($signed(freq_adj[WordWidth-1:0]));

  a_freq_word_fits :
  assert property (@(posedge clk) disable iff (!rst_n) freq_adj == freq_adj_narrow);

  a_slew_word_fits :
  assert property (@(posedge clk) disable iff (!rst_n) slew_rate <= SlewRateWidth'(500));

`endif

endmodule
