// PHC rate unit: serial multiplier for the frequency word and the slew extra
//
// The adjustment base x word x 2^-16 x 10^-6 is formed in two serial passes
// through one shift-add datapath. The first pass scales the word by a fixed
// reciprocal of 2^16 x 10^6, the second multiplies that by the addend base.
// A frequency job returns the rounded adjustment and the new addend, a slew
// job returns the truncated extra, so a slew never exceeds its programmed rate.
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

  output logic        [   AddendWidth-1:0] freq_addend,
  output logic signed [   AdjustWidth-1:0] freq_offset,
  output logic                             freq_valid,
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
  localparam int unsigned PpmScaleShift = 16;

  // The accumulate is carry-selected at this bit to stay inside a cycle
  localparam int unsigned SumLow = 22;

  typedef enum logic [2:0] {
    StIdle,
    StScale,
    StLoad,
    StApply,
    StRound,
    StSum,
    StFinish
  } rate_state_e;

  rate_state_e                   state_q;
  logic                          job_slew_q;
  logic                          freq_req_q;
  logic                          slew_req_q;
  logic        [ CountWidth-1:0] count_q;
  logic                          scale_q;
  logic                          last_q;
  logic signed [   AccWidth-1:0] term_q;
  logic                          negate_q;
  logic signed [   AccWidth-1:0] acc_q;
  logic        [  QuotWidth-1:0] mult_q;

  logic                          start;
  logic                          start_slew;
  logic        [  FreqWidth-1:0] start_word;
  logic signed [   AccWidth-1:0] next_term;
  logic                          next_bit;
  logic                          next_last;
  logic signed [   AccWidth-1:0] sum;
  logic                          sum_carry;
  logic        [AccWidth-SumLow-1:0] sum_high0;
  logic        [AccWidth-SumLow-1:0] sum_high1;
  logic signed [   AccWidth-1:0] rounded;
  logic signed [   AccWidth-1:0] truncated;
  logic signed [AddendWidth+1:0] new_addend;
  logic                          abort;

  // Job selection, frequency first
  assign start      = (state_q == StIdle) && (freq_req_q || slew_req_q);
  assign start_slew = !freq_req_q;
  assign start_word = start_slew ? FreqWidth'(slew_rate) << PpmScaleShift : freq_adj;

  // Shift-add step, the top bit of each multiplier has negative weight. The
  // term of each step is registered the cycle before, so the multiplier bit
  // and its fanout of 43 stay off the carry chain, and the sum is
  // carry-selected.
  always_comb begin
    next_bit  = mult_q[1];
    next_last = (state_q == StScale) ? count_q == CountWidth'(FreqWidth - 2)
                                     : count_q == CountWidth'(QuotWidth - 2);
    next_term = scale_q ? AccWidth'(Recip) : AccWidth'(addend_base);
    if (next_last) begin
      next_term = ~next_term;
    end
    {sum_carry, sum[SumLow-1:0]} = (SumLow + 1)'(acc_q[SumLow-1:0])
                                 + (SumLow + 1)'(term_q[SumLow-1:0]) + (SumLow + 1)'(negate_q);
    sum_high0 = acc_q[AccWidth-1:SumLow] + term_q[AccWidth-1:SumLow];
    sum_high1 = acc_q[AccWidth-1:SumLow] + term_q[AccWidth-1:SumLow] + (AccWidth - SumLow)'(1);
    sum[AccWidth-1:SumLow] = sum_carry ? sum_high1 : sum_high0;
  end

  // Result
  assign rounded    = (acc_q + (AccWidth'(1) <<< (RoundShift - 1))) >>> RoundShift;
  assign truncated  = acc_q >>> RoundShift;
  assign new_addend = $signed({2'b00, addend_base}) + (AddendWidth + 2)'(acc_q);

  // A frequency load restarts any job, a slew load restarts a slew job. The
  // new word then lands within one job time, and a slew extra is never taken
  // from a base that changed under it.
  assign abort = (state_q != StIdle) && (freq_load || (slew_load && job_slew_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      job_slew_q  <= 1'b0;
      freq_req_q  <= 1'b1;
      slew_req_q  <= 1'b0;
      count_q     <= '0;
      scale_q     <= 1'b0;
      last_q      <= 1'b0;
      term_q      <= '0;
      negate_q    <= 1'b0;
      acc_q       <= '0;
      mult_q      <= '0;
      freq_valid  <= 1'b0;
      slew_valid  <= 1'b0;
    end else begin
      freq_valid <= 1'b0;
      slew_valid <= 1'b0;

      // Requests
      if (freq_load) begin
        freq_req_q <= 1'b1;
      end else if (start && !start_slew) begin
        freq_req_q <= 1'b0;
      end
      if (slew_load || (abort && job_slew_q)) begin
        slew_req_q <= 1'b1;
      end else if (start && start_slew) begin
        slew_req_q <= 1'b0;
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
              scale_q    <= 1'b1;
              last_q     <= 1'b0;
              acc_q      <= '0;
              mult_q     <= QuotWidth'(start_word);
              term_q     <= start_word[0] ? AccWidth'(Recip) : '0;
              negate_q   <= 1'b0;
            end
          end

          StScale: begin
            count_q  <= count_q + 1'b1;
            last_q   <= next_last;
            acc_q    <= sum >>> 1;
            mult_q   <= mult_q >> 1;
            term_q   <= next_bit ? next_term : '0;
            negate_q <= next_bit & next_last;
            if (last_q) begin
              state_q <= StLoad;
              count_q <= '0;
              scale_q <= 1'b0;
              last_q  <= 1'b0;
              acc_q   <= '0;
              mult_q  <= QuotWidth'(sum >>> 1);
            end
          end

          // First term of the second pass, from the quotient just formed
          StLoad: begin
            state_q  <= StApply;
            term_q   <= mult_q[0] ? AccWidth'(addend_base) : '0;
            negate_q <= 1'b0;
          end

          StApply: begin
            count_q  <= count_q + 1'b1;
            last_q   <= next_last;
            acc_q    <= sum >>> 1;
            mult_q   <= mult_q >> 1;
            term_q   <= next_bit ? next_term : '0;
            negate_q <= next_bit & next_last;
            if (last_q) begin
              state_q <= StRound;
              last_q  <= 1'b0;
            end
          end

          StRound: begin
            state_q <= StSum;
            acc_q   <= job_slew_q ? truncated : rounded;
          end

          StSum: begin
            state_q <= StFinish;
            mult_q  <= QuotWidth'(acc_q);
            acc_q   <= AccWidth'(new_addend);
          end

          StFinish: begin
            state_q <= StIdle;
            if (job_slew_q) begin
              slew_valid <= 1'b1;
            end else begin
              freq_valid <= 1'b1;
            end
          end

          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // Results, each in its own clock-gated bank
  logic finish;
  logic freq_done;
  logic slew_done;
  logic freq_clk;
  logic slew_clk;

  assign finish    = (state_q == StFinish) && !abort;
  assign freq_done = finish && !job_slew_q;
  assign slew_done = finish && job_slew_q;

  elt_clock_gate u_freq_gate (
    .clk        (clk),
    .enable     (freq_done | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (freq_clk)
  );

  elt_clock_gate u_slew_gate (
    .clk        (clk),
    .enable     (slew_done | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (slew_clk)
  );

  // The adjustment is below 3.3% of the base, so only the top can overflow
  always_ff @(posedge freq_clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_addend <= CoreAddendNominal;
      freq_offset <= '0;
    end else if (acc_q[AddendWidth]) begin
      freq_addend <= '1;
      freq_offset <= AdjustWidth'({AddendWidth{1'b1}}) - AdjustWidth'(addend_base);
    end else begin
      freq_addend <= acc_q[AddendWidth-1:0];
      freq_offset <= AdjustWidth'(mult_q);
    end
  end

  // A zero extra would never finish the slew, so take one LSB
  always_ff @(posedge slew_clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_extra <= '0;
    end else begin
      slew_extra <= (mult_q == '0) ? SlewExtraWidth'(1) : SlewExtraWidth'(mult_q);
    end
  end

  assign busy = (state_q != StIdle) || freq_req_q || slew_req_q;

`ifndef SYNTHESIS
  localparam int unsigned JobCycles = FreqWidth + QuotWidth + 4;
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

  a_slew_word_fits :
  assert property (@(posedge clk) disable iff (!rst_n) slew_rate <= SlewRateWidth'(500));

`endif

endmodule
