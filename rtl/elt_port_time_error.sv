// Marker error pipeline of the port time core: mirror advance and PHC compare
//
// A served marker's PHC capture is kept as the synchronizer delay less the
// PHC nanoseconds. The port's mirror is advanced by 256 addends and by any step
// in flight, and compared with the capture in the capture's own epoch. The
// result is a signed error for the loop and, for a large one, the step that
// takes it out.
module elt_port_time_error
  import elt_pkg::*;
#(
    parameter int unsigned NumPorts    = 4,
    parameter int unsigned PortIdWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1,
    parameter int unsigned AgeWidth    = PortIdWidth + 1,
    // Whole core cycles between the port edge and the marker at the core
    parameter int unsigned SyncCycles  = 2
) (
    input logic clk,
    input logic rst_n,

    // Marker served this cycle
    input logic                           serve_valid,
    input logic         [PortIdWidth-1:0] serve_port,
    input logic         [   AgeWidth-1:0] serve_age,
    input elt_pt_echo_t                   serve_echo,
    input elt_time_t                      phc_time,
    input logic         [ EpochWidth-1:0] phc_epoch,
    input logic         [   NumPorts-1:0] in_reset,

    // Per-port state
    input logic [NumPorts-1:0]                    mirror_valid,
    input logic [NumPorts-1:0][  LowSecWidth-1:0] mirror_sec,
    input logic [NumPorts-1:0][PtNsFracWidth-1:0] mirror_nsf,
    input logic [NumPorts-1:0][   EpochWidth-1:0] mirror_epoch,
    input logic [NumPorts-1:0][  PtTrimWidth-1:0] trim_force,
    input logic [NumPorts-1:0]                    step_seq,
    input logic [NumPorts-1:0]                    out_valid,
    input logic [NumPorts-1:0]                    out_phc,
    input logic [NumPorts-1:0][  LowSecWidth-1:0] out_csec,
    input logic [NumPorts-1:0][      NsWidth-1:0] out_cns,
    input logic [NumPorts-1:0][   EpochWidth-1:0] out_epoch,

    // First marker after a port reset
    output logic                   cap_first,
    output logic [PortIdWidth-1:0] cap_port,

    // Mirror update
    output logic                     diff_valid,
    output logic [  PortIdWidth-1:0] diff_port,
    output logic                     diff_first,
    output logic                     diff_applied,
    output logic                     diff_trim_seq,
    output logic                     diff_step_seq,
    output logic [  LowSecWidth-1:0] store_sec,
    output logic [PtNsFracWidth-1:0] store_nsf,
    output logic [   EpochWidth-1:0] store_epoch,

    // Error and the step that takes it out
    output logic                           err_valid,
    output logic        [ PortIdWidth-1:0] err_port,
    output logic                           err_epoch_ok,
    output logic                           err_small,
    output logic signed [PtErrorWidth-1:0] err_units,
    output logic        [  EpochWidth-1:0] err_cap_epoch,
    output logic                           step_negative,
    output logic        [ LowSecWidth-1:0] step_mag_sec,
    output logic        [     NsWidth-1:0] step_mag_ns
);

  localparam int unsigned NsFracWidth = PtNsFracWidth;
  localparam int unsigned WideWidth = NsFracWidth + 2;
  localparam int unsigned PortAddendWidth = AddendIntWidth + PortFracWidth;
  localparam int unsigned MarkerShift = $clog2(MarkerPeriod);
  localparam int unsigned SpanWidth = PortAddendWidth + MarkerShift;
  localparam int unsigned ErrorWidth = PtErrorWidth;

  localparam logic [NsFracWidth-1:0] SecondUnits = NsFracWidth'(NsPerSec) << PortFracWidth;
  localparam logic [NsFracWidth-1:0] AcquireUnits = NsFracWidth'(100) << PortFracWidth;
  localparam logic signed [WideWidth-1:0] ErrorMax = WideWidth'({(ErrorWidth - 1) {1'b1}});
  localparam logic signed [WideWidth-1:0] ErrorMin = -ErrorMax - 1;

  function automatic logic [NsFracWidth-1:0] capture_offset(input int unsigned age);
    logic [47:0] scaled;
    scaled = (48'(2) * (48'(SyncCycles) + 48'(age)) + 48'(1)) * 48'(CoreAddendNominal);
    return NsFracWidth'(scaled >> (FracWidth - PortFracWidth + 1));
  endfunction

  // Synchronizer delay for the age of the marker
  logic [WideWidth-1:0] serve_offset;

  always_comb begin
    serve_offset = WideWidth'(capture_offset(0));
    for (int unsigned a = 1; a < 2 ** AgeWidth; a++) begin
      if (serve_age == AgeWidth'(a)) begin
        serve_offset = WideWidth'(capture_offset(a));
      end
    end
  end

  // Stage 1: capture, kept as the offset less the PHC nanoseconds
  logic                           cap_valid;
  elt_pt_echo_t                   cap_echo;
  logic         [LowSecWidth-1:0] cap_sec;
  logic         [  WideWidth-1:0] cap_neg;
  logic         [ EpochWidth-1:0] cap_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
      cap_port  <= '0;
      cap_echo  <= '0;
      cap_sec   <= '0;
      cap_neg   <= '0;
      cap_epoch <= '0;
    end else begin
      cap_valid <= serve_valid & ~in_reset[serve_port];
      if (serve_valid) begin
        cap_port <= serve_port;
        cap_echo <= serve_echo;
        cap_sec <= phc_time.sec[LowSecWidth-1:0];
        cap_neg   <= serve_offset - WideWidth'({phc_time.ns, phc_time.frac[FracWidth-1-:PortFracWidth]});
        cap_epoch <= phc_epoch;
      end
    end
  end

  // Stage 1 datapath: mirror plus 256 addends
  logic                          cap_run;
  logic        [LowSecWidth-1:0] cap_mirror_sec;
  logic        [NsFracWidth-1:0] cap_mirror_nsf;
  logic signed [PtTrimWidth-1:0] cap_trim;
  logic        [  SpanWidth-1:0] cap_span;
  logic        [  WideWidth-1:0] cap_base_sum;
  logic                          cap_applied;

  always_comb begin
    cap_run        = cap_valid & (cap_echo.first | mirror_valid[cap_port]);
    cap_mirror_sec = cap_echo.first ? '0 : mirror_sec[cap_port];
    cap_mirror_nsf = cap_echo.first ? '0 : mirror_nsf[cap_port];
    cap_trim       = cap_echo.first ? '0 : trim_force[cap_port];
    cap_span       = SpanWidth'(PortAddendNominal + PortAddendWidth'(cap_trim)) << MarkerShift;
    cap_base_sum   = WideWidth'(cap_mirror_nsf) + WideWidth'(cap_span);
    cap_applied    = ~cap_echo.first & (cap_echo.step_seq != step_seq[cap_port]);
  end

  // Stage 2: second wrap of the mirror, then the step added
  logic                   base_valid;
  logic [PortIdWidth-1:0] base_port;
  logic                   base_first;
  logic                   base_applied;
  logic                   base_trim_seq;
  logic                   base_step_seq;
  logic [NsFracWidth-1:0] base_sum;
  logic [  WideWidth-1:0] base_wrap;
  logic [LowSecWidth-1:0] base_sec_raw;
  logic [LowSecWidth-1:0] base_cap_sec;
  logic [  WideWidth-1:0] base_cap_neg;
  logic [ EpochWidth-1:0] base_cap_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid     <= 1'b0;
      base_port      <= '0;
      base_first     <= 1'b0;
      base_applied   <= 1'b0;
      base_trim_seq  <= 1'b0;
      base_step_seq  <= 1'b0;
      base_sum       <= '0;
      base_wrap      <= '0;
      base_sec_raw   <= '0;
      base_cap_sec   <= '0;
      base_cap_neg   <= '0;
      base_cap_epoch <= '0;
    end else begin
      base_valid <= cap_run & ~in_reset[cap_port];
      if (cap_run) begin
        base_port      <= cap_port;
        base_first     <= cap_echo.first;
        base_applied   <= cap_applied;
        base_trim_seq  <= cap_echo.trim_seq;
        base_step_seq  <= cap_echo.step_seq;
        base_sum       <= cap_base_sum[NsFracWidth-1:0];
        base_wrap      <= cap_base_sum - WideWidth'(SecondUnits);
        base_sec_raw   <= cap_mirror_sec;
        base_cap_sec   <= cap_sec;
        base_cap_neg   <= cap_neg;
        base_cap_epoch <= cap_epoch;
      end
    end
  end

  logic [NsFracWidth-1:0] base_nsf;
  logic [LowSecWidth-1:0] base_sec;
  logic [  WideWidth-1:0] base_step_sum;

  always_comb begin
    base_nsf      = base_wrap[WideWidth-1] ? base_sum : base_wrap[NsFracWidth-1:0];
    base_sec      = base_sec_raw + LowSecWidth'(!base_wrap[WideWidth-1]);
    base_step_sum = WideWidth'(base_nsf) + (WideWidth'(out_cns[base_port]) << PortFracWidth);
  end

  // Stage 3: pick the stored mirror and the one compared with the PHC
  logic [NsFracWidth-1:0] diff_base_nsf;
  logic [LowSecWidth-1:0] diff_base_sec;
  logic [NsFracWidth-1:0] diff_step_sum;
  logic [  WideWidth-1:0] diff_step_wrap;
  logic [LowSecWidth-1:0] diff_step_sec;
  logic [LowSecWidth-1:0] diff_cap_sec;
  logic [  WideWidth-1:0] diff_cap_neg;
  logic [ EpochWidth-1:0] diff_cap_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid     <= 1'b0;
      diff_port      <= '0;
      diff_first     <= 1'b0;
      diff_applied   <= 1'b0;
      diff_trim_seq  <= 1'b0;
      diff_step_seq  <= 1'b0;
      diff_base_nsf  <= '0;
      diff_base_sec  <= '0;
      diff_step_sum  <= '0;
      diff_step_wrap <= '0;
      diff_step_sec  <= '0;
      diff_cap_sec   <= '0;
      diff_cap_neg   <= '0;
      diff_cap_epoch <= '0;
    end else begin
      diff_valid <= base_valid & ~in_reset[base_port];
      if (base_valid) begin
        diff_port      <= base_port;
        diff_first     <= base_first;
        diff_applied   <= base_applied;
        diff_trim_seq  <= base_trim_seq;
        diff_step_seq  <= base_step_seq;
        diff_base_nsf  <= base_nsf;
        diff_base_sec  <= base_sec;
        diff_step_sum  <= base_step_sum[NsFracWidth-1:0];
        diff_step_wrap <= base_step_sum - WideWidth'(SecondUnits);
        diff_step_sec  <= base_sec + out_csec[base_port];
        diff_cap_sec   <= base_cap_sec;
        diff_cap_neg   <= base_cap_neg;
        diff_cap_epoch <= base_cap_epoch;
      end
    end
  end

  // A PHC step counts in the comparison once the PHC has applied it, and a
  // port-only step once the port has.
  logic [NsFracWidth-1:0] stepped_nsf;
  logic [LowSecWidth-1:0] stepped_sec;
  logic                   compare_step;
  logic [ EpochWidth-1:0] epoch_before;
  logic [NsFracWidth-1:0] compare_nsf;
  logic [LowSecWidth-1:0] compare_sec;
  logic [ EpochWidth-1:0] compare_epoch;
  logic [  WideWidth-1:0] diff_x;
  logic [LowSecWidth-1:0] diff_sec;

  always_comb begin
    stepped_nsf = diff_step_wrap[WideWidth-1] ? diff_step_sum : diff_step_wrap[NsFracWidth-1:0];
    stepped_sec = diff_step_sec + LowSecWidth'(!diff_step_wrap[WideWidth-1]);
    if (out_phc[diff_port]) begin
      compare_step = out_valid[diff_port] & (diff_cap_epoch == out_epoch[diff_port]);
    end else begin
      compare_step = out_valid[diff_port] & diff_applied;
    end
    epoch_before  = diff_first ? '0 : mirror_epoch[diff_port];
    store_nsf     = diff_applied ? stepped_nsf : diff_base_nsf;
    store_sec     = diff_applied ? stepped_sec : diff_base_sec;
    store_epoch   = diff_applied ? out_epoch[diff_port] : epoch_before;
    compare_nsf   = compare_step ? stepped_nsf : diff_base_nsf;
    compare_sec   = compare_step ? stepped_sec : diff_base_sec;
    compare_epoch = compare_step ? out_epoch[diff_port] : epoch_before;
    diff_x        = WideWidth'(compare_nsf) + diff_cap_neg;
    diff_sec      = compare_sec - diff_cap_sec;
  end

  // Stage 4: error as whole seconds and a nanosecond part in [0, 1 s)
  logic                   norm_valid;
  logic [PortIdWidth-1:0] norm_port;
  logic                   norm_epoch_ok;
  logic [  WideWidth-1:0] norm_x;
  logic [LowSecWidth-1:0] norm_sec;
  logic [ EpochWidth-1:0] norm_cap_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid     <= 1'b0;
      norm_port      <= '0;
      norm_epoch_ok  <= 1'b0;
      norm_x         <= '0;
      norm_sec       <= '0;
      norm_cap_epoch <= '0;
    end else begin
      norm_valid <= diff_valid & ~in_reset[diff_port];
      if (diff_valid) begin
        norm_port      <= diff_port;
        norm_epoch_ok  <= compare_epoch == diff_cap_epoch;
        norm_x         <= diff_x;
        norm_sec       <= diff_sec;
        norm_cap_epoch <= diff_cap_epoch;
      end
    end
  end

  logic signed [LowSecWidth:0] norm_sec_signed;
  logic signed [LowSecWidth:0] norm_sec_adjusted;
  // In range after the adjustment, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideWidth-1:0] norm_ns_adjusted;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    norm_sec_signed = {norm_sec[LowSecWidth-1], norm_sec};
    if (norm_x[WideWidth-1]) begin
      norm_ns_adjusted  = norm_x + WideWidth'(SecondUnits);
      norm_sec_adjusted = norm_sec_signed - 1;
    end else if (norm_x >= WideWidth'(SecondUnits)) begin
      norm_ns_adjusted  = norm_x - WideWidth'(SecondUnits);
      norm_sec_adjusted = norm_sec_signed + 1;
    end else begin
      norm_ns_adjusted  = norm_x;
      norm_sec_adjusted = norm_sec_signed;
    end
  end

  // Stage 5: signed error, step size and the acquisition decision
  logic signed [  LowSecWidth:0] err_sec;
  logic        [NsFracWidth-1:0] err_ns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid     <= 1'b0;
      err_port      <= '0;
      err_epoch_ok  <= 1'b0;
      err_sec       <= '0;
      err_ns        <= '0;
      err_cap_epoch <= '0;
    end else begin
      err_valid <= norm_valid & ~in_reset[norm_port];
      if (norm_valid) begin
        err_port      <= norm_port;
        err_epoch_ok  <= norm_epoch_ok;
        err_sec       <= norm_sec_adjusted;
        err_ns        <= norm_ns_adjusted[NsFracWidth-1:0];
        err_cap_epoch <= norm_cap_epoch;
      end
    end
  end

  logic signed [WideWidth-1:0] err_wide;
  logic        [  NsWidth-1:0] err_whole_ns;

  always_comb begin
    err_small = ((err_sec == '0) && (err_ns < AcquireUnits)) ||
        ((err_sec == '1) && (err_ns > SecondUnits - AcquireUnits));

    // Error in 2^-16 ns, saturated
    if (err_sec == '0) begin
      err_wide = WideWidth'(err_ns);
    end else if (err_sec == '1) begin
      err_wide = WideWidth'(err_ns) - WideWidth'(SecondUnits);
    end else begin
      err_wide = err_sec[LowSecWidth] ? -WideWidth'(SecondUnits) : WideWidth'(SecondUnits);
    end
    if ((err_wide >>> 8) > ErrorMax) begin
      err_units = {1'b0, {(ErrorWidth - 1) {1'b1}}};
    end else if ((err_wide >>> 8) < ErrorMin) begin
      err_units = {1'b1, {(ErrorWidth - 1) {1'b0}}};
    end else begin
      err_units = ErrorWidth'(err_wide >>> 8);
    end

    // Step that takes the error out, as sign and magnitude
    err_whole_ns  = err_ns[NsFracWidth-1-:NsWidth];
    step_negative = ~err_sec[LowSecWidth];
    if (!err_sec[LowSecWidth]) begin
      step_mag_sec = err_sec[LowSecWidth-1:0];
      step_mag_ns  = err_whole_ns;
    end else if (err_whole_ns == '0) begin
      step_mag_sec = -err_sec[LowSecWidth-1:0];
      step_mag_ns  = '0;
    end else begin
      step_mag_sec = -err_sec[LowSecWidth-1:0] - LowSecWidth'(1);
      step_mag_ns  = NsPerSec - err_whole_ns;
    end
  end

  assign cap_first = cap_valid & cap_echo.first;

endmodule
