// TX stamp unit: SOF and decision events on the MAC-side handshake
//
// The first beat the MAC accepts after reset or after tlast is a frame start,
// and decisions arrive on their own interface. Local time plus egress latency
// is computed every cycle in a two-stage pipeline whether or not an event is
// present, and that one stamp serves as the frontier and as the stamp of
// every event leaving in the same cycle (a decision and a SOF may share it).
module elt_tx_stamp
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_tx_t = elt_axis_tx_t,
  parameter type decision_t = elt_decision_t
) (
  input  logic                    port_clk,
  input  logic                    port_rst_n,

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
  output logic [HighSecWidth-1:0] egress_high_sec
);

  localparam int unsigned LatencyFracWidth = 8;
  localparam int unsigned SubNsShift = LatencyFracWidth - SubNsWidth;
  localparam int unsigned FixedWidth = NsWidth + LatencyFracWidth;
  localparam int unsigned StampWidth = NsWidth + SubNsWidth;

  typedef logic [FixedWidth:0] fixed_t;
  typedef logic [StampWidth:0] stamp_sum_t;
  typedef logic [StampWidth+1:0] stamp_diff_t;

  // The second has no bits below 1/16 ns, so the bits truncated from the sum
  // never change the rollover decision and are dropped before stage B.
  localparam stamp_diff_t OneSecStamp = stamp_diff_t'(NsPerSec) << SubNsWidth;

  // Frame tracking
  logic beat;
  logic sof;
  logic in_frame_q;

  assign beat = tx_mac.tvalid && tx_mac_ready;
  assign sof  = beat && !in_frame_q;

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat) begin
      in_frame_q <= !tx_mac.tlast;
    end
  end

  // Stage A: add egress latency
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below 1/16 ns are truncated
  fixed_t                        now_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_sum_t                    a_sum_q;
  logic       [ LowSecWidth-1:0] a_sec_q;
  logic       [HighSecWidth-1:0] a_high_sec_q;
  logic       [  EpochWidth-1:0] a_epoch_q;
  logic                          a_locked_q;
  logic                          a_decision_valid_q;
  logic                          a_sof_valid_q;

  assign now_sum = {1'b0, local_time.ns, local_time.frac[PortFracWidth-1-:LatencyFracWidth]} +
      fixed_t'(port_cfg.egress);

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      a_sum_q            <= '0;
      a_sec_q            <= '0;
      a_high_sec_q       <= '0;
      a_epoch_q          <= '0;
      a_locked_q         <= 1'b0;
      a_decision_valid_q <= 1'b0;
      a_sof_valid_q      <= 1'b0;
    end else begin
      a_sum_q            <= now_sum[FixedWidth:SubNsShift];
      a_sec_q            <= local_time.sec;
      a_high_sec_q       <= local_time.high_sec;
      a_epoch_q          <= local_epoch;
      a_locked_q         <= local_locked;
      a_decision_valid_q <= port_cfg.enable && decision.valid;
      a_sof_valid_q      <= port_cfg.enable && sof;
    end
  end

  // Payload, stage A
  logic                    a_is_abort_q;
  logic [FrameIdWidth-1:0] a_decision_id_q;
  logic                    a_speculative_q;
  logic                    a_two_step_q;
  logic [FrameIdWidth-1:0] a_sof_id_q;

  always_ff @(posedge port_clk) begin
    a_is_abort_q    <= decision.is_abort;
    a_decision_id_q <= decision.frame_id;
    a_speculative_q <= tx_mac.tuser.speculative;
    a_two_step_q    <= tx_mac.tuser.two_step;
    a_sof_id_q      <= tx_mac.tuser.frame_id;
  end

  // Stage B: second rollover
  stamp_diff_t                     over_sum;
  logic         [  StampWidth-1:0] stamp_value;
  logic                            rollover;
  logic                            sec_wrap;
  elt_capture_t                    frontier_q;
  logic         [HighSecWidth-1:0] high_sec_q;
  logic                            locked_q;
  logic                            decision_valid_q;
  logic                            sof_valid_q;

  assign over_sum = stamp_diff_t'(a_sum_q) - OneSecStamp;
  assign rollover = !over_sum[StampWidth+1];
  assign sec_wrap = rollover && a_sec_q == '1;
  assign stamp_value = rollover ? over_sum[StampWidth-1:0] : a_sum_q[StampWidth-1:0];

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      frontier_q       <= '0;
      high_sec_q       <= '0;
      locked_q         <= 1'b0;
      decision_valid_q <= 1'b0;
      sof_valid_q      <= 1'b0;
    end else begin
      frontier_q.epoch <= a_epoch_q;
      frontier_q.sec   <= a_sec_q + LowSecWidth'(rollover);
      frontier_q.ns    <= stamp_value[StampWidth-1:SubNsWidth];
      frontier_q.subns <= stamp_value[SubNsWidth-1:0];
      high_sec_q       <= a_high_sec_q + HighSecWidth'(sec_wrap);
      locked_q         <= a_locked_q;
      decision_valid_q <= a_decision_valid_q;
      sof_valid_q      <= a_sof_valid_q;
    end
  end

  // Payload, stage B
  logic                    is_abort_q;
  logic [FrameIdWidth-1:0] decision_id_q;
  logic                    speculative_q;
  logic                    two_step_q;
  logic [FrameIdWidth-1:0] sof_id_q;

  always_ff @(posedge port_clk) begin
    is_abort_q    <= a_is_abort_q;
    decision_id_q <= a_decision_id_q;
    speculative_q <= a_speculative_q;
    two_step_q    <= a_two_step_q;
    sof_id_q      <= a_sof_id_q;
  end

  // Outputs
  always_comb begin
    tx_event[0].valid       = decision_valid_q;
    tx_event[0].kind        = is_abort_q ? KindAbort : KindCommit;
    tx_event[0].stamp       = frontier_q;
    tx_event[0].locked      = locked_q;
    tx_event[0].speculative = 1'b0;
    tx_event[0].two_step    = 1'b0;
    tx_event[0].frame_id    = decision_id_q;

    tx_event[1].valid       = sof_valid_q;
    tx_event[1].kind        = KindTxSof;
    tx_event[1].stamp       = frontier_q;
    tx_event[1].locked      = locked_q;
    tx_event[1].speculative = speculative_q;
    tx_event[1].two_step    = two_step_q;
    tx_event[1].frame_id    = sof_id_q;
  end

  assign tx_frontier     = frontier_q;
  assign egress_high_sec = high_sec_q;

  // Ingress latency belongs to the RX side
  logic unused_ingress;
  assign unused_ingress = ^port_cfg.ingress;

`ifndef SYNTHESIS
  if (Cfg.FrameIdWidth != FrameIdWidth) begin : g_bad_frame_id
    $error("elt_tx_stamp carries %0d-bit frame IDs", FrameIdWidth);
  end

  logic stalled;

  assign stalled = tx_mac.tvalid && !tx_mac_ready;

  a_stream_hold :
  assert property (@(posedge port_clk) disable iff (!port_rst_n) stalled |=> $stable(tx_mac))
  else $error("TX beat changed or withdrawn while stalled");

  a_ns_in_range :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    1'b1 ##1 1'b1 |-> tx_frontier.ns < NsPerSec)
  else $error("stamp nanoseconds out of range");

  a_local_ns_in_range :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    1'b1 ##1 1'b1 |-> local_time.ns < NsPerSec)
  else $error("local time nanoseconds out of range");

  a_no_event_disabled :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    !port_cfg.enable |-> ##2 !tx_event[0].valid && !tx_event[1].valid)
  else $error("event produced while the port was disabled");

  a_sof_from_first_beat :
  assert property (@(posedge port_clk) disable iff (!port_rst_n)
    port_rst_n && port_cfg.enable && sof |-> ##2 tx_event[1].valid)
  else $error("frame start not reported");
`endif

endmodule
