// Port half of the port time unit: local time counter in the MAC clock
//
// The counter adds 2.56 ns plus the trim from the core half every MAC cycle,
// and every 256 cycles it sends a marker with an echo of the trim and step in
// force. A trim is taken only at a marker. A step arrives as its time T and
// its result R = T + delta, and the cycle after local time is seen past T
// loads R plus the distance already run past T, so the one counter carries
// the step and no second counter is kept. A free-running alive bit lets the
// core half see the clock stop, and the core half can restart the time logic
// here, which stops the event writer for the same edges as a port reset but
// leaves the streams and the stamp units running.
module elt_port_time_port
  import elt_pkg::*;
#(
  // Kept for a uniform port list, nothing here depends on the build
  /* verilator lint_off UNUSEDPARAM */
  parameter elt_cfg_t Cfg = DefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input logic clk,
  input logic rst_n,
  input logic port_clk,
  input logic port_rst_n,
  input logic stamp_rst_n,

  // Event writer reset (port clock)
  output logic event_rst_n,

  // Link to the core half (core clock)
  input  elt_pt_down_t pt_down,
  output elt_pt_up_t   pt_up,
  input  logic         locked_core,

  // Local time (port clock)
  output elt_port_time_t                  local_time,
  output logic           [EpochWidth-1:0] local_epoch,
  output logic                            local_locked,
  output logic                            time_valid
);

  localparam int unsigned CountWidth = $clog2(MarkerPeriod);
  localparam logic [CountWidth-1:0] MarkerCount = CountWidth'(MarkerPeriod - 1);

  // The addend is 2 ns plus a fraction. The trim stays within +/-2^-8 ns, so
  // the whole part never changes and each cycle adds 2 or 3 to the ns.
  localparam logic [NsWidth-1:0] AddendNs = NsWidth'(PortAddendNominal >> PortFracWidth);
  localparam logic [PortFracWidth-1:0] AddendFrac = PortAddendNominal[PortFracWidth-1:0];

  // Nanoseconds that may still roll over: the last four below a second (low
  // two bits) and the last sixteen (low four bits, for a step landing)
  localparam int unsigned RollLow = 2;
  localparam int unsigned LandLow = 4;
  localparam logic [NsWidth-1:0] LastNs = NsPerSec - 1;
  localparam logic [NsWidth-RollLow-1:0] RollBlock = LastNs[NsWidth-1:RollLow];
  localparam logic [NsWidth-LandLow-1:0] LandBlock = LastNs[NsWidth-1:LandLow];

  // A step lands at most two addends past T, and 10^9 is a multiple of 8,
  // so three bits of ns give the distance run past T even across a second
  localparam int unsigned PastWidth = 3;

  // Steps go only to acquired ports, with T the step lead (2 us) past the PHC
  // or the marker time, so an armed T is never more than a few us from local
  // time. Within a second we compare T's low 16 ns bits as a wrap-safe
  // difference (+/-32 us) and keep no more of its ns.
  localparam int unsigned ApplyNsWidth = 16;

  // Port reset, asserted by either domain, and the restart of the time logic
  logic local_rst_n;
  logic link_rst_n;
  logic in_reset;

  elt_sync_reset u_local_reset (
    .clk      (port_clk),
    .rst_n_in (port_rst_n & rst_n & ~pt_down.restart),
    .rst_n_out(local_rst_n)
  );

  // Event writer reset
  // The counter is cleared only on the writer's reset edge, so neither stamp
  // unit offers cleared time as a frontier to a running writer. A restart
  // therefore stops the writer too. It is caught at once, even on a stopped
  // clock, and then asserted synchronously like the port reset, so that the
  // writer and the counter stop two edges after the clock runs and stay
  // stopped for at least two edges however short the restart was. The event
  // FIFO write pointer is not cleared by this reset, so it must stop the
  // writer at a clock edge and never inside the pointer's setup window. The
  // writer gets a synchronizer of its own rather than an AND of the stamp
  // reset and a synchronized restart, which could pulse when one rises as
  // the other falls.
  logic restart_rst_n;

  elt_sync_reset u_restart_reset (
    .clk      (port_clk),
    .rst_n_in (~pt_down.restart),
    .rst_n_out(restart_rst_n)
  );

  elt_sync_reset #(
    .SyncAssert(1'b1)
  ) u_writer_reset (
    .clk      (port_clk),
    .rst_n_in (port_rst_n & rst_n & restart_rst_n),
    .rst_n_out(event_rst_n)
  );

  // The core-side halves of both handshakes are reset with the port, so that
  // a word or marker in flight at a port reset is dropped, not delivered
  // stale after it.
  elt_sync_reset u_link_reset (
    .clk      (clk),
    .rst_n_in (port_rst_n & rst_n & ~pt_down.restart),
    .rst_n_out(link_rst_n)
  );

  // Alive bit, flipped every PtAliveDivide cycles
  localparam int unsigned AliveWidth = $clog2(PtAliveDivide) + 1;

  logic [AliveWidth-1:0] alive_count;
  logic                  alive;

  // The alive count must keep running through a restart, because the core
  // half holds the restart until the alive bit moves
  always_ff @(posedge port_clk or negedge stamp_rst_n) begin
    if (!stamp_rst_n) begin
      alive_count <= '0;
    end else begin
      alive_count <= alive_count + AliveWidth'(1);
    end
  end

  elt_sync_bit #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_alive (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (alive_count[AliveWidth-1]),
    .q    (alive)
  );

  elt_sync_bit #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_in_reset (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (~local_rst_n),
    .q    (in_reset)
  );

  // Lock, cleared as soon as the core drops it and set through two flops. A
  // plain synchronizer keeps the lock through a clock stop, so the first two
  // edges after the clock runs again would stamp as locked a port the core
  // has dropped. The core's lock register therefore drives the clears of a
  // reset synchronizer, and a stamp taken at the edge where the lock falls
  // may see either value.
  elt_sync_reset u_locked (
    .clk      (port_clk),
    .rst_n_in (locked_core & local_rst_n),
    .rst_n_out(local_locked)
  );

  // Words from the core half
  elt_pt_word_t word;
  logic         word_valid;
  logic         down_busy;

  elt_sync_handshake #(
    .data_t    (elt_pt_word_t),
    .ResetValue('0),
    .HoldData  (1'b0),
    .GateData  (1'b1)
  ) u_down (
    .src_clk   (clk),
    .src_rst_n (link_rst_n),
    .src_load  (pt_down.load),
    .src_data  (pt_down.word),
    .src_busy  (down_busy),
    .dst_clk   (port_clk),
    .dst_rst_n (local_rst_n),
    .dst_data  (word),
    .dst_update(word_valid)
  );

  // Marker and echo to the core half
  logic         marker_load;
  elt_pt_echo_t marker_echo;
  logic         up_busy;
  elt_pt_echo_t up_echo;
  logic         up_marker;

  elt_sync_handshake #(
    .data_t    (elt_pt_echo_t),
    .ResetValue('0)
  ) u_up (
    .src_clk   (port_clk),
    .src_rst_n (local_rst_n),
    .src_load  (marker_load),
    .src_data  (marker_echo),
    .src_busy  (up_busy),
    .dst_clk   (clk),
    .dst_rst_n (link_rst_n),
    .dst_data  (up_echo),
    .dst_update(up_marker)
  );

  always_comb begin
    pt_up           = '0;
    pt_up.marker    = up_marker & ~in_reset;
    pt_up.echo      = up_echo;
    pt_up.down_busy = down_busy;
    pt_up.in_reset  = in_reset;
    pt_up.alive     = alive;
  end

  // Local time and the marker count
  logic [HighSecWidth-1:0] time_high;
  logic [ LowSecWidth-1:0] time_sec;
  logic [     NsWidth-1:0] time_ns;
  logic [PortFracWidth-1:0] time_frac;
  logic [  EpochWidth-1:0] epoch;
  logic [  CountWidth-1:0] count;

  // Trim in force and the one waiting for the next marker
  logic signed [PtTrimWidth-1:0] trim;
  logic                          trim_seq;
  logic signed [PtTrimWidth-1:0] trim_pending;
  logic                          trim_pending_seq;
  logic                          trim_waiting;
  logic                          trim_adopt;

  // Step
  logic [   PtStepBits-1:0] step_bits;
  elt_pt_step_t             step;
  logic                     step_armed;
  logic                     step_reach;
  logic                     step_apply;
  logic                     step_seq;
  logic                     first_marker;

  assign step = elt_pt_step_t'(step_bits);

  // Fraction, one cycle ahead with the addend of the next cycle, so that its
  // carry into ns leaves a flop
  logic signed [PtTrimWidth-1:0] trim_next;
  logic        [PortFracWidth-1:0] frac_ahead;
  logic        [PortFracWidth-1:0] frac_ahead_sum;
  logic                            carry;
  logic                            carry_next;

  assign trim_next = trim_adopt ? trim_pending : trim;
  assign {carry_next, frac_ahead_sum} = {1'b0, frac_ahead} + {1'b0, AddendFrac}
                                      + (PortFracWidth + 1)'(trim_next);

  // Plain advance: ns + 2 + carry, wrapping only from the last four ns
  logic [RollLow:0]              roll_low;
  logic                          roll;
  logic [NsWidth-RollLow-1:0]    roll_high;
  logic [         NsWidth-1:0]   plain_ns;
  logic [     LowSecWidth-1:0]   plain_sec;
  logic                          plain_high_inc;

  always_comb begin
    roll_low = (RollLow + 1)'(time_ns[RollLow-1:0]) + (RollLow + 1)'(AddendNs)
             + (RollLow + 1)'(carry);
    roll = roll_low[RollLow] && (time_ns[NsWidth-1:RollLow] == RollBlock);
    roll_high = time_ns[NsWidth-1:RollLow] + (NsWidth - RollLow)'(roll_low[RollLow]);
    plain_ns = {roll ? '0 : roll_high, roll_low[RollLow-1:0]};
    plain_sec = time_sec + LowSecWidth'(roll);
    plain_high_inc = roll && (time_sec == '1);
  end

  // Step landing: R plus the distance past T plus this cycle's advance. Only
  // a result in the last sixteen ns of a second can wrap.
  logic [   PastWidth-1:0] past;
  logic [     LandLow:0]   land_low;
  logic                    land_wrap;
  logic [NsWidth-LandLow-1:0] land_high;
  logic [         NsWidth-1:0] land_ns;
  logic [     LowSecWidth-1:0] land_sec;
  logic                        land_high_inc;

  always_comb begin
    past = time_ns[PastWidth-1:0] - step.apply_ns[PastWidth-1:0];
    land_low = (LandLow + 1)'(step.result_ns[LandLow-1:0]) + (LandLow + 1)'(past)
             + (LandLow + 1)'(AddendNs) + (LandLow + 1)'(carry);
    land_wrap = land_low[LandLow] && (step.result_ns[NsWidth-1:LandLow] == LandBlock);
    land_high = step.result_ns[NsWidth-1:LandLow] + (NsWidth - LandLow)'(land_low[LandLow]);
    land_ns = {land_wrap ? '0 : land_high, land_low[LandLow-1:0]};
    land_sec = step.result_sec + LowSecWidth'(land_wrap);
    land_high_inc = land_wrap && (step.result_sec == '1);
  end

  // Step time reached, on the low seconds modulo 4: T is at most a second
  // ahead of local time
  logic [PtApplySecWidth-1:0] reach_sec_diff;
  logic [   ApplyNsWidth-1:0] apply_gap;
  logic                       reached;

  always_comb begin
    reach_sec_diff = time_sec[PtApplySecWidth-1:0] - step.apply_sec;
    apply_gap = time_ns[ApplyNsWidth-1:0] - step.apply_ns[ApplyNsWidth-1:0];
    if (reach_sec_diff == '0) begin
      reached = !apply_gap[ApplyNsWidth-1];
    end else begin
      reached = reach_sec_diff != '1;
    end
  end

  assign step_apply = step_armed & step_reach;

  // Local counter
  logic [HighSecWidth-1:0] high_base;
  logic [HighSecWidth-1:0] high_up;
  logic                    high_inc;

  // The increment is taken from the registers alone and the late rollover
  // only selects it, so the carry chain does not start at the rollover
  assign high_base = step_apply ? step.new_high_sec : time_high;
  assign high_up   = high_base + HighSecWidth'(1);
  assign high_inc  = step_apply ? land_high_inc : plain_high_inc;

  always_ff @(posedge port_clk or negedge event_rst_n) begin
    if (!event_rst_n) begin
      time_high <= '0;
      time_sec  <= '0;
      time_ns   <= '0;
      time_frac  <= '0;
      frac_ahead <= AddendFrac;
      carry      <= 1'b0;
      epoch      <= '0;
      count     <= '0;
    end else begin
      count      <= count + CountWidth'(1);
      time_frac  <= frac_ahead;
      frac_ahead <= frac_ahead_sum;
      carry      <= carry_next;
      time_high <= high_inc ? high_up : high_base;
      if (step_apply) begin
        time_sec <= land_sec;
        time_ns  <= land_ns;
        epoch    <= step.new_epoch;
      end else begin
        time_sec <= plain_sec;
        time_ns  <= plain_ns;
      end
    end
  end

  // Trims, taken at the marker so that every marker interval has one addend
  logic trim_word;
  logic trim_clk;
  logic pending_clk;

  assign trim_adopt = marker_load & trim_waiting;
  assign trim_word  = word_valid && (word.tag == PtTagTrim0 || word.tag == PtTagTrim1);

  elt_clock_gate u_trim_gate (
    .clk        (port_clk),
    .enable     (trim_adopt | ~local_rst_n),
    .test_enable(1'b0),
    .gated_clk  (trim_clk)
  );

  elt_clock_gate u_pending_gate (
    .clk        (port_clk),
    .enable     (trim_word),
    .test_enable(1'b0),
    .gated_clk  (pending_clk)
  );

  always_ff @(posedge trim_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      trim     <= '0;
      trim_seq <= 1'b0;
    end else begin
      trim     <= trim_pending;
      trim_seq <= trim_pending_seq;
    end
  end

  // Read only while trim_waiting is set
  always_ff @(posedge pending_clk) begin
    trim_pending     <= word.payload[PtTrimWidth-1:0];
    trim_pending_seq <= word.tag == PtTagTrim1;
  end

  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      trim_waiting <= 1'b0;
    end else if (trim_word) begin
      trim_waiting <= 1'b1;
    end else if (trim_adopt) begin
      trim_waiting <= 1'b0;
    end
  end

  // Step words, one clock-gated bank each, read only while step_armed is set.
  // apply_ns is the lowest field, so the ns bits of T above ApplyNsWidth are
  // the step bits from ApplyNsWidth to NsWidth, and no bank keeps them.
  localparam elt_pt_step_t ApplyNsProbe = elt_pt_step_t'(PtStepBits'(1));

  logic [PtStepWords-1:0] step_word;
  logic                   unused_apply_ns;

  assign step_bits[NsWidth-1:ApplyNsWidth] = '0;
  assign unused_apply_ns = ^step.apply_ns[NsWidth-1:ApplyNsWidth];

  for (genvar i = 0; i < PtStepWords; i++) begin : g_step_bank
    localparam int unsigned BankLow = i * TrimWidth;
    localparam int unsigned BankHigh = (i == PtStepWords - 1) ? PtStepBits : BankLow + TrimWidth;
    localparam int unsigned KeepLow = (BankLow >= ApplyNsWidth && BankLow < NsWidth) ? NsWidth
                                                                                      : BankLow;
    localparam int unsigned KeepHigh = (BankHigh > ApplyNsWidth && BankHigh <= NsWidth) ?
        ApplyNsWidth : BankHigh;
    localparam int unsigned KeepWidth = KeepHigh - KeepLow;

    logic                 bank_clk;
    logic [KeepWidth-1:0] bank_q;

    assign step_word[i] = word_valid
                        && word.tag == elt_pt_tag_e'(PtTagWidth'(PtTagStep0) + PtTagWidth'(i));

    elt_clock_gate u_gate (
      .clk        (port_clk),
      .enable     (step_word[i]),
      .test_enable(1'b0),
      .gated_clk  (bank_clk)
    );

    always_ff @(posedge bank_clk) begin
      bank_q <= word.payload[KeepHigh-BankLow-1:KeepLow-BankLow];
    end

    assign step_bits[KeepLow+:KeepWidth] = bank_q;

`ifndef SYNTHESIS
    if (BankLow < ApplyNsWidth && BankHigh > NsWidth) begin : g_bad_keep
      $error("a step bank would keep two pieces");
    end
`endif
  end

  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      step_armed <= 1'b0;
      step_reach <= 1'b0;
      step_seq   <= 1'b0;
    end else begin
      if (step_word[PtStepWords-1]) begin
        step_armed <= 1'b1;
      end
      if (step_apply) begin
        step_armed <= 1'b0;
        step_seq   <= ~step_seq;
      end
      step_reach <= step_armed & ~step_apply & reached;
    end
  end

  // Marker. Its time is the counter value after the marker cycle, so a trim
  // or step taken in that cycle is echoed with it.
  assign marker_load = count == MarkerCount;

  always_comb begin
    marker_echo          = '0;
    marker_echo.first    = first_marker;
    marker_echo.trim_seq = trim_adopt ? trim_pending_seq : trim_seq;
    marker_echo.step_seq = step_seq ^ step_apply;
  end

  // The first marker flag goes with the counter, so a reset that the counter
  // missed, with the clock stopped throughout, sends no first marker. The
  // core half then drops the markers and restarts the time logic.
  always_ff @(posedge port_clk or negedge event_rst_n) begin
    if (!event_rst_n) begin
      first_marker <= 1'b1;
    end else if (marker_load) begin
      first_marker <= 1'b0;
    end
  end

  // Local time is only PHC time once a step sent after the last reset or
  // restart has landed. A port acquired with no step, as after a core reset
  // with the PHC at its reset time, is already within the acquisition limit,
  // so its first lock also counts.
  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      time_valid <= 1'b0;
    end else if (step_apply || local_locked) begin
      time_valid <= 1'b1;
    end
  end

  // Outputs
  always_comb begin
    local_time          = '0;
    local_time.high_sec = time_high;
    local_time.sec      = time_sec;
    local_time.ns       = time_ns;
    local_time.frac     = time_frac;
  end

  assign local_epoch = epoch;

`ifndef SYNTHESIS
  // Markers are 256 cycles apart, far longer than a handshake. This and the
  // comparison with T below start at the second edge, because the state is
  // unknown until the first edge in reset has cleared it.
  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 marker_load |-> !up_busy)
  else $error("marker while the echo handshake is busy");

  assert property (@(posedge clk) disable iff (!link_rst_n) pt_down.load |-> !down_busy)
  else $error("word loaded while the link is busy");

  // One step at a time, from the second edge
  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 word_valid && word.tag >= PtTagStep0 |-> !step_armed)
  else $error("step word while a step is armed");

  // The landing is only exact when the step is armed before T, so that T is
  // seen in the first cycle past it
  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 $rose(step_armed) |-> !reached)
  else $error("step armed after its time had passed");

  // The narrow comparison with T agrees with the full one. The full ns of T
  // are kept here for the check only.
  logic [NsWidth-1:0] full_apply_ns;

  for (genvar i = 0; i * TrimWidth < NsWidth; i++) begin : g_full_apply
    localparam int unsigned PieceWidth = ((i + 1) * TrimWidth > NsWidth) ? NsWidth - i * TrimWidth
                                                                         : TrimWidth;
    always @(posedge port_clk) begin
      if (step_word[i]) full_apply_ns[i*TrimWidth+:PieceWidth] <= word.payload[PieceWidth-1:0];
    end
  end

  if (ApplyNsProbe.apply_ns != NsWidth'(1)) begin : g_bad_layout
    $error("apply_ns is not the lowest field of the step");
  end

  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 step_armed && reach_sec_diff == '0 |->
                   reached == (time_ns >= full_apply_ns))
  else $error("T more than %0d ns from local time", 1 << (ApplyNsWidth - 1));

  // Time stays inside one second. These start at the second edge, because
  // the state is unknown until the first edge in reset has cleared it.
  assert property (@(posedge port_clk) disable iff (!local_rst_n) 1'b1 |=> time_ns < NsPerSec)
  else $error("local nanoseconds out of range");
`endif

endmodule
