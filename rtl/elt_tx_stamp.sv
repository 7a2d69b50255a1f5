// TX stamp unit: SOF and decision events on the MAC-side handshake
//
// The first beat the MAC accepts after a port reset or after tlast is a frame
// start, and decisions arrive on their own interface. Local time plus egress
// latency is formed every cycle in one stage. Unregistered it is the
// frontier, the lowest stamp an event can still get, and the SOF stamp that
// the one-step engine copies in the SOF cycle. Registered it is the stamp of
// every event leaving in the next cycle, so a decision and a SOF in one cycle
// share it.
module elt_tx_stamp
  import elt_pkg::*;
  import elt_hist_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type decision_t = elt_decision_t
) (
  input  logic                    port_clk,
  input  logic                    port_rst_n,
  input  logic                    stream_rst_n,

  // Settings (port clock, quasi-static)
  input  elt_port_cfg_t           port_cfg,

  // Local time
  input  elt_port_time_t          local_time,
  input  logic [EpochWidth-1:0]   local_epoch,
  input  logic                    local_locked,

  // Stream, observed at the MAC side
  input  axis_tx_t                tx_mac,
  input  logic                    tx_mac_ready,
  input  decision_t               decision,

  // Events, slot 0 decision, slot 1 SOF
  output elt_tx_event_t [1:0]     tx_event,
  output elt_capture_t            tx_frontier,

  // SOF being stamped in this cycle, for the one-step engine
  output logic                    sof_stamping,
  output logic [HighSecWidth-1:0] egress_high_sec,

  // Latency sample, two edges after its SOF
  output elt_hist_sample_t        hist_sample
);

  localparam int unsigned LatencyFracWidth = 8;
  localparam int unsigned LowNsWidth = LatencyWidth - LatencyFracWidth;
  localparam int unsigned UpperNsWidth = NsWidth - LowNsWidth;
  localparam int unsigned SubNsShift = LatencyFracWidth - SubNsWidth;

  localparam logic [UpperNsWidth-1:0] LastUpperNs = UpperNsWidth'((32'(NsPerSec) >> LowNsWidth) - 32'd1);

  // Frame tracking, reset with the stream only
  logic beat;
  logic sof;
  logic in_frame_q;

  assign beat = tx_mac.tvalid && tx_mac_ready;
  assign sof  = beat && !in_frame_q;

  always_ff @(posedge port_clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat) begin
      in_frame_q <= !tx_mac.tlast;
    end
  end

  // Egress add
  // The latency is below 128 ns, so only the low 7 ns bits and the kept
  // fraction are added. The upper ns, seconds and high seconds take the
  // carry through increments formed beside the add.
  logic [    LatencyWidth:0] low_sum;
  logic [  UpperNsWidth-1:0] upper_ns;
  logic [  UpperNsWidth-1:0] upper_next;
  logic [   LowSecWidth-1:0] sec_next;
  logic [  HighSecWidth-1:0] high_sec_next;
  logic                      carry;
  logic                      rollover;
  logic                      sec_wrap;

  // Carry select on the nanosecond part, so that the fraction's carry only
  // picks a result
  logic [LatencyFracWidth:0] frac_sum;
  logic [      LowNsWidth:0] ns_sum;
  logic [      LowNsWidth:0] ns_sum_up;

  assign upper_ns = local_time.ns[NsWidth-1:LowNsWidth];

  assign frac_sum = {1'b0, local_time.frac[PortFracWidth-1-:LatencyFracWidth]} +
      {1'b0, port_cfg.egress[LatencyFracWidth-1:0]};
  assign ns_sum = {1'b0, local_time.ns[LowNsWidth-1:0]} +
      {1'b0, port_cfg.egress[LatencyWidth-1:LatencyFracWidth]};
  assign ns_sum_up = ns_sum + 1'b1;
  assign low_sum = {
    frac_sum[LatencyFracWidth] ? ns_sum_up : ns_sum, frac_sum[LatencyFracWidth-1:0]
  };
  assign carry = low_sum[LatencyWidth];
  assign rollover = carry && upper_ns == LastUpperNs;
  assign sec_wrap = rollover && local_time.sec == '1;

  // Increments are cut into 8-bit groups whose carries come from all-ones
  // checks, because a ripple through 23 or 38 bits misses the clock
  localparam int unsigned StepGroup = 8;
  localparam int unsigned StepWidth = 40;

  function automatic logic [StepWidth-1:0] increment(input logic [StepWidth-1:0] value);
    logic [StepWidth-1:0] result;
    logic                 carry_in;
    carry_in = 1'b1;
    for (int unsigned g = 0; g < StepWidth / StepGroup; g++) begin
      result[g*StepGroup+:StepGroup] = value[g*StepGroup+:StepGroup] + StepGroup'(carry_in);
      carry_in = carry_in && &value[g*StepGroup+:StepGroup];
    end
    return result;
  endfunction

  logic [  StepWidth-1:0] upper_up;
  logic [  StepWidth-1:0] high_sec_up;
  logic [LowSecWidth-1:0] sec_up;
  logic                   unused_step_bits;

  assign upper_up = increment(StepWidth'(upper_ns));
  assign high_sec_up = increment(StepWidth'(local_time.high_sec));
  assign sec_up = local_time.sec + 1'b1;
  assign unused_step_bits = ^{upper_up[StepWidth-1:UpperNsWidth],
                              high_sec_up[StepWidth-1:HighSecWidth]};

  always_comb begin
    upper_next = upper_ns;
    if (rollover) begin
      upper_next = '0;
    end else if (carry) begin
      upper_next = upper_up[UpperNsWidth-1:0];
    end
  end

  assign sec_next = rollover ? sec_up : local_time.sec;
  assign high_sec_next = sec_wrap ? high_sec_up[HighSecWidth-1:0] : local_time.high_sec;

  // Stamp and event flags
  elt_capture_t stamp_next;
  elt_capture_t stamp_q;
  logic         locked_q;
  logic         decision_valid_q;
  logic         sof_valid_q;

  always_comb begin
    stamp_next.epoch = local_epoch;
    stamp_next.sec   = sec_next;
    stamp_next.ns    = {upper_next, low_sum[LatencyWidth-1:LatencyFracWidth]};
    stamp_next.subns = low_sum[LatencyFracWidth-1:SubNsShift];
  end

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      decision_valid_q <= 1'b0;
      sof_valid_q      <= 1'b0;
    end else begin
      decision_valid_q <= port_cfg.enable && decision.valid;
      sof_valid_q      <= sof_stamping;
    end
  end

  // Stamp and payload, read only with a valid flag. The stamp is held as its
  // complement, so that it leaves from the flip-flops' inverted outputs and
  // the inversion folds into the adder.
  elt_capture_t            stamp_n_q;
  logic                    is_abort_q;
  logic [FrameIdWidth-1:0] decision_id_q;
  logic                    speculative_q;
  logic                    two_step_q;
  logic [FrameIdWidth-1:0] sof_id_q;

  assign stamp_q = ~stamp_n_q;

  always_ff @(posedge port_clk) begin
    stamp_n_q     <= ~stamp_next;
    locked_q      <= local_locked;
    is_abort_q    <= decision.is_abort;
    decision_id_q <= decision.frame_id;
    speculative_q <= tx_mac.tuser.speculative;
    two_step_q    <= tx_mac.tuser.two_step;
    sof_id_q      <= tx_mac.tuser.frame_id;
  end

  // Outputs
  always_comb begin
    tx_event[0].valid       = decision_valid_q;
    tx_event[0].kind        = is_abort_q ? KindAbort : KindCommit;
    tx_event[0].stamp       = stamp_q;
    tx_event[0].locked      = locked_q;
    tx_event[0].speculative = 1'b0;
    tx_event[0].two_step    = 1'b0;
    tx_event[0].frame_id    = decision_id_q;

    tx_event[1].valid       = sof_valid_q;
    tx_event[1].kind        = KindTxSof;
    tx_event[1].stamp       = stamp_q;
    tx_event[1].locked      = locked_q;
    tx_event[1].speculative = speculative_q;
    tx_event[1].two_step    = two_step_q;
    tx_event[1].frame_id    = sof_id_q;
  end

  assign tx_frontier     = stamp_next;
  assign sof_stamping    = port_rst_n && port_cfg.enable && sof;
  assign egress_high_sec = high_sec_next;

  // Latency sample
  if (Cfg.HasHist) begin : g_hist
    localparam int unsigned TimeWidth = NsWidth + SubNsWidth;
    localparam int unsigned DiffWidth = TimeWidth + 1;
    localparam int unsigned WideWidth = TimeWidth + 2;
    localparam logic [WideWidth-1:0] SecondSixteenths = WideWidth'(64'd16_000_000_000);

    elt_trigger_t                   trigger;
    logic                           trigger_valid_q;
    logic                           epoch_match_q;
    logic                           trigger_locked_q;
    logic [TriggerSecWidth-1:0]     trigger_sec_q;
    logic [      TimeWidth-1:0]     trigger_time_q;

    assign trigger = tx_mac.tuser.trigger;

    always_ff @(posedge port_clk or negedge port_rst_n) begin
      if (!port_rst_n) begin
        trigger_valid_q <= 1'b0;
      end else begin
        trigger_valid_q <= sof_stamping && trigger.valid;
      end
    end

    // The SOF's epoch is local_epoch, so the compare is made here and only
    // its result is kept
    always_ff @(posedge port_clk) begin
      epoch_match_q    <= trigger.epoch == local_epoch;
      trigger_locked_q <= trigger.locked;
      trigger_sec_q    <= trigger.sec;
      trigger_time_q   <= {trigger.ns, trigger.subns};
    end

    // Difference and causes
    logic                       sample_valid_q;
    logic [      DiffWidth-1:0] difference;
    logic [      DiffWidth-1:0] difference_q;
    logic [TriggerSecWidth-1:0] sec_delta_q;
    elt_hist_code_e             cause;
    elt_hist_code_e             cause_q;

    assign difference = {1'b0, stamp_q.ns, stamp_q.subns} - {1'b0, trigger_time_q};

    always_comb begin
      cause = HistBinned;
      if (!epoch_match_q) begin
        cause = HistEpochMismatch;
      end else if (!locked_q) begin
        cause = HistPortUnlocked;
      end else if (!trigger_locked_q) begin
        cause = HistTriggerUnlocked;
      end
    end

    always_ff @(posedge port_clk or negedge port_rst_n) begin
      if (!port_rst_n) begin
        sample_valid_q <= 1'b0;
      end else begin
        sample_valid_q <= trigger_valid_q;
      end
    end

    always_ff @(posedge port_clk) begin
      difference_q <= difference;
      sec_delta_q  <= stamp_q.sec[TriggerSecWidth-1:0] - trigger_sec_q;
      cause_q      <= cause;
    end

    // Seconds modulo four: 3 is a trigger a second ahead, 2 is always
    // beyond the clamp
    logic [WideWidth-1:0] same_second;
    logic [WideWidth-1:0] next_second;
    logic [WideWidth-1:0] latency;
    logic                 late;
    logic                 clamp;

    assign same_second = {difference_q[DiffWidth-1], difference_q};
    assign next_second = same_second + SecondSixteenths;

    always_comb begin
      latency = same_second;
      late    = 1'b0;
      clamp   = 1'b0;
      case (sec_delta_q)
        2'd0: late = difference_q[DiffWidth-1];
        2'd1: latency = next_second;
        2'd2: clamp = 1'b1;
        default: late = 1'b1;
      endcase
      if (!late && (|latency[WideWidth-1:HistLatencyWidth] ||
                    latency[HistLatencyWidth-1:0] == HistLatencyMax)) begin
        clamp = 1'b1;
      end
    end

    always_comb begin
      hist_sample.valid       = sample_valid_q;
      hist_sample.entry.code  = cause_q;
      hist_sample.entry.value = clamp ? HistLatencyMax : latency[HistLatencyWidth-1:0];
      if (cause_q == HistBinned && late) begin
        hist_sample.entry.code = HistTriggerLate;
      end
    end
  end else begin : g_no_hist
    assign hist_sample = '0;
  end

  // Ingress latency belongs to the RX side
  logic unused_ingress;
  assign unused_ingress = ^port_cfg.ingress;

`ifndef SYNTHESIS
  a_grouped_increment :
  assert property (@(posedge port_clk)
    high_sec_up[HighSecWidth-1:0] == local_time.high_sec + 1'b1 &&
        upper_up[UpperNsWidth-1:0] == upper_ns + 1'b1)
  else $error("grouped increment wrong");

  if (Cfg.FrameIdWidth != FrameIdWidth) begin : g_bad_frame_id
    $error("elt_tx_stamp carries %0d-bit frame IDs", FrameIdWidth);
  end

  if ((NsPerSec & ((1 << LowNsWidth) - 1)) != 0) begin : g_bad_split
    $error("the second is not a whole number of upper ns steps");
  end

  logic stalled;

  assign stalled = tx_mac.tvalid && !tx_mac_ready;

  a_stream_hold :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n) stalled |=> $stable(tx_mac))
  else $error("TX beat changed or withdrawn while stalled");

  // The event reset is asserted synchronously, so from a random start it can
  // read high for two edges while local time still holds its start state.
  // The range checks wait until the reset has been seen once.
  // The flag rises an edge after the reset is sampled, because disable iff
  // reads it after the edge that sets it.
  logic reset_sampled;
  logic reset_seen;

  initial begin
    reset_sampled = 1'b0;
    reset_seen    = 1'b0;
  end

  always @(posedge port_clk) begin
    if (!port_rst_n) reset_sampled <= 1'b1;
    reset_seen <= reset_sampled;
  end

  a_ns_in_range :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !reset_seen)
    tx_frontier.ns < NsPerSec)
  else $error("stamp nanoseconds out of range");

  a_local_ns_in_range :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !reset_seen)
    local_time.ns < NsPerSec)
  else $error("local time nanoseconds out of range");

  // Watermark never goes back while locked
  // Only a step may take it back. A PHC step moves the epoch on by one, and a
  // port-only step, which stays in its epoch, meets only an unlocked port.
  // A core reset clears the egress latency with the settings two edges before
  // this unit stops, which takes the frontier back, but that reset also clears
  // the event FIFO pointers, so nothing written then is read. The check stops
  // with the enable, which the same reset clears.
  elt_capture_t shown_q;
  logic         shown_checked_q;

  always @(posedge port_clk) begin
    shown_q         <= tx_frontier;
    shown_checked_q <= port_rst_n && local_locked && port_cfg.enable;
  end

  a_frontier_never_back :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !reset_seen)
    shown_checked_q && port_cfg.enable |-> elt_frontier_follows(shown_q, tx_frontier))
  else $error("TX frontier went back");

  a_no_event_disabled :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    !port_cfg.enable |=> !tx_event[0].valid && !tx_event[1].valid)
  else $error("event produced while the port was disabled");

  a_sof_from_first_beat :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    port_rst_n && port_cfg.enable && sof |=> tx_event[1].valid)
  else $error("frame start not reported");
`endif

endmodule
