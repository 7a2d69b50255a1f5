// Clock-alive detector of the port time core: one per port, one shared window
//
// Each port half flips its alive bit every few MAC cycles, and we see it here
// through a bit synchronizer. A port whose bit has not changed for the
// programmed bound has stopped. We also count the flips in a window of 64
// core cycles, judged every half window, so that a clock that pauses or runs
// in bursts is caught even when no single gap reaches the bound: a short
// count clears the lock, and a count under three quarters of nominal
// excludes the port. A lag count, which gains a cycle every cycle and gives
// back the nominal cycles of each flip, bounds the time a port loses over
// many short pauses.
module elt_port_time_alive
  import elt_pkg::*;
#(
  parameter int unsigned NumPorts = 4
) (
  input logic clk,
  input logic rst_n,

  input logic [    NumPorts-1:0] alive,
  input logic [    NumPorts-1:0] in_reset,
  input logic [    NumPorts-1:0] marker,
  input logic [PtBoundWidth-1:0] bound,

  output logic                window_end,
  output logic [NumPorts-1:0] flip,
  output logic [NumPorts-1:0] healthy,
  output logic [NumPorts-1:0] lock_clear,
  output logic [NumPorts-1:0] exclude
);

  localparam int unsigned WindowWidth = $clog2(PtAliveWindow);
  localparam int unsigned HalfWidth = WindowWidth - 1;

  // Flips in a window at the nominal clocks, 17.36 with a 64-cycle window.
  // The addends are the clock periods, the core's in 2^-32 ns and the port's
  // in 2^-24 ns.
  localparam longint unsigned WindowSpan = 64'(PtAliveWindow) * 64'(CoreAddendNominal);
  localparam longint unsigned FlipSpan = 64'(PtAliveDivide) * (64'(PortAddendNominal) << 8);
  localparam int unsigned NominalFlips = int'(WindowSpan / FlipSpan);
  localparam int unsigned ExcludeFlips = int'((3 * WindowSpan) / (4 * FlipSpan));

  // Judged counts: two short of nominal clears the lock, one short still
  // counts as healthy, because the synchronizer can move a flip across the
  // window edge
  localparam int unsigned ShortFlips = NominalFlips - 2;
  localparam int unsigned HealthyFlips = NominalFlips - 1;
  localparam int unsigned FlipWidth = $clog2(NominalFlips + 4);
  localparam int unsigned HalfFlipWidth = FlipWidth - 1;

  // A gap between flips of this many cycles clears the lock at once. The
  // nominal gap is 3.7 cycles and the synchronizer adds at most two.
  localparam int unsigned LockGap = 8;

  // Lag in 2^-4 core cycles. A flip takes back the nominal core cycles of
  // four MAC cycles (3.6864), and every window end moves the lag a sixteenth
  // of a cycle towards zero, which covers a port 100 ppm off and the rounding
  // of the credit (300 ppm). A port is excluded once it has lost the bound
  // plus two cycles, so a stop is still timed out by its gap first.
  localparam int unsigned LagFrac = 4;
  localparam int unsigned LagWidth = LagFrac + 7;
  localparam longint unsigned FlipCreditWide =
      ((FlipSpan << LagFrac) + 64'(CoreAddendNominal) / 2) / 64'(CoreAddendNominal);
  localparam logic signed [LagWidth-1:0] FlipCredit = LagWidth'(FlipCreditWide);
  localparam logic signed [LagWidth-1:0] LagCycle = LagWidth'(1) <<< LagFrac;
  localparam logic signed [LagWidth-1:0] LagLeak = LagWidth'(1) <<< (LagFrac - 4);
  localparam logic signed [LagWidth-1:0] LagFloor = -(LagWidth'(8) <<< LagFrac);
  localparam int unsigned LagCap = 56;
  localparam int unsigned LagMargin = 2;

  logic        [PtBoundWidth-1:0] lag_limit;
  logic signed [    LagWidth-1:0] lag_top;

  assign lag_limit = ((bound > PtBoundWidth'(LagCap)) ? PtBoundWidth'(LagCap) : bound)
                   + PtBoundWidth'(LagMargin);
  assign lag_top   = LagWidth'(lag_limit) <<< LagFrac;

  // Marker backstop in windows, about four marker periods
  localparam int unsigned QuietWindows = 15;
  localparam int unsigned QuietWidth = $clog2(QuietWindows + 1);

  // Shared window
  logic [WindowWidth-1:0] window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
    end else begin
      window <= window + WindowWidth'(1);
    end
  end

  // A window is judged at the end of each half, over that half and the one
  // before, so that a burst is judged at most a half window after it fills
  // one
  logic half_end;

  assign window_end = window == '1;
  assign half_end   = window[HalfWidth-1:0] == '1;

  // Previous half counts, loaded at every half end
  logic half_clk;

  elt_clock_gate u_half_gate (
    .clk        (clk),
    .enable     (half_end),
    .test_enable(1'b0),
    .gated_clk  (half_clk)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic                     alive_q;
    logic [ PtBoundWidth-1:0] gap;
    logic [HalfFlipWidth-1:0] half_prev;
    logic [HalfFlipWidth-1:0] half_now;
    logic [              1:0] armed;
    logic                     healthy_q;
    logic [   QuietWidth-1:0] quiet;
    logic [      FlipWidth:0] total;
    logic                     judged;
    logic                     gap_long;
    logic                     stopped;
    logic                     count_short;
    logic                     count_low;
    logic                     quiet_out;
    logic signed [LagWidth-1:0] lag;
    logic signed [LagWidth-1:0] lag_step;
    logic signed [LagWidth-1:0] lag_next;
    logic                     lagging;

    assign flip[p] = alive[p] != alive_q;
    assign total         = (FlipWidth + 1)'(half_prev) + (FlipWidth + 1)'(half_now)
                         + (FlipWidth + 1)'(flip[p]);
    assign judged = half_end & armed[1] & ~in_reset[p];
    assign gap_long = ~in_reset[p] & (gap >= PtBoundWidth'(LockGap));
    assign stopped = ~in_reset[p] & (gap >= bound);
    assign count_short = judged & (total <= (FlipWidth + 1)'(ShortFlips));
    assign count_low = judged & (total < (FlipWidth + 1)'(ExcludeFlips));
    assign quiet_out = ~in_reset[p] & (quiet == QuietWidth'(QuietWindows));

    assign lagging = ~in_reset[p] & (lag >= lag_top);

    always_comb begin
      lag_step = LagCycle - (flip[p] ? FlipCredit : '0);
      if (window_end) begin
        lag_step = lag_step + (lag[LagWidth-1] ? LagLeak : -LagLeak);
      end
      lag_next = lag + lag_step;
      if (lag_next < LagFloor) begin
        lag_next = LagFloor;
      end
    end

    assign exclude[p] = stopped | count_low | quiet_out | lagging;
    assign lock_clear[p] = exclude[p] | gap_long | count_short;
    assign healthy[p] = healthy_q;

    // No reset, because judging waits for armed[1], which is cleared with
    // the port and set only after a half end has loaded this count
    always_ff @(posedge half_clk) begin
      half_prev <= (half_now == '1) ? half_now : half_now + HalfFlipWidth'(flip[p]);
    end

    // Counted from one in the cycle after a flip, so that the bound is
    // reached exactly that many cycles after it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alive_q   <= 1'b0;
        gap       <= '0;
        half_now  <= '0;
        armed     <= '0;
        healthy_q <= 1'b0;
        quiet     <= '0;
        lag       <= '0;
      end else begin
        alive_q <= alive[p];

        if (in_reset[p]) begin
          gap       <= '0;
          half_now  <= '0;
          armed     <= '0;
          healthy_q <= 1'b0;
          quiet     <= '0;
          lag       <= '0;
        end else begin
          // Counted afresh after any exclusion, because the port comes back
          // through a fresh acquisition
          if (exclude[p]) begin
            lag <= '0;
          end else begin
            lag <= lag_next;
          end

          if (flip[p]) begin
            gap <= PtBoundWidth'(1);
          end else if (gap != '1) begin
            gap <= gap + PtBoundWidth'(1);
          end

          // The first half after a reset is partial, so judging starts at
          // the third half end
          if (half_end) begin
            half_now  <= '0;
            armed     <= {armed[0], 1'b1};
          end else if (half_now != '1) begin
            half_now <= half_now + HalfFlipWidth'(flip[p]);
          end

          if (marker[p]) begin
            quiet <= '0;
          end else if (window_end && !quiet_out) begin
            quiet <= quiet + QuietWidth'(1);
          end

          if (lock_clear[p]) begin
            healthy_q <= 1'b0;
          end else if (judged && total >= (FlipWidth + 1)'(HealthyFlips)) begin
            healthy_q <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (ExcludeFlips > 0 && ExcludeFlips < ShortFlips)
    else $error("alive window too short for its thresholds");
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) exclude[p] |-> lock_clear[p])
    else $error("port %0d excluded without clearing its lock", p);

    assert property (@(posedge clk) disable iff (!rst_n) in_reset[p] |=> !healthy[p])
    else $error("port %0d healthy while in reset", p);
  end
`endif

endmodule
