// Core halves of the port time units with one shared arithmetic datapath
//
// Each port sends a marker every 256 MAC cycles, and we keep a mirror of its
// local time that advances by 256 addends, plus any step the port echoes, at
// every marker. One sequencer serves the markers in turn, a few tens of cycles
// each, and compares the mirror with the PHC captured at detection, less the
// synchronizer delay and the marker's wait. The error drives a PI loop whose
// output, plus a feed-forward of the PHC rate, goes back to the port as its
// trim, and a large error is removed by a port-only step sent down the same
// word link. State used only while a port's marker is served lives in a
// register file, and a clock-alive detector judges each port clock between
// markers.
module elt_port_time_core
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // PHC
  input  elt_time_t                        phc_time,
  input  logic          [  EpochWidth-1:0] phc_epoch,
  input  logic signed   [   RateWidth-1:0] rate_offset,
  input  logic                             rate_change,
  input  elt_step_cmd_t                    step_cmd,
  input  logic                             step_cmd_valid,
  input  logic                             step_pending,
  output logic          [Cfg.NumPorts-1:0] step_echo,

  // Settings
  input logic [Cfg.NumPorts-1:0] port_enable,
  input logic [            31:0] timeout_bound,

  // Links to the port halves
  output elt_pt_down_t [Cfg.NumPorts-1:0] pt_down,
  input  elt_pt_up_t   [Cfg.NumPorts-1:0] pt_up,

  // Port state
  output logic [Cfg.NumPorts-1:0]       port_acquired,
  output logic [Cfg.NumPorts-1:0]       port_locked,
  output logic [Cfg.NumPorts-1:0]       port_timeout,
  output logic [Cfg.NumPorts-1:0][31:0] port_phase_error
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned PortIdWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned AgeWidth = 6;
  localparam int unsigned FilterWidth = 24;
  localparam int unsigned ErrorWidth = FilterWidth;
  localparam int unsigned FeedWidth = TrimWidth + 2;

  // The mirror's low 8 fraction bits never change, because it only moves by
  // 256 port addends and whole nanoseconds, so we keep 2^-16 ns
  localparam int unsigned NsFracWidth = PtNsFracWidth - $clog2(MarkerPeriod);
  localparam int unsigned LockCountWidth = $clog2(32);
  localparam int unsigned StepWordBits = (2 ** PtTagWidth) * TrimWidth;

  // Loop. One trim LSB moves the port by 2^-16 ns per marker, the unit of
  // the error, so a shift of 4 takes out one sixteenth of the error per marker.
  localparam int unsigned PropShift = 4;
  localparam int unsigned IntShift = 8;
  localparam int unsigned IntFracBits = 6;
  localparam int unsigned FilterShift = 4;
  localparam int unsigned IntWidth = PtTrimWidth + IntFracBits + 1;
  localparam int signed TrimLimit = 2 ** (PtTrimWidth - 1) - 1;

  // Marker detection lags the port edge by SyncCycles whole core cycles
  // (the echo handshake's destination flops) plus, on average, half a cycle.
  localparam int unsigned SyncCycles = 2;

  localparam logic [FilterWidth-1:0] LockEnter = 24'd49152;
  localparam logic [FilterWidth-1:0] LockExit = 24'd81920;

  // A written bound under the floor would time out live ports, so it acts as
  // the floor. The window count excludes a stopped port within 56 cycles, so
  // bounds past 255 cycles act as that ceiling.
  localparam logic [PtBoundWidth-1:0] TimeoutFloor = PtBoundWidth'(PtBoundFloor);
  localparam logic [PtBoundWidth-1:0] TimeoutCeiling = '1;
  localparam int unsigned RestartWaitWidth = 3;


  // Per-port state
  logic [NumPorts-1:0]                           state_valid;
  logic [NumPorts-1:0][          EpochWidth-1:0] mirror_epoch;
  logic [NumPorts-1:0]                           step_seq;
  logic [NumPorts-1:0]                           echo_trim_seq;
  logic [NumPorts-1:0]                           sent_seq;
  logic [NumPorts-1:0][         FilterWidth-1:0] filtered;
  logic [NumPorts-1:0][      LockCountWidth-1:0] lock_count;
  logic [NumPorts-1:0]                           acquired;
  logic [NumPorts-1:0]                           locked;
  logic [NumPorts-1:0]                           timed_out;
  logic [PtBoundWidth-1:0]                       bound;
  logic [NumPorts-1:0]                           restart_due;
  logic [NumPorts-1:0][    RestartWaitWidth-1:0] restart_wait;
  logic [NumPorts-1:0]                           restart;
  logic [NumPorts-1:0]                           out_valid;
  logic [NumPorts-1:0]                           out_phc;
  logic [NumPorts-1:0][         LowSecWidth-1:0] out_csec;
  logic [NumPorts-1:0][             NsWidth-1:0] out_cns;
  logic [NumPorts-1:0][          EpochWidth-1:0] out_epoch;
  logic [         LowSecWidth-1:0]               phc_csec;
  logic [             NsWidth-1:0]               phc_cns;
  logic [          EpochWidth-1:0]               phc_step_epoch;
  logic                                          port_step_out;
  logic [NumPorts-1:0]                           send_active;
  logic [NumPorts-1:0]                           send_phc;
  logic [NumPorts-1:0]                           word_taken;
  logic [          PtTagWidth-1:0]               word_index;
  logic                                          word_done;
  elt_pt_tag_e                                   step_tag;
  logic [           TrimWidth-1:0]               step_word;
  logic [NumPorts-1:0]                           down_load;
  logic [NumPorts-1:0]                           load_last;
  logic [NumPorts-1:0][$bits(elt_pt_word_t)-1:0] down_word;
  logic [NumPorts-1:0]                           waiting;
  logic [NumPorts-1:0][            AgeWidth-1:0] wait_age;

  logic [NumPorts-1:0]                           in_reset;
  logic [NumPorts-1:0]                           down_busy;
  logic [NumPorts-1:0]                           marker_in;

  // The feed-forward is refreshed with every marker, so rate changes need no
  // action of their own
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          unused_rate_change;
  assign unused_rate_change = rate_change;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NumPorts; p++) begin : g_link
    assign in_reset[p]  = pt_up[p].in_reset;
    assign down_busy[p] = pt_up[p].down_busy;
    assign marker_in[p] = pt_up[p].marker & ~pt_up[p].in_reset;
    assign pt_down[p]   = '{
        restart: restart[p],
        load: down_load[p],
        word: elt_pt_word_t'(down_word[p])
    };
  end

  // Clock-alive detector
  logic [NumPorts-1:0] alive;
  logic                window_end;
  logic [NumPorts-1:0] alive_flip;
  logic [NumPorts-1:0] alive_ok;
  logic [NumPorts-1:0] alive_lock_clear;
  logic [NumPorts-1:0] alive_exclude;

  for (genvar p = 0; p < NumPorts; p++) begin : g_alive
    assign alive[p] = pt_up[p].alive;
  end

  elt_port_time_alive #(
    .NumPorts(NumPorts)
  ) u_alive (
    .clk       (clk),
    .rst_n     (rst_n),
    .alive     (alive),
    .in_reset  (in_reset),
    .marker    (marker_in),
    .bound     (bound),
    .window_end(window_end),
    .flip      (alive_flip),
    .healthy   (alive_ok),
    .lock_clear(alive_lock_clear),
    .exclude   (alive_exclude)
  );

  // Serve one marker at a time, lowest port first
  logic [   NumPorts-1:0] request;
  logic                   serve_ready;
  logic                   serve_valid;
  logic [PortIdWidth-1:0] serve_port;
  logic [   AgeWidth-1:0] serve_age;

  always_comb begin
    request     = marker_in | waiting;
    serve_valid = |request & serve_ready;
    serve_port  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (request[p]) begin
        serve_port = PortIdWidth'(p);
      end
    end
    serve_age = waiting[serve_port] ? wait_age[serve_port] : '0;
  end

  // Marker error sequencer
  logic signed [  FeedWidth-1:0] feed_forward;
  logic                          cap_first;
  logic        [PortIdWidth-1:0] cap_port;
  logic                          diff_valid;
  logic        [PortIdWidth-1:0] diff_port;
  logic                          diff_first;
  logic                          diff_applied;
  logic                          diff_trim_seq;
  logic                          diff_step_seq;
  logic        [LowSecWidth-1:0] store_sec;
  logic        [NsFracWidth-1:0] store_nsf;
  logic        [ EpochWidth-1:0] store_epoch;
  logic                          err_valid;
  logic        [PortIdWidth-1:0] err_port;
  logic                          err_epoch_ok;
  logic                          err_small;
  logic signed [ ErrorWidth-1:0] err_units;
  logic        [ EpochWidth-1:0] err_cap_epoch;
  logic        [LowSecWidth-1:0] step_add_sec;
  logic        [    NsWidth-1:0] step_add_ns;

  // State rows of the served port
  logic                   read_mirror;
  logic                   read_base;
  logic                   read_loop;
  logic                   use_row;
  logic                   clear_loop;
  logic                   drop_invalid;
  logic [NsFracWidth-1:0] row_nsf;
  logic [LowSecWidth-1:0] row_sec;
  logic [PtTrimWidth-1:0] row_trim0;
  logic [PtTrimWidth-1:0] row_trim1;
  logic [   IntWidth-1:0] row_integral;
  logic [LowSecWidth-1:0] stored_sec;
  logic [   IntWidth-1:0] loop_integral_q;

  elt_port_time_error #(
    .NumPorts      (NumPorts),
    .PortIdWidth   (PortIdWidth),
    .AgeWidth      (AgeWidth),
    .NsFracWidth   (NsFracWidth),
    .LoopErrorWidth(ErrorWidth),
    .FeedWidth     (FeedWidth),
    .SyncCycles    (SyncCycles)
  ) u_error (
    .clk          (clk),
    .rst_n        (rst_n),
    .serve_ready  (serve_ready),
    .serve_valid  (serve_valid),
    .serve_port   (serve_port),
    .serve_age    (serve_age),
    .serve_echo   (pt_up[serve_port].echo),
    .phc_time     (phc_time),
    .phc_epoch    (phc_epoch),
    .rate_offset  (rate_offset),
    .in_reset     (in_reset),
    .state_valid  (state_valid),
    .mirror_epoch (mirror_epoch),
    .step_seq     (step_seq),
    .echo_trim_seq(echo_trim_seq),
    .out_valid    (out_valid),
    .out_phc      (out_phc),
    .out_csec     (out_csec),
    .out_cns      (out_cns),
    .out_epoch    (out_epoch),
    .read_mirror  (read_mirror),
    .read_base    (read_base),
    .read_loop    (read_loop),
    .use_row      (use_row),
    .clear_loop   (clear_loop),
    .drop_invalid (drop_invalid),
    .row_nsf      (row_nsf),
    .row_sec      (row_sec),
    .row_trim0    (row_trim0),
    .row_trim1    (row_trim1),
    .feed_forward (feed_forward),
    .cap_first    (cap_first),
    .cap_port     (cap_port),
    .diff_valid   (diff_valid),
    .diff_port    (diff_port),
    .diff_first   (diff_first),
    .diff_applied (diff_applied),
    .diff_trim_seq(diff_trim_seq),
    .diff_step_seq(diff_step_seq),
    .store_sec    (store_sec),
    .store_nsf    (store_nsf),
    .store_epoch  (store_epoch),
    .err_valid    (err_valid),
    .err_port     (err_port),
    .err_epoch_ok (err_epoch_ok),
    .err_small    (err_small),
    .err_units    (err_units),
    .err_cap_epoch(err_cap_epoch),
    .step_add_sec (step_add_sec),
    .step_add_ns  (step_add_ns)
  );

  // Planner and step buffer state
  logic                   plan_busy;
  logic [PortIdWidth-1:0] plan_port;
  logic                   plan_commit;
  logic                   buf_busy;
  logic                   plan_start;
  logic                   err_good;
  logic                   err_acquire;
  logic                   err_drop;
  logic                   err_loop;
  logic [   NumPorts-1:0] port_planning;
  logic                   err_current;

  // A marker captured before a PHC step and judged after it is stale. It may
  // show a small error against the old epoch, from a port-only step that was
  // already armed when the PHC step was scheduled, so we neither acquire nor
  // plan on it and wait for a marker captured in the current epoch.
  always_comb begin
    buf_busy = |send_active;
    for (int p = 0; p < NumPorts; p++) begin
      port_planning[p] = (plan_busy && plan_port == PortIdWidth'(p)) ||
          (send_active[p] && !send_phc[p]) || out_valid[p];
    end
    err_current = err_cap_epoch == phc_epoch;
    err_good = err_valid & err_epoch_ok & err_small;
    err_drop = err_valid & acquired[err_port] & ~err_good;
    err_loop = err_valid & acquired[err_port] & err_good;
    err_acquire = err_good & err_current & ~acquired[err_port] & ~port_planning[err_port] &
        ~step_pending & ~step_cmd_valid & port_enable[err_port] & alive_ok[err_port] &
        ~alive_lock_clear[err_port] & ~restart_due[err_port] & ~restart[err_port];
    port_step_out = |(out_valid & ~out_phc);
    plan_start = err_valid & ~err_good & err_current & ~port_planning[err_port] & ~plan_busy &
        ~buf_busy & ~port_step_out & ~step_pending & ~step_cmd_valid & ~in_reset[err_port] &
        port_enable[err_port] & alive_ok[err_port] & ~restart_due[err_port] &
        ~restart[err_port];
  end

  // Filter and integrator
  logic                          loop_valid;
  logic                          loop_first;
  logic        [PortIdWidth-1:0] loop_port;
  logic signed [ ErrorWidth-1:0] loop_error;

  // The sequencer holds the error for the loop and trim stages
  assign loop_error = err_units;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid <= 1'b0;
      loop_first <= 1'b0;
      loop_port  <= '0;
    end else begin
      loop_valid <= (err_loop | err_acquire) & ~in_reset[err_port];
      loop_first <= err_acquire;
      if (err_valid) begin
        loop_port <= err_port;
      end
    end
  end

  // The error is under the acquisition limit here, well inside the filter width
  logic signed [FilterWidth:0]   loop_filter_diff;
  logic signed [FilterWidth-1:0] loop_filter;
  logic signed [   IntWidth:0]   loop_int_sum;
  logic signed [ IntWidth-1:0]   loop_integral;
  logic signed [PtTrimWidth:0]   feed_trim;
  logic signed [PtTrimWidth:0]   feed_above;
  logic signed [PtTrimWidth:0]   feed_below;
  logic signed [   IntWidth:0]   int_high;
  logic signed [   IntWidth:0]   int_low;

  // Anti-windup. The integral alone never takes the trim past a limit, so
  // it cannot wind up while the feed-forward holds the trim near one. The
  // register block keeps the feed-forward within the trim's range, and the
  // bounds come from its register, off the path through the sum.
  always_comb begin
    feed_trim  = (PtTrimWidth + 1)'(feed_forward);
    feed_above = feed_trim[PtTrimWidth] ? '0 : feed_trim;
    feed_below = feed_trim[PtTrimWidth] ? feed_trim : '0;
    int_low    = (IntWidth + 1)'(feed_above - (PtTrimWidth + 1)'(TrimLimit)) <<< IntFracBits;
    int_high   = (IntWidth + 1)'(feed_below + (PtTrimWidth + 1)'(TrimLimit)) <<< IntFracBits;
  end

  always_comb begin
    loop_filter_diff = (FilterWidth + 1)'(loop_error) -
        (FilterWidth + 1)'($signed(filtered[loop_port]));
    if (loop_first) begin
      loop_filter = loop_error;
    end else begin
      loop_filter = filtered[loop_port] + FilterWidth'(loop_filter_diff >>> FilterShift);
    end
    loop_int_sum = (IntWidth + 1)'($signed(row_integral)) +
        (IntWidth + 1)'(loop_error >>> (IntShift - IntFracBits));
    if (loop_int_sum > int_high) begin
      loop_integral = IntWidth'(int_high);
    end else if (loop_int_sum < int_low) begin
      loop_integral = IntWidth'(int_low);
    end else begin
      loop_integral = IntWidth'(loop_int_sum);
    end
  end


  // Step buffer and port-only step planner
  elt_pt_step_t                    step_buf;
  logic         [StepWordBits-1:0] step_buf_words;
  logic         [ LowSecWidth-1:0] cmd_csec;
  logic         [     NsWidth-1:0] cmd_cns;
  logic         [ LowSecWidth-1:0] plan_csec;
  logic         [     NsWidth-1:0] plan_cns;
  logic         [  EpochWidth-1:0] plan_epoch;

  assign step_buf_words = StepWordBits'(step_buf);

  elt_port_time_planner #(
    .NumPorts   (NumPorts),
    .PortIdWidth(PortIdWidth)
  ) u_planner (
    .clk           (clk),
    .rst_n         (rst_n),
    .plan_start    (plan_start),
    .start_port    (err_port),
    .start_sec     (stored_sec),
    .start_ns      (row_nsf[NsFracWidth-1-:NsWidth]),
    .start_add_sec (step_add_sec),
    .start_add_ns  (step_add_ns),
    .start_epoch   (err_cap_epoch),
    .phc_sec       (phc_time.sec),
    .step_cmd      (step_cmd),
    .step_cmd_valid(step_cmd_valid),
    .in_reset      (in_reset),
    .plan_busy     (plan_busy),
    .plan_port     (plan_port),
    .plan_commit   (plan_commit),
    .step_buf      (step_buf),
    .cmd_csec      (cmd_csec),
    .cmd_cns       (cmd_cns),
    .plan_csec     (plan_csec),
    .plan_cns      (plan_cns),
    .plan_epoch    (plan_epoch)
  );

  // Trim, lock state and the trim word
  logic                          trim_valid;
  logic        [PortIdWidth-1:0] trim_port;
  logic signed [ ErrorWidth-1:0] trim_error;

  assign trim_error = err_units;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_valid <= 1'b0;
      trim_port  <= '0;
    end else begin
      trim_valid <= loop_valid & ~in_reset[loop_port];
      if (loop_valid) begin
        trim_port  <= loop_port;
      end
    end
  end

  // Wide enough for the feed-forward of any frequency word, before the clamp
  localparam int unsigned RawWidth = FeedWidth + 1;
  localparam int unsigned TrimLow = PtTrimWidth - 1;
  localparam int unsigned TrimHigh = RawWidth - TrimLow;

  logic signed [     IntWidth:0] trim_int;
  logic signed [     IntWidth:0] trim_prop;
  logic        [   RawWidth-1:0] trim_feed;
  logic        [   RawWidth-1:0] trim_int_not;
  logic        [   RawWidth-1:0] trim_prop_not;
  logic        [   RawWidth-1:0] trim_save;
  logic        [   RawWidth-1:0] trim_carry;
  logic        [      TrimLow:0] trim_low;
  logic                          trim_low_zero;
  logic        [   TrimHigh-1:0] trim_high0;
  logic        [   TrimHigh-1:0] trim_high1;
  logic                          trim_sign;
  logic                          trim_over0;
  logic                          trim_over1;
  logic                          trim_under0;
  logic                          trim_under1;
  logic                          trim_over;
  logic                          trim_under;
  logic        [FilterWidth-1:0] trim_filter_mag;
  logic        [PtTrimWidth-1:0] send_trim;
  logic                          send_trim_now;

  // The trim stage takes the integral that the loop stage left in its
  // register, and the filter through the loop stage's own select. No error
  // comes between the two, so loop_port still names the trim's port.
  always_comb begin
    trim_int = (IntWidth + 1)'($signed(loop_integral_q) >>> IntFracBits);
    trim_prop = (IntWidth + 1)'(trim_error >>> PropShift);
    trim_filter_mag = filtered[loop_port][FilterWidth-1] ? -filtered[loop_port] : filtered[loop_port];

    // Raw trim feed_forward - trim_int - trim_prop in carry-save form. The
    // negations' two +1 go in as the carry word's LSB and the low carry-in.
    trim_feed = RawWidth'(feed_forward);
    trim_int_not = ~RawWidth'(trim_int);
    trim_prop_not = ~RawWidth'(trim_prop);
    trim_save = trim_feed ^ trim_int_not ^ trim_prop_not;
    trim_carry = {
      (trim_feed[RawWidth-2:0] & trim_int_not[RawWidth-2:0])
          | (trim_feed[RawWidth-2:0] & trim_prop_not[RawWidth-2:0])
          | (trim_int_not[RawWidth-2:0] & trim_prop_not[RawWidth-2:0]),
      1'b1
    };

    // The bits above the clamp's 16, and the clamp itself, are formed for
    // both low carries, because a 27-bit ripple with the clamp behind it left
    // the word into the port handshake with less than 100 ps of slack.
    trim_low = (TrimLow + 1)'(trim_save[TrimLow-1:0]) + (TrimLow + 1)'(trim_carry[TrimLow-1:0])
        + (TrimLow + 1)'(1);
    trim_low_zero = trim_low[TrimLow-1:0] == '0;
    trim_high0 = trim_save[RawWidth-1:TrimLow] + trim_carry[RawWidth-1:TrimLow];
    trim_high1 = trim_save[RawWidth-1:TrimLow] + trim_carry[RawWidth-1:TrimLow] + TrimHigh'(1);

    // Clamp to +/-(2^16 - 1)
    trim_over0 = !trim_high0[TrimHigh-1] && (trim_high0[TrimHigh-2:0] != '0);
    trim_over1 = !trim_high1[TrimHigh-1] && (trim_high1[TrimHigh-2:0] != '0);
    trim_under0 = trim_high0[TrimHigh-1] && !((&trim_high0[TrimHigh-2:0]) && !trim_low_zero);
    trim_under1 = trim_high1[TrimHigh-1] && !((&trim_high1[TrimHigh-2:0]) && !trim_low_zero);
    trim_sign = trim_low[TrimLow] ? trim_high1[0] : trim_high0[0];
    trim_over = trim_low[TrimLow] ? trim_over1 : trim_over0;
    trim_under = trim_low[TrimLow] ? trim_under1 : trim_under0;
    if (trim_over) begin
      send_trim = PtTrimWidth'(TrimLimit);
    end else if (trim_under) begin
      send_trim = -PtTrimWidth'(TrimLimit);
    end else begin
      send_trim = {trim_sign, trim_low[TrimLow-1:0]};
    end
    send_trim_now = trim_valid & acquired[trim_port] &
        (sent_seq[trim_port] == echo_trim_seq[trim_port]) & ~send_active[trim_port] &
        ~down_busy[trim_port] & ~load_last[trim_port] & ~in_reset[trim_port];
  end

  // Words down: step words first, then the trim
  logic [NumPorts-1:0] step_go;
  logic [NumPorts-1:0] trim_go;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      step_go[p]   = send_active[p] & ~word_taken[p] & ~down_busy[p] & ~load_last[p] &
          ~in_reset[p];
      trim_go[p]   = send_trim_now & (trim_port == PortIdWidth'(p));
      down_load[p] = step_go[p] | trim_go[p];
      if (step_go[p]) begin
        down_word[p] = {step_tag, step_word};
      end else begin
        down_word[p] = {sent_seq[p] ? PtTagTrim0 : PtTagTrim1, TrimWidth'($signed(send_trim))};
      end
    end
  end


  // Step word offered to the ports
  assign step_tag  = elt_pt_tag_e'(PtTagWidth'(PtTagStep0) + word_index);
  assign step_word = step_buf_words[word_index*TrimWidth+:TrimWidth];
  assign word_done = buf_busy && ((word_taken | step_go) & send_active) == send_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
    end else if (step_cmd_valid || plan_commit || !buf_busy) begin
      word_index <= '0;
    end else if (word_done) begin
      word_index <= word_index + PtTagWidth'(1);
    end
  end

  // Step adds. A PHC step is the same for every port, and only one port-only
  // step is outstanding at a time, so one copy of each serves all ports.
  logic phc_add_clk;

  elt_clock_gate u_phc_add_gate (
    .clk        (clk),
    .enable     (step_cmd_valid),
    .test_enable(1'b0),
    .gated_clk  (phc_add_clk)
  );

  always_ff @(posedge phc_add_clk) begin
    phc_csec       <= cmd_csec;
    phc_cns        <= cmd_cns;
    phc_step_epoch <= step_cmd.new_epoch;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    assign out_csec[p]  = out_phc[p] ? phc_csec : plan_csec;
    assign out_cns[p]   = out_phc[p] ? phc_cns : plan_cns;
    assign out_epoch[p] = out_phc[p] ? phc_step_epoch : plan_epoch;
  end

  // Timeout bound, held between the floor and the ceiling. The register is
  // quasi-static, so we clamp it in place rather than keep a copy.
  always_comb begin
    if (timeout_bound < 32'(TimeoutFloor)) begin
      bound = TimeoutFloor;
    end else if (timeout_bound > 32'(TimeoutCeiling)) begin
      bound = TimeoutCeiling;
    end else begin
      bound = timeout_bound[PtBoundWidth-1:0];
    end
  end

  // Restart of a port's time logic. A step that had gone down when the clock
  // stopped could still be applied once it runs again, after the step's add
  // here was replaced, so we restart the port half and acquire from its first
  // marker. The same holds for a port that left the step's wait set, by a
  // disable or a large error, and had not echoed the step by the next one,
  // and for a port whose reset came while its clock was stopped, which
  // cleared the state here but not its counter. The restart waits several
  // windows, to keep the restarted time out of the merger while it drains the
  // port. It is held until the alive bit moves, so that the port's reset
  // synchronizer sees it on a running clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_due  <= '0;
      restart_wait <= '0;
      restart      <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (in_reset[p]) begin
          restart_due[p]  <= 1'b0;
          restart_wait[p] <= '0;
          if (alive_flip[p]) begin
            restart[p] <= 1'b0;
          end
        end else begin
          if (alive_exclude[p] && (out_valid[p] || send_active[p] || step_cmd_valid)) begin
            restart_due[p] <= 1'b1;
          end
          if (step_cmd_valid && out_valid[p] && out_phc[p]) begin
            restart_due[p] <= 1'b1;
          end
          if (drop_invalid && err_port == PortIdWidth'(p)) begin
            restart_due[p] <= 1'b1;
          end
          if (restart_due[p] && window_end) begin
            if (restart_wait[p] == '1) begin
              restart[p] <= 1'b1;
            end else begin
              restart_wait[p] <= restart_wait[p] + RestartWaitWidth'(1);
            end
          end
        end
      end
    end
  end

  // Per-port state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid   <= '0;
      sent_seq      <= '0;
      lock_count    <= '0;
      acquired      <= '0;
      locked        <= '0;
      timed_out     <= '0;
      out_valid     <= '0;
      out_phc       <= '0;
      send_active   <= '0;
      send_phc      <= '0;
      word_taken    <= '0;
      load_last     <= '0;
      waiting       <= '0;
      wait_age      <= '0;
      step_echo     <= '0;
    end else begin
      step_echo <= '0;

      for (int p = 0; p < NumPorts; p++) begin
        // Marker queue
        if (request[p] && !(serve_valid && serve_port == PortIdWidth'(p))) begin
          waiting[p] <= 1'b1;
          if (!waiting[p]) begin
            wait_age[p] <= AgeWidth'(1);
          end else if (wait_age[p] != '1) begin
            wait_age[p] <= wait_age[p] + AgeWidth'(1);
          end
        end else begin
          waiting[p]  <= 1'b0;
          wait_age[p] <= '0;
        end

        // First marker after a port reset: start from the reset state
        if (cap_first && cap_port == PortIdWidth'(p)) begin
          acquired[p]    <= 1'b0;
          locked[p]      <= 1'b0;
          lock_count[p]  <= '0;
          out_valid[p]   <= 1'b0;
          send_active[p] <= 1'b0;
          sent_seq[p]    <= 1'b0;
        end

        // Mirror update
        if (diff_valid && diff_port == PortIdWidth'(p)) begin
          state_valid[p] <= 1'b1;
          if (diff_applied) begin
            out_valid[p] <= 1'b0;
            step_echo[p] <= out_valid[p] & out_phc[p];
          end
        end

        // Acquisition
        if (err_port == PortIdWidth'(p)) begin
          if (err_acquire) begin
            acquired[p]   <= 1'b1;
            timed_out[p]  <= 1'b0;
            lock_count[p] <= '0;
          end
          if (err_drop) begin
            acquired[p]   <= 1'b0;
            locked[p]     <= 1'b0;
            lock_count[p] <= '0;
          end
        end


        // Lock on the filtered error
        if (trim_valid && trim_port == PortIdWidth'(p) && acquired[p]) begin
          if (locked[p]) begin
            if (trim_filter_mag > LockExit) begin
              locked[p]     <= 1'b0;
              lock_count[p] <= '0;
            end
          end else if (trim_filter_mag < LockEnter) begin
            lock_count[p] <= lock_count[p] + LockCountWidth'(1);
            if (lock_count[p] == '1) begin
              locked[p] <= 1'b1;
            end
          end else begin
            lock_count[p] <= '0;
          end
        end

        // Trim word
        load_last[p] <= down_load[p];
        if (trim_go[p]) begin
          sent_seq[p] <= ~sent_seq[p];
        end

        // Step words have the link first, and every port takes a word
        // before the next one is offered
        if (step_go[p]) begin
          word_taken[p] <= 1'b1;
        end
        if (word_done) begin
          word_taken[p] <= 1'b0;
          if (word_index == PtTagWidth'(PtStepWords - 1)) begin
            send_active[p] <= 1'b0;
            if (send_active[p] && !send_phc[p]) begin
              out_valid[p] <= 1'b1;
              out_phc[p]   <= 1'b0;
            end
          end
        end

        if (plan_commit && plan_port == PortIdWidth'(p)) begin
          send_active[p] <= 1'b1;
          send_phc[p]    <= 1'b0;
          word_taken[p]  <= 1'b0;
        end

        // PHC step: forwarded to every acquired port. A port-only step still
        // being sent is dropped, and its port plans again after the step.
        if (step_cmd_valid) begin
          if (send_active[p] && !send_phc[p]) begin
            send_active[p] <= 1'b0;
          end
          // An older PHC step still outstanding at a port that dropped out
          // is forgotten, because its add is replaced below. The port may
          // still apply it, so its time logic is restarted.
          if (out_valid[p] && out_phc[p]) begin
            out_valid[p] <= 1'b0;
          end
          if (acquired[p] && !out_valid[p] && !in_reset[p]) begin
            out_valid[p]   <= 1'b1;
            out_phc[p]     <= 1'b1;
            send_active[p] <= 1'b1;
            send_phc[p]    <= 1'b1;
            word_taken[p]  <= 1'b0;
          end else if (acquired[p]) begin
            acquired[p] <= 1'b0;
            locked[p]   <= 1'b0;
          end
        end

        // Clock-alive detector. A pause clears the lock at once, while the
        // port stays acquired. An exclusion stops any step still going down,
        // but a step already sent stays outstanding until the port echoes it
        // or restarts, so that the mirror never loses a step it applied.
        if (alive_lock_clear[p]) begin
          locked[p]     <= 1'b0;
          lock_count[p] <= '0;
        end
        if (alive_exclude[p]) begin
          send_active[p] <= 1'b0;
          timed_out[p]   <= 1'b1;
          acquired[p]    <= 1'b0;
        end

        // Disabled port. The merger includes it again only on a fresh
        // acquisition, so we drop it here and acquire again after the enable.
        // The mirror and step bookkeeping go on, because the port half runs.
        if (!port_enable[p]) begin
          acquired[p]   <= 1'b0;
          locked[p]     <= 1'b0;
          lock_count[p] <= '0;
        end

        // Port in reset
        if (in_reset[p]) begin
          state_valid[p]   <= 1'b0;
          sent_seq[p]      <= 1'b0;
          lock_count[p]    <= '0;
          acquired[p]      <= 1'b0;
          locked[p]        <= 1'b0;
          out_valid[p]     <= 1'b0;
          send_active[p]   <= 1'b0;
          load_last[p]     <= 1'b0;
          waiting[p]       <= 1'b0;
        end
      end
    end
  end

  // Narrow per-port state, in clock-gated groups. A port in reset, or at its
  // first marker after one, clears its filter through the same gate.
  for (genvar p = 0; p < NumPorts; p++) begin : g_state
    logic mirror_load;
    logic loop_load;
    logic clear;
    logic mirror_clk;
    logic loop_clk;

    assign clear = in_reset[p] | (cap_first && cap_port == PortIdWidth'(p));
    assign mirror_load = diff_valid && diff_port == PortIdWidth'(p);
    assign loop_load = loop_valid && loop_port == PortIdWidth'(p);

    elt_clock_gate u_mirror_gate (
      .clk        (clk),
      .enable     (mirror_load),
      .test_enable(1'b0),
      .gated_clk  (mirror_clk)
    );

    elt_clock_gate u_loop_gate (
      .clk        (clk),
      .enable     (loop_load | clear | ~rst_n),
      .test_enable(1'b0),
      .gated_clk  (loop_clk)
    );

    logic [ EpochWidth-1:0] mirror_epoch_q;
    logic                   step_seq_q;
    logic                   echo_trim_seq_q;
    logic [FilterWidth-1:0] filtered_q;

    // No reset here, because state_valid, which a reset clears, guards every
    // read, and a port's first marker stores the group afresh
    always_ff @(posedge mirror_clk) begin
      mirror_epoch_q  <= store_epoch;
      step_seq_q      <= diff_step_seq;
      echo_trim_seq_q <= diff_trim_seq;
    end

    always_ff @(posedge loop_clk or negedge rst_n) begin
      if (!rst_n) begin
        filtered_q <= '0;
      end else if (in_reset[p] || !loop_load) begin
        filtered_q <= '0;
      end else begin
        filtered_q <= loop_filter;
      end
    end

    assign mirror_epoch[p]  = mirror_epoch_q;
    assign step_seq[p]      = step_seq_q;
    assign echo_trim_seq[p] = echo_trim_seq_q;
    assign filtered[p]      = filtered_q;
  end

  // State register file
  //
  // Three rows a port: the mirror's nanoseconds and fraction, a base row with
  // the mirror's seconds and two trim slots, and the loop row with the
  // integrator. The trim in force is the slot named by the port's last echo,
  // and a new trim goes into the other one, so the trim sent is never copied.
  // A first marker writes the whole base row and clears the loop row, so that
  // no row of an earlier life is read again.
  localparam int unsigned RowWidth = NsFracWidth;
  localparam int unsigned RowIdWidth = 2;
  localparam int unsigned StateWords = 2 ** (PortIdWidth + RowIdWidth);
  localparam logic [RowIdWidth-1:0] RowMirror = 2'd0;
  localparam logic [RowIdWidth-1:0] RowBase = 2'd1;
  localparam logic [RowIdWidth-1:0] RowLoop = 2'd2;
  localparam int unsigned Trim0Low = LowSecWidth;
  localparam int unsigned Trim1Low = LowSecWidth + PtTrimWidth;
  localparam logic [RowWidth-1:0] SecMask = RowWidth'({LowSecWidth{1'b1}});
  localparam logic [RowWidth-1:0] Trim0Mask = RowWidth'({PtTrimWidth{1'b1}}) << Trim0Low;
  localparam logic [RowWidth-1:0] Trim1Mask = RowWidth'({PtTrimWidth{1'b1}}) << Trim1Low;

  logic                               base_due;
  logic                               base_first;
  logic                               row_rd_en;
  logic [ PortIdWidth+RowIdWidth-1:0] row_rd_addr;
  logic [               RowWidth-1:0] row_rd_data;
  logic                               row_wr_en;
  logic [ PortIdWidth+RowIdWidth-1:0] row_wr_addr;
  logic [               RowWidth-1:0] row_wr_data;
  logic [               RowWidth-1:0] row_wr_mask;
  logic                               trim_write;
  logic                               base_write;

  always_comb begin
    row_rd_en   = read_mirror | read_base | read_loop;
    row_rd_addr = {err_port, read_loop ? RowLoop : read_base ? RowBase : RowMirror};
  end

  assign row_nsf      = row_rd_data;
  assign row_sec      = row_rd_data[LowSecWidth-1:0];
  assign row_trim0    = row_rd_data[Trim0Low+:PtTrimWidth];
  assign row_trim1    = row_rd_data[Trim1Low+:PtTrimWidth];
  assign row_integral = row_rd_data[IntWidth-1:0];

  // The seconds of the mirror wait a cycle for the write port, and stay for
  // the planner at the error
  logic stored_clk;

  elt_clock_gate u_stored_gate (
    .clk        (clk),
    .enable     (diff_valid),
    .test_enable(1'b0),
    .gated_clk  (stored_clk)
  );

  always_ff @(posedge stored_clk) begin
    stored_sec <= store_sec;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_due   <= 1'b0;
      base_first <= 1'b0;
    end else begin
      base_due   <= diff_valid;
      base_first <= diff_first;
    end
  end

  // Integral for the trim stage
  logic integral_clk;

  elt_clock_gate u_integral_gate (
    .clk        (clk),
    .enable     (loop_valid),
    .test_enable(1'b0),
    .gated_clk  (integral_clk)
  );

  always_ff @(posedge integral_clk) begin
    loop_integral_q <= loop_integral;
  end

  // One write a cycle, in the order of the sequence
  assign trim_write = send_trim_now;
  assign base_write = base_due & ~in_reset[err_port];

  always_comb begin
    row_wr_en   = diff_valid | base_write | clear_loop | loop_valid | trim_write;
    row_wr_addr = {err_port, RowMirror};
    row_wr_data = store_nsf;
    row_wr_mask = '1;
    if (base_write) begin
      row_wr_addr = {err_port, RowBase};
      row_wr_data = RowWidth'(stored_sec);
      row_wr_mask = base_first ? '1 : SecMask;
    end else if (clear_loop) begin
      row_wr_addr = {err_port, RowLoop};
      row_wr_data = '0;
    end else if (loop_valid) begin
      row_wr_addr = {loop_port, RowLoop};
      row_wr_data = RowWidth'(loop_integral);
    end else if (trim_write) begin
      row_wr_addr = {trim_port, RowBase};
      row_wr_data = RowWidth'({send_trim, send_trim}) << Trim0Low;
      row_wr_mask = sent_seq[trim_port] ? Trim0Mask : Trim1Mask;
    end
  end

  elt_regfile #(
    .Words(StateWords),
    .Width(RowWidth)
  ) u_state (
    .wr_clk (clk),
    .wr_en  (row_wr_en),
    .wr_addr(row_wr_addr),
    .wr_data(row_wr_data),
    .wr_mask(row_wr_mask),
    .rd_clk (clk),
    .rd_en  (row_rd_en),
    .rd_addr(row_rd_addr),
    .rd_data(row_rd_data)
  );

  assign port_acquired = acquired;
  assign port_locked   = locked;
  assign port_timeout  = timed_out;

  for (genvar p = 0; p < NumPorts; p++) begin : g_error
    assign port_phase_error[p] = 32'($signed(filtered[p]));
  end

`ifndef SYNTHESIS
  // A port is never made acquired while a step is pending
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        acquired[p]
    ) |-> !$past(
        step_pending
    ))
    else $error("port %0d acquired while a step was pending", p);

    // Acquired only from a marker in the PHC's current epoch
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        acquired[p]
    ) |-> $past(
        mirror_epoch[p] == phc_epoch
    ))
    else $error("port %0d acquired outside the PHC epoch", p);

    assert property (@(posedge clk) disable iff (!rst_n) locked[p] |-> acquired[p])
    else $error("port %0d locked without being acquired", p);

    // Every cause of exclusion clears acquisition
    assert property (@(posedge clk) disable iff (!rst_n) !port_enable[p] |=> !acquired[p])
    else $error("port %0d acquired while disabled", p);

    assert property (@(posedge clk) disable iff (!rst_n) in_reset[p] |=> !acquired[p])
    else $error("port %0d acquired while in reset", p);

    assert property (@(posedge clk) disable iff (!rst_n) timed_out[p] |-> !acquired[p])
    else $error("port %0d acquired while timed out", p);

    // A port due for a restart waits for it
    assert property (@(posedge clk) disable iff (!rst_n)
                     restart_due[p] || restart[p] |-> !acquired[p])
    else $error("port %0d acquired ahead of its restart", p);

    assert property (@(posedge clk) disable iff (!rst_n) down_load[p] |-> !load_last[p])
    else $error("port %0d loaded two words back to back", p);

    // A step echo only comes from a port that had the step
    assert property (@(posedge clk) disable iff (!rst_n)
                     diff_valid && diff_port == PortIdWidth'(p) && diff_applied |->
                     out_valid[p] || restart_due[p] || restart[p])
    else $error("port %0d applied a step it was not sent", p);
  end

  // A port-only step moves time within an epoch, so its port is never
  // acquired while one is planned or outstanding
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_step
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[p] && !out_phc[p] |-> !acquired[p])
    else $error("port %0d acquired with a port-only step outstanding", p);
  end

  // A port out of reset, enabled and with a healthy clock is acquired, or
  // gets a port-only step, within a bounded number of its markers. Other
  // ports' steps can hold it off for a few markers each, so the bound is loose.
  localparam int unsigned StallMarkers = 32;

  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_progress
    logic       ready;
    logic [5:0] stalled;

    assign ready = err_valid && err_port == PortIdWidth'(p) && err_current && !acquired[p] &&
        port_enable[p] && alive_ok[p] && !alive_lock_clear[p] && !restart_due[p] &&
        !restart[p] && !in_reset[p] && !step_pending && !step_cmd_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled <= '0;
      end else if (in_reset[p] || acquired[p] ||
                   (err_port == PortIdWidth'(p) && (plan_start || err_acquire))) begin
        stalled <= '0;
      end else if (ready && stalled != '1) begin
        stalled <= stalled + 6'd1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) stalled < 6'(StallMarkers))
    else $error("port %0d ready for %0d markers with no acquisition or step", p, StallMarkers);
  end

  // The state register file takes one write a cycle. The sequence also keeps
  // every read off the row written at the same edge: within a service each
  // row is read and written on different steps, and every write of a service
  // is done by its trim stage, where the next service, started at the loop
  // stage, reads at most the mirror row, which the trim stage never writes.
  // This holds for two markers of the same port back to back as well.
  assert property (@(posedge clk) disable iff (!rst_n)
                   $onehot0({diff_valid, base_write, clear_loop, loop_valid, trim_write}))
  else $error("two state row writes in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd_en && row_wr_en |-> row_rd_addr != row_wr_addr)
  else $error("state row read at the edge that writes it");

  // Row data is taken only for a port with valid state
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_base && use_row |-> state_valid[err_port])
  else $error("state row read for a port without valid state");

  assert property (@(posedge clk) disable iff (!rst_n) trim_valid |-> trim_port == loop_port)
  else $error("trim stage and loop stage name different ports");

  // The loop and trim stages read the error where the sequencer left it
  assert property (@(posedge clk) disable iff (!rst_n) loop_valid || trim_valid |-> $stable(
      err_units
  ))
  else $error("error units moved under the loop");

  assert property (@(posedge clk) disable iff (!rst_n) plan_commit |-> !acquired[plan_port])
  else $error("port-only step planned for an acquired port");

  assert property (@(posedge clk) disable iff (!rst_n) plan_commit |-> !buf_busy)
  else $error("port-only step planned over a step being sent");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_valid & ~out_phc))
  else $error("more than one port-only step outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
    feed_forward <= FeedWidth'(TrimLimit) && feed_forward >= -FeedWidth'(TrimLimit))
  else $error("feed-forward outside the trim's range");
`endif

endmodule
