// Port half of the port time unit: local time counter in the MAC clock
//
// The local counter adds 2.56 ns plus the trim from the core half every MAC
// cycle, and every 256 cycles it sends a marker with an echo of the trim and
// step in force. Trims change only on a marker boundary. A step is prepared in
// a shadow counter that runs beside the local one and is copied over in the
// cycle local time reaches the step time. Both counters add the fraction one
// cycle ahead and feed its registered carry into the ns add of the next cycle,
// so {ns, frac} always leaves from flops of the same cycle.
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

  // Link to the core half (core clock)
  input  elt_pt_down_t pt_down,
  output elt_pt_up_t   pt_up,
  input  logic         locked_core,

  // Local time (port clock)
  output elt_port_time_t                  local_time,
  output logic           [EpochWidth-1:0] local_epoch,
  output logic                            local_locked
);

  localparam int unsigned NsFracWidth = NsWidth + PortFracWidth;
  localparam int unsigned SumWidth = NsFracWidth + 1;
  localparam int unsigned ShadowNsWidth = NsWidth + 1;
  localparam int unsigned EightAddendWidth = AddendIntWidth + PortFracWidth + 3;
  localparam int unsigned PortAddendWidth = AddendIntWidth + PortFracWidth;
  localparam int unsigned CountWidth = $clog2(MarkerPeriod);
  localparam int unsigned InitStages = 7;

  localparam logic [NsFracWidth-1:0] SecondUnits = NsFracWidth'(NsPerSec) << PortFracWidth;
  localparam logic [NsFracWidth-1:0] NominalWide = NsFracWidth'(PortAddendNominal);
  localparam logic [NsWidth-1:0] NominalNs = NsWidth'(PortAddendNominal >> PortFracWidth);
  localparam logic [ShadowNsWidth-1:0] TwoSecondNs = ShadowNsWidth'(NsPerSec) << 1;

  localparam logic [CountWidth-1:0] MarkerCount = CountWidth'(MarkerPeriod - 1);
  localparam logic [CountWidth-1:0] AdoptCount = CountWidth'(MarkerPeriod - 3);
  localparam logic [CountWidth-1:0] LastInitStart = CountWidth'(MarkerPeriod - InitStages - 2);

  // Port reset, asserted by either domain
  logic local_rst_n;
  logic link_rst_n;
  logic in_reset;

  elt_sync_reset u_local_reset (
    .clk      (port_clk),
    .rst_n_in (port_rst_n & rst_n),
    .rst_n_out(local_rst_n)
  );

  // The core-side halves of both handshakes are reset with the port, so that
  // a word or marker in flight at a port reset is dropped, not delivered
  // stale after it.
  elt_sync_reset u_link_reset (
    .clk      (clk),
    .rst_n_in (port_rst_n & rst_n),
    .rst_n_out(link_rst_n)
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

  elt_sync_bit #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_locked (
    .clk  (port_clk),
    .rst_n(local_rst_n),
    .d    (locked_core),
    .q    (local_locked)
  );

  // Words from the core half
  elt_pt_word_t word;
  logic         word_valid;
  logic         down_busy;

  elt_sync_handshake #(
    .data_t    (elt_pt_word_t),
    .ResetValue('0)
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
  end

  // Local time state
  logic         [   HighSecWidth-1:0] time_high;
  logic         [    LowSecWidth-1:0] time_sec;
  logic         [        NsWidth-1:0] time_ns;
  logic         [  PortFracWidth-1:0] time_frac;
  logic         [  PortFracWidth-1:0] time_frac_ahead;
  logic                               time_carry;
  logic         [    NsFracWidth-1:0] time_nsf;
  logic                               time_roll;
  logic         [     EpochWidth-1:0] epoch;
  logic         [     CountWidth-1:0] count;

  // Addend pipeline, two cycles ahead of its use
  logic         [PortAddendWidth-1:0] addend_now;
  logic         [PortAddendWidth-1:0] addend_ahead;
  logic signed  [    PtTrimWidth-1:0] trim_next;
  logic signed  [    PtTrimWidth-1:0] trim_after;
  logic                               seq_next;
  logic                               seq_after;
  logic         [        NsWidth-1:0] wrap_ns;
  logic         [    NsFracWidth-1:0] roll_threshold;

  // Trim waiting for the marker boundary
  logic signed  [    PtTrimWidth-1:0] trim_pending;
  logic                               trim_pending_seq;
  logic                               trim_waiting;

  // Step command and shadow counter
  logic         [     PtStepBits-1:0] step_bits;
  elt_pt_step_t                       step;
  logic                               step_armed;
  logic                               step_reach;
  logic                               step_apply;
  logic                               step_seq;
  logic                               first_marker;
  logic         [   HighSecWidth-1:0] step_high_up;
  logic         [   HighSecWidth-1:0] step_high_down;

  logic         [    LowSecWidth-1:0] shadow_sec;
  logic         [        NsWidth-1:0] shadow_ns;
  logic         [  PortFracWidth-1:0] shadow_frac;
  logic         [  PortFracWidth-1:0] shadow_frac_ahead;
  logic                               shadow_carry;
  logic         [    NsFracWidth-1:0] shadow_nsf;
  logic                               shadow_roll;
  logic                               shadow_valid;

  logic         [     InitStages-1:0] init_pipe;
  logic                               init_start;
  logic                               init_over_one;
  logic                               init_over_two;
  logic         [  ShadowNsWidth-1:0] init_ns;
  logic         [  PortFracWidth-1:0] init_frac;
  logic                               init_carry;

  assign step = elt_pt_step_t'(step_bits);
  assign time_nsf = {time_ns, time_frac};
  assign shadow_nsf = {shadow_ns, shadow_frac};

  // Counter next values
  logic [         NsWidth-1:0] addend_ns;
  logic [   PortFracWidth-1:0] addend_ahead_frac;
  logic [         NsWidth-1:0] time_ns_sum;
  logic [   PortFracWidth-1:0] time_frac_sum;
  logic                        time_carry_next;
  logic                        time_roll_next;
  logic [     LowSecWidth-1:0] time_sec_next;
  logic [         NsWidth-1:0] shadow_ns_sum;
  logic [   PortFracWidth-1:0] shadow_frac_sum;
  logic                        shadow_carry_next;
  logic                        shadow_roll_next;
  logic [     LowSecWidth-1:0] shadow_sec_next;
  logic [EightAddendWidth-1:0] eight_addend;

  always_comb begin
    addend_ns = NsWidth'(addend_now[PortAddendWidth-1:PortFracWidth]);
    addend_ahead_frac = addend_ahead[PortFracWidth-1:0];
    eight_addend = {addend_now, 3'b000};

    time_ns_sum = time_ns + (time_roll ? wrap_ns : addend_ns) + NsWidth'(time_carry);
    {time_carry_next, time_frac_sum} = {1'b0, time_frac_ahead} + {1'b0, addend_ahead_frac};
    time_roll_next = ~time_roll & (time_nsf >= roll_threshold);
    time_sec_next = time_sec + LowSecWidth'(time_roll);

    shadow_ns_sum = shadow_ns + (shadow_roll ? wrap_ns : addend_ns) + NsWidth'(shadow_carry);
    {shadow_carry_next, shadow_frac_sum} = {1'b0, shadow_frac_ahead} + {1'b0, addend_ahead_frac};
    shadow_roll_next = ~shadow_roll & (shadow_nsf >= roll_threshold);
    shadow_sec_next = shadow_sec + LowSecWidth'(shadow_roll);
  end

  // Step time reached, local time modulo 1,024 s
  logic [LowSecWidth-1:0] reach_sec_diff;
  logic                   reached;

  always_comb begin
    reach_sec_diff = time_sec - step.apply_sec;
    if (reach_sec_diff == '0) begin
      reached = time_ns >= step.apply_ns;
    end else begin
      reached = ~reach_sec_diff[LowSecWidth-1];
    end
  end

  assign step_apply = step_armed & step_reach & shadow_valid;

  // High seconds after the step. The step's own result is compared with the
  // shadow so that a result a few nanoseconds either side of a 1,024 s wrap
  // still gets the right high seconds. The neighbours of the new high seconds
  // are registered while the step is armed, which is many cycles before it
  // can apply.
  logic [             1:0] result_top;
  logic [             1:0] shadow_top;
  logic [HighSecWidth-1:0] high_after_step;

  always_comb begin
    result_top = step.result_quarter;
    shadow_top = shadow_sec_next[LowSecWidth-1-:2];
    if (result_top == 2'b11 && shadow_top == 2'b00) begin
      high_after_step = step_high_up;
    end else if (result_top == 2'b00 && shadow_top == 2'b11) begin
      high_after_step = step_high_down;
    end else begin
      high_after_step = step.new_high_sec;
    end
  end

  // Local counter
  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      time_high <= '0;
      time_sec <= '0;
      time_ns <= '0;
      time_frac <= '0;
      time_frac_ahead <= PortAddendNominal[PortFracWidth-1:0];
      time_carry <= 1'b0;
      time_roll <= 1'b0;
      epoch <= '0;
      count <= '0;
    end else begin
      count <= count + CountWidth'(1);
      if (step_apply) begin
        time_high <= high_after_step;
        time_sec <= shadow_sec_next;
        time_ns <= shadow_ns_sum;
        time_frac <= shadow_frac_ahead;
        time_frac_ahead <= shadow_frac_sum;
        time_carry <= shadow_carry_next;
        time_roll <= shadow_roll_next;
        epoch <= step.new_epoch;
      end else begin
        if (time_roll && time_sec == '1) begin
          time_high <= time_high + HighSecWidth'(1);
        end
        time_sec <= time_sec_next;
        time_ns <= time_ns_sum;
        time_frac <= time_frac_ahead;
        time_frac_ahead <= time_frac_sum;
        time_carry <= time_carry_next;
        time_roll <= time_roll_next;
      end
    end
  end

  // Addend pipeline and trims
  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      addend_now       <= PortAddendNominal;
      addend_ahead     <= PortAddendNominal;
      trim_next        <= '0;
      trim_after       <= '0;
      seq_next         <= 1'b0;
      seq_after        <= 1'b0;
      wrap_ns          <= NominalNs - NsPerSec;
      roll_threshold   <= SecondUnits - NominalWide - NominalWide;
      trim_pending     <= '0;
      trim_pending_seq <= 1'b0;
      trim_waiting     <= 1'b0;
    end else begin
      addend_ahead <= PortAddendNominal + PortAddendWidth'(trim_after);
      addend_now <= addend_ahead;
      trim_next <= trim_after;
      seq_next <= seq_after;
      wrap_ns <= NsWidth'(addend_ahead[PortAddendWidth-1:PortFracWidth]) - NsPerSec;
      roll_threshold <= SecondUnits - NominalWide - NominalWide - NsFracWidth'(trim_next) -
          NsFracWidth'(trim_after);

      if (count == AdoptCount && trim_waiting) begin
        trim_after   <= trim_pending;
        seq_after    <= trim_pending_seq;
        trim_waiting <= 1'b0;
      end

      if (word_valid && (word.tag == PtTagTrim0 || word.tag == PtTagTrim1)) begin
        trim_pending     <= word.payload[PtTrimWidth-1:0];
        trim_pending_seq <= word.tag == PtTagTrim1;
        trim_waiting     <= 1'b1;
      end
    end
  end

  // Step words
  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      step_bits      <= '0;
      step_armed     <= 1'b0;
      step_reach     <= 1'b0;
      step_seq       <= 1'b0;
      step_high_up   <= '0;
      step_high_down <= '0;
    end else begin
      step_high_up   <= step.new_high_sec + HighSecWidth'(1);
      step_high_down <= step.new_high_sec - HighSecWidth'(1);
      for (int unsigned i = 0; i < PtStepWords; i++) begin
        if (word_valid && word.tag == elt_pt_tag_e'(PtTagWidth'(PtTagStep0) + PtTagWidth'(i))) begin
          for (int unsigned b = 0; b < TrimWidth; b++) begin
            if (i * TrimWidth + b < PtStepBits) begin
              step_bits[i*TrimWidth+b] <= word.payload[b];
            end
          end
          if (i == PtStepWords - 1) begin
            step_armed <= 1'b1;
          end
        end
      end
      if (step_apply) begin
        step_armed <= 1'b0;
        step_seq   <= ~step_seq;
      end
      step_reach <= step_armed & ~step_apply & reached;
    end
  end

  // Shadow start: eight cycles ahead, within one marker interval so that the
  // addend stays the same over the cycles it covers. The sum is built in its
  // own flops and copied into the shadow when it becomes valid, which keeps
  // the start steps out of the shadow's own add.
  assign init_start = step_armed & ~shadow_valid & (init_pipe == '0) & (count <= LastInitStart);

  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      init_ns       <= '0;
      init_frac     <= '0;
      init_carry    <= 1'b0;
      init_over_one <= 1'b0;
      init_over_two <= 1'b0;
    end else if (init_pipe[0]) begin
      // Eight cycles of addend
      {init_carry, init_frac} <= {1'b0, init_frac} + {1'b0, eight_addend[PortFracWidth-1:0]};
      init_ns <= init_ns + ShadowNsWidth'(eight_addend[EightAddendWidth-1:PortFracWidth]);
    end else if (init_pipe[1]) begin
      init_ns <= init_ns + ShadowNsWidth'(init_carry);
    end else if (init_pipe[2]) begin
      init_over_one <= init_ns >= ShadowNsWidth'(NsPerSec);
      init_over_two <= init_ns >= TwoSecondNs;
    end else if (init_pipe[3]) begin
      // Second wraps
      if (init_over_two) begin
        init_ns <= init_ns - TwoSecondNs;
      end else if (init_over_one) begin
        init_ns <= init_ns - ShadowNsWidth'(NsPerSec);
      end
    end else if (init_pipe == '0) begin
      // Local time plus delta
      init_ns   <= ShadowNsWidth'(time_ns) + ShadowNsWidth'(step.add_ns);
      init_frac <= time_frac;
    end
  end

  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      init_pipe         <= '0;
      shadow_sec        <= '0;
      shadow_ns         <= '0;
      shadow_frac       <= '0;
      shadow_frac_ahead <= '0;
      shadow_carry      <= 1'b0;
      shadow_roll       <= 1'b0;
      shadow_valid      <= 1'b0;
    end else begin
      init_pipe <= {init_pipe[InitStages-2:0], init_start};

      if (init_start) begin
        shadow_sec <= time_sec + step.add_sec;
      end else if (init_pipe[3]) begin
        if (init_over_two) begin
          shadow_sec <= shadow_sec + LowSecWidth'(2);
        end else if (init_over_one) begin
          shadow_sec <= shadow_sec + LowSecWidth'(1);
        end
      end else if (init_pipe[4]) begin
        shadow_roll <= {init_ns, init_frac} >= SumWidth'(SecondUnits - NsFracWidth'(addend_now));
      end else if (init_pipe[InitStages-1]) begin
        shadow_ns <= init_ns[NsWidth-1:0];
        shadow_frac <= init_frac;
        {shadow_carry, shadow_frac_ahead} <= {1'b0, init_frac} + {1'b0, addend_ahead_frac};
        shadow_valid <= 1'b1;
      end else if (shadow_valid) begin
        shadow_sec        <= shadow_sec_next;
        shadow_ns         <= shadow_ns_sum;
        shadow_frac       <= shadow_frac_ahead;
        shadow_frac_ahead <= shadow_frac_sum;
        shadow_carry      <= shadow_carry_next;
        shadow_roll       <= shadow_roll_next;
      end
      if (step_apply || !step_armed) begin
        shadow_valid <= 1'b0;
      end
    end
  end

  // Marker
  assign marker_load = count == MarkerCount;

  always_comb begin
    marker_echo          = '0;
    marker_echo.first    = first_marker;
    marker_echo.trim_seq = seq_next;
    marker_echo.step_seq = step_seq ^ step_apply;
  end

  always_ff @(posedge port_clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      first_marker <= 1'b1;
    end else if (marker_load) begin
      first_marker <= 1'b0;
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
  // Markers are 256 cycles apart, far longer than a handshake
  assert property (@(posedge port_clk) disable iff (!local_rst_n) marker_load |-> !up_busy)
  else $error("marker while the echo handshake is busy");

  assert property (@(posedge clk) disable iff (!link_rst_n) pt_down.load |-> !down_busy)
  else $error("word loaded while the link is busy");

  // One step at a time, from the second edge
  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 word_valid && word.tag >= PtTagStep0 |-> !step_armed)
  else $error("step word while a step is armed");

  // Time stays inside one second. These two start at the second edge, because
  // the state is unknown until the first edge in reset has cleared it.
  assert property (@(posedge port_clk) disable iff (!local_rst_n) 1'b1 |=> time_nsf < SecondUnits)
  else $error("local nanoseconds out of range");

  assert property (@(posedge port_clk) disable iff (!local_rst_n)
                   1'b1 ##1 shadow_valid |-> step_armed)
  else $error("shadow valid without a step");
`endif

endmodule
