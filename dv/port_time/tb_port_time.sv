// Port time unit testbench: core half, four port halves, PHC and oscillator models
module tb_port_time;
  timeunit 1ns; timeprecision 1fs;

  import elt_pkg::*;

  localparam elt_cfg_t Cfg = DefaultCfg;
  localparam int NumPorts = Cfg.NumPorts;

  localparam real CorePeriod = 1000.0 / 360.0;
  localparam real PortPeriod = 2.56;
  localparam real Budget = 1.5;
  localparam longint unsigned FracPerNs = 64'd1 << 32;
  localparam longint unsigned NsfPerSec = 64'd1_000_000_000 << 32;
  localparam longint NominalAddend = longint'(CoreAddendNominal);
  localparam int TimeoutCycles = 24;

  // Clocks and resets
  logic                                            clk;
  logic                                            rst_n;
  logic           [  NumPorts-1:0]                 port_clk;
  logic           [  NumPorts-1:0]                 port_rst_n;
  logic           [  NumPorts-1:0]                 port_run;

  // PHC interface
  elt_time_t                                       phc_time;
  logic           [EpochWidth-1:0]                 phc_epoch;
  logic signed    [ RateWidth-1:0]                 rate_offset;
  logic                                            rate_change;
  elt_step_cmd_t                                   step_cmd;
  logic                                            step_cmd_valid;
  logic                                            step_pending;
  logic           [  NumPorts-1:0]                 step_echo;
  logic           [  NumPorts-1:0]                 port_enable;
  logic           [          31:0]                 timeout_bound;
  elt_pt_down_t   [  NumPorts-1:0]                 pt_down;
  elt_pt_up_t     [  NumPorts-1:0]                 pt_up;
  logic           [  NumPorts-1:0]                 port_acquired;
  logic           [  NumPorts-1:0]                 port_locked;
  logic           [  NumPorts-1:0]                 port_timeout;
  logic           [  NumPorts-1:0][          31:0] port_phase_error;
  elt_port_time_t [  NumPorts-1:0]                 local_time;
  logic           [  NumPorts-1:0][EpochWidth-1:0] local_epoch;
  logic           [  NumPorts-1:0]                 local_locked;
  logic           [  NumPorts-1:0]                 time_valid;

  elt_port_time_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .phc_time        (phc_time),
      .phc_epoch       (phc_epoch),
      .rate_offset     (rate_offset),
      .rate_change     (rate_change),
      .step_cmd        (step_cmd),
      .step_cmd_valid  (step_cmd_valid),
      .step_pending    (step_pending),
      .step_echo       (step_echo),
      .port_enable     (port_enable),
      .timeout_bound   (timeout_bound),
      .pt_down         (pt_down),
      .pt_up           (pt_up),
      .port_acquired   (port_acquired),
      .port_locked     (port_locked),
      .port_timeout    (port_timeout),
      .port_phase_error(port_phase_error)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // The port group's stamp reset, which the alive bit runs on, and the
    // event writer's reset that the port half makes from it
    logic stamp_rst_n;
    logic event_rst_n;

    elt_sync_reset #(
        .SyncAssert(1'b1)
    ) u_event_reset (
        .clk      (port_clk[p]),
        .rst_n_in (port_rst_n[p] & rst_n),
        .rst_n_out(stamp_rst_n)
    );

    elt_port_time_port #(
        .Cfg(Cfg)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .port_clk    (port_clk[p]),
        .port_rst_n  (port_rst_n[p]),
        .stamp_rst_n (stamp_rst_n),
        .event_rst_n (event_rst_n),
        .pt_down     (pt_down[p]),
        .pt_up       (pt_up[p]),
        .locked_core (port_locked[p]),
        .local_time  (local_time[p]),
        .local_epoch (local_epoch[p]),
        .local_locked(local_locked[p]),
        .time_valid  (time_valid[p])
    );
  end

  // Results
  int passed;
  int failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // Core clock, no jitter
  initial begin
    clk = 1'b0;
    forever begin
      #(CorePeriod / 2.0);
      clk = ~clk;
    end
  end

  // Port oscillators: +100 ppm, -100 ppm, and two drifting between them over
  // 1.5 ms, far faster than a real crystal drifts
  real drift_period_us = 1500.0;

  function automatic real port_ppm(input int p, input real now_ns);
    real phase;
    phase = 2.0 * 3.14159265358979 * now_ns / (drift_period_us * 1000.0);
    case (p)
      0: return 100.0;
      1: return -100.0;
      2: return 100.0 * $sin(phase);
      default: return 100.0 * $cos(1.3 * phase);
    endcase
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_osc
    initial begin
      real period;
      port_clk[p] = 1'b0;
      #(0.37 * (p + 1));
      forever begin
        period = PortPeriod / (1.0 + port_ppm(p, $realtime) * 1.0e-6);
        #(period / 2.0);
        if (port_run[p]) port_clk[p] = 1'b1;
        #(period / 2.0);
        port_clk[p] = 1'b0;
      end
    end
  end

  // PHC model: the register value at each core edge, with the addend that
  // carries it to the next edge, and the last two steps for epoch offsets
  longint unsigned                phc_sec;
  longint unsigned                phc_nsf;
  longint                         addend;
  int unsigned                    epoch_model;
  realtime                        edge_time      [       2];
  longint unsigned                edge_sec       [       2];
  longint unsigned                edge_nsf       [       2];
  longint                         edge_addend    [       2];
  int unsigned                    edge_epoch     [       2];
  longint                         edge_last_delta[       2];
  bit                             edge_next_valid[       2];
  longint                         edge_next_delta[       2];

  bit                             step_scheduled;
  longint unsigned                step_t_sec;
  longint unsigned                step_t_nsf;
  longint                         step_delta_ns;
  longint                         last_delta_ns;
  bit              [NumPorts-1:0] step_waiting;
  int                             echo_count     [NumPorts];

  function automatic void time_add(inout longint unsigned sec, inout longint unsigned nsf,
                                   input longint delta_ns);
    longint s;
    longint n;
    s = delta_ns / 1_000_000_000;
    n = delta_ns % 1_000_000_000;
    if (n < 0) begin
      n += 1_000_000_000;
      s -= 1;
    end
    nsf += longint'(n) * FracPerNs;
    if (nsf >= NsfPerSec) begin
      nsf -= NsfPerSec;
      s += 1;
    end
    sec = longint'(sec) + s;
  endfunction

  function automatic bit time_ge(input longint unsigned a_sec, input longint unsigned a_nsf,
                                 input longint unsigned b_sec, input longint unsigned b_nsf);
    return (a_sec > b_sec) || (a_sec == b_sec && a_nsf >= b_nsf);
  endfunction

  always @(posedge clk) begin
    edge_time[1]       = edge_time[0];
    edge_sec[1]        = edge_sec[0];
    edge_nsf[1]        = edge_nsf[0];
    edge_addend[1]     = edge_addend[0];
    edge_epoch[1]      = edge_epoch[0];
    edge_last_delta[1] = edge_last_delta[0];
    edge_next_valid[1] = edge_next_valid[0];
    edge_next_delta[1] = edge_next_delta[0];

    phc_nsf += longint'(addend);
    if (phc_nsf >= NsfPerSec) begin
      phc_nsf -= NsfPerSec;
      phc_sec += 1;
    end
    if (step_scheduled && time_ge(phc_sec, phc_nsf, step_t_sec, step_t_nsf)) begin
      time_add(phc_sec, phc_nsf, step_delta_ns);
      epoch_model    = (epoch_model + 1) % 16;
      last_delta_ns  = step_delta_ns;
      step_scheduled = 1'b0;
    end

    edge_time[0]       = $realtime;
    edge_sec[0]        = phc_sec;
    edge_nsf[0]        = phc_nsf;
    edge_addend[0]     = addend;
    edge_epoch[0]      = epoch_model;
    edge_last_delta[0] = last_delta_ns;
    edge_next_valid[0] = step_scheduled;
    edge_next_delta[0] = step_delta_ns;

    phc_time.sec  <= SecWidth'(phc_sec);
    phc_time.ns   <= NsWidth'(phc_nsf >> 32);
    phc_time.frac <= FracWidth'(phc_nsf);
    phc_epoch     <= EpochWidth'(epoch_model);
    rate_offset   <= RateWidth'(addend - NominalAddend);
  end

  // Step completion: T passed and every port that had the step has echoed
  // or dropped out
  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (step_echo[p]) begin
        echo_count[p]++;
        step_waiting[p] = 1'b0;
      end
      if (!port_acquired[p]) step_waiting[p] = 1'b0;
    end
    if (step_pending && !step_scheduled && step_waiting == '0 && !step_cmd_valid) begin
      step_pending <= 1'b0;
    end
  end

  localparam longint AddSpan = 64'sd1024_000_000_000;

  task automatic request_step(input longint delta_ns);
    longint unsigned t_sec;
    longint unsigned t_nsf;
    longint unsigned r_sec;
    longint unsigned r_nsf;
    longint add;
    @(posedge clk);
    t_sec = phc_sec;
    t_nsf = phc_nsf;
    time_add(t_sec, t_nsf, longint'(StepLeadNs));
    t_nsf = (t_nsf >> 32) << 32;
    r_sec = t_sec;
    r_nsf = t_nsf;
    time_add(r_sec, r_nsf, delta_ns);
    add = ((delta_ns % AddSpan) + AddSpan) % AddSpan;
    step_cmd.apply_sec    <= LowSecWidth'(t_sec);
    step_cmd.apply_ns     <= NsWidth'(t_nsf >> 32);
    step_cmd.add_sec      <= LowSecWidth'(add / 1_000_000_000);
    step_cmd.add_ns       <= NsWidth'(add % 1_000_000_000);
    step_cmd.new_epoch    <= EpochWidth'(epoch_model + 1);
    step_cmd.new_high_sec <= HighSecWidth'(r_sec >> LowSecWidth);
    step_cmd_valid        <= 1'b1;
    step_pending          <= 1'b1;
    step_scheduled = 1'b1;
    step_t_sec     = t_sec;
    step_t_nsf     = t_nsf;
    step_delta_ns  = delta_ns;
    step_waiting   = port_acquired;
    @(posedge clk);
    step_cmd_valid <= 1'b0;
  endtask

  task automatic set_rate(input longint offset);
    @(posedge clk);
    addend = NominalAddend + offset;
    rate_change <= 1'b1;
    @(posedge clk);
    rate_change <= 1'b0;
  endtask

  // True error of a port: its local time against the PHC at the same instant,
  // in the port's own epoch
  real worst_locked[NumPorts];
  real worst_phase;
  real mean_sum[NumPorts];
  longint mean_count[NumPorts];
  int bad_epoch[NumPorts];
  bit measuring;

  function automatic real true_error(input realtime at, input elt_port_time_t t,
                                     input int unsigned t_epoch, output bit epoch_ok);
    int              h;
    longint unsigned ref_sec;
    longint unsigned ref_nsf;
    real             ref_ns;
    real             port_ns;
    h = (edge_time[0] <= at) ? 0 : 1;
    ref_sec = edge_sec[h];
    ref_nsf = edge_nsf[h];
    epoch_ok = 1'b1;
    if (t_epoch == edge_epoch[h]) begin
      epoch_ok = 1'b1;
    end else if (t_epoch == (edge_epoch[h] + 15) % 16) begin
      time_add(ref_sec, ref_nsf, -edge_last_delta[h]);
    end else if (edge_next_valid[h] && t_epoch == (edge_epoch[h] + 1) % 16) begin
      time_add(ref_sec, ref_nsf, edge_next_delta[h]);
    end else begin
      epoch_ok = 1'b0;
    end
    ref_ns = real'(ref_nsf) / real'(FracPerNs) +
        real'(edge_addend[h]) / real'(FracPerNs) * ((at - edge_time[h]) / CorePeriod);
    port_ns = real'(t.ns) + real'(t.frac) / 16777216.0;
    return (real'(longint'({t.high_sec, t.sec}) - longint'(ref_sec))) * 1.0e9 + port_ns - ref_ns;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_probe
    always @(posedge port_clk[p]) begin
      realtime at;
      real     err;
      bit      epoch_ok;
      at = $realtime;
      #0.001;
      if (measuring && local_locked[p] && port_locked[p] && rst_n) begin
        err = true_error(at, local_time[p], local_epoch[p], epoch_ok);
        if (!epoch_ok) begin
          bad_epoch[p]++;
        end else begin
          if ((err < 0 ? -err : err) > worst_locked[p]) worst_locked[p] = err < 0 ? -err : err;
          if ((err < 0 ? -err : err) > worst_phase) worst_phase = err < 0 ? -err : err;
          mean_sum[p] += err;
          mean_count[p]++;
        end
      end
    end
  end

  // Out of a port reset the local time runs on the nominal addend alone, so
  // every step of the first cycles is 2.56 ns rounded to the fraction. The
  // first trim cannot arrive before a marker has made the round trip, which
  // takes far longer.
  localparam longint unsigned NominalStep = longint'($rtoi(PortPeriod * real'(1 << 24) + 0.5));
  localparam int FreshCycles = 64;

  for (genvar p = 0; p < NumPorts; p++) begin : g_fresh
    int              fresh = 0;
    longint unsigned previous = 0;

    always @(posedge port_clk[p]) begin
      longint unsigned now_nsf;
      #0.001;
      now_nsf = (longint'(local_time[p].ns) << 24) + longint'(local_time[p].frac);
      if (local_time[p] === '0) begin
        fresh = FreshCycles;
      end else if (fresh > 0) begin
        if (now_nsf != previous + NominalStep || local_time[p].sec != '0) begin
          check(1'b0, $sformatf(
                "port %0d: step of %0d units %0d cycles after reset, not the nominal %0d",
                p,
                now_nsf - previous,
                FreshCycles - fresh + 1,
                NominalStep
                ));
          fresh = 0;
        end else begin
          fresh--;
          if (fresh == 0) check(1'b1, "nominal addend after a port reset");
        end
      end
      previous = now_nsf;
    end
  end

  // Helpers
  task automatic wait_core(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_us(input real us);
    #(us * 1000.0);
  endtask

  function automatic bit all_locked();
    return &port_locked;
  endfunction

  task automatic wait_locked(input logic [NumPorts-1:0] which, input real limit_us, output bit ok,
                             output real took_us);
    realtime start;
    start = $realtime;
    ok = 1'b0;
    while ($realtime - start < limit_us * 1000.0) begin
      @(posedge clk);
      if ((port_locked & which) == which) begin
        ok = 1'b1;
        break;
      end
    end
    took_us = ($realtime - start) / 1000.0;
  endtask

  // The state rows of a port are overwritten with random values, as a register
  // file may hold anything after a reset. A port whose state is read back
  // from them would start from a mirror seconds away and relock there.
  localparam int StateRows = 4;

  task automatic scramble_rows(input logic [NumPorts-1:0] which);
    for (int p = 0; p < NumPorts; p++) begin
      if (which[p]) begin
        for (int r = 0; r < StateRows; r++) begin
          u_core.u_state.memory[p*StateRows+r] = {$urandom, $urandom};
        end
      end
    end
  endtask

  task automatic clear_worst();
    worst_phase = 0.0;
    for (int p = 0; p < NumPorts; p++) begin
      worst_locked[p] = 0.0;
      mean_sum[p] = 0.0;
      mean_count[p] = 0;
    end
  endtask

  task automatic report_phase(input string label);
    string name;
    name = label;
    while (name.len() < 26) name = {name, " "};
    $display("%s worst %5.3f ns  ports %5.3f %5.3f %5.3f %5.3f  mean %6.3f %6.3f %6.3f %6.3f",
             name, worst_phase, worst_locked[0], worst_locked[1], worst_locked[2], worst_locked[3],
             mean_count[0] ? mean_sum[0] / mean_count[0] : 0.0,
             mean_count[1] ? mean_sum[1] / mean_count[1] : 0.0,
             mean_count[2] ? mean_sum[2] / mean_count[2] : 0.0,
             mean_count[3] ? mean_sum[3] / mean_count[3] : 0.0);
    check(worst_phase < Budget, $sformatf(
          "%s: worst error %0.3f ns within %0.1f ns", label, worst_phase, Budget));
  endtask

  // An acquired port is in the PHC's epoch whenever no step is pending. A port
  // reset clears its epoch at once but its acquired flag only once the core
  // half has seen the reset, so the reset is skipped.
  int epoch_mismatch[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_epoch_watch
    always @(posedge clk) begin
      if (rst_n && port_rst_n[p] && !pt_up[p].in_reset && port_acquired[p] && !step_pending &&
          local_epoch[p] != phc_epoch) begin
        if (epoch_mismatch[p] == 0) begin
          $display("port %0d acquired in epoch %0d with the PHC in epoch %0d at %0t", p,
                   local_epoch[p], phc_epoch, $realtime);
        end
        epoch_mismatch[p]++;
      end
    end
  end

  // Every cause of exclusion clears acquisition. A port disabled, in reset or
  // timed out is never acquired once the core half has had a cycle to see it.
  int held_acquired[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_exclusion_watch
    bit out_before = 1'b0;

    always @(posedge clk) begin
      bit out_now;
      out_now = !port_enable[p] || pt_up[p].in_reset;
      if (rst_n && ((out_before && out_now) || port_timeout[p]) && port_acquired[p]) begin
        if (held_acquired[p] == 0) begin
          $display("port %0d acquired while disabled, in reset or timed out at %0t", p,
                   $realtime);
        end
        held_acquired[p]++;
      end
      out_before = out_now;
    end
  end

  // A port locked at the core has valid time, once the lock has crossed into
  // the port clock
  int invalid_locked[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_valid_watch
    always @(posedge port_clk[p]) begin
      if (rst_n && port_rst_n[p] && local_locked[p] && !time_valid[p]) begin
        if (invalid_locked[p] == 0) begin
          $display("port %0d locked with its time not valid at %0t", p, $realtime);
        end
        invalid_locked[p]++;
      end
    end
  end

  // Marker arrivals at the core, for aiming a step just past one
  realtime marker_seen[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_marker_watch
    always @(posedge clk) begin
      if (pt_up[p].marker) marker_seen[p] = $realtime;
    end
  end

  // Every locked sample is inside the budget, whatever the phase
  real worst_overall;
  always @(posedge clk) begin
    if (worst_phase > worst_overall) worst_overall = worst_phase;
  end

  // Step against a port-only step in flight
  localparam real MarkerNs = PortPeriod * MarkerPeriod;
  localparam int TracePort = 2;

  int send_offsets[] = '{0, 3, 9, 20};
  real armed_offsets[] = '{
    -20.0, -4.0, 3.0, 8.0, 14.0, 20.0, 30.0, 45.0, 55.0, 65.0, 75.0, 90.0, 400.0
  };

  task automatic step_during_port_step(input bit armed, input real offset, input int index);
    string   label;
    realtime aim;
    bit      outstanding;
    bit      acquired;

    label = $sformatf("%s step %0.0f", armed ? "armed" : "sending", offset);
    port_rst_n = '0;
    wait_us(0.5);
    port_rst_n = '1;
    wait (u_core.send_active[TracePort] && !u_core.send_phc[TracePort]);
    if (armed) begin
      aim = marker_seen[TracePort] + 4.0 * MarkerNs - real'(StepLeadNs) + offset;
      if (aim > $realtime) #(aim - $realtime);
    end else begin
      wait_core(int'(offset));
    end

    outstanding = (u_core.send_active[TracePort] && !u_core.send_phc[TracePort]) ||
        (u_core.out_valid[TracePort] && !u_core.out_phc[TracePort]);
    check(outstanding && !port_acquired[TracePort], $sformatf(
          "%s: port-only step outstanding at the request", label));
    request_step((index % 2 == 0) ? 64'sd5_000_000_123 : -64'sd3_000_000_077);
    wait (!step_pending);

    acquired = 1'b0;
    fork
      begin
        wait_us(100.0);
      end
      begin
        wait (port_acquired == '1);
        acquired = 1'b1;
      end
    join_any
    disable fork;
    check(acquired, $sformatf("%s: ports acquire again", label));
    for (int p = 0; p < NumPorts; p++) begin
      check(local_epoch[p] == EpochWidth'(epoch_model), $sformatf(
            "%s: port %0d acquired in the new epoch", label, p));
      check(local_time[p].high_sec == HighSecWidth'(phc_sec >> LowSecWidth), $sformatf(
            "%s: port %0d high seconds follow the PHC", label, p));
    end
  endtask

  // Clock-alive detector figures of the specification: the lock is cleared
  // once the alive bit has not changed for 8 cycles, and the port is timed
  // out once it has not changed for the bound, which is held between 16 and
  // 255. A window of 64 cycles with under 13 changes, judged every 32 cycles,
  // also times the port out, so a stopped port is out within 56 cycles
  // whatever the bound.
  localparam int unsigned BoundFloor = 16;
  localparam int unsigned BoundCeiling = 255;
  localparam int unsigned LockGapCycles = 8;
  localparam int unsigned WindowCycles = 64;
  localparam int unsigned HalfWindowCycles = 32;
  localparam int unsigned WindowReachCycles = 56;
  localparam int StopPort = 1;

  longint unsigned core_cycle = 0;
  longint unsigned last_marker_cycle[NumPorts];
  longint unsigned last_alive_cycle[NumPorts];
  bit              alive_before[NumPorts];

  always @(posedge clk) begin
    core_cycle++;
    for (int p = 0; p < NumPorts; p++) begin
      if (pt_up[p].marker) last_marker_cycle[p] = core_cycle;
      if (pt_up[p].alive != alive_before[p]) last_alive_cycle[p] = core_cycle;
      alive_before[p] = pt_up[p].alive;
    end
  end

  // A port restart shows as the port in reset at the core while its reset
  // input stays high
  bit [NumPorts-1:0] saw_restart;

  for (genvar p = 0; p < NumPorts; p++) begin : g_restart_watch
    always @(posedge clk) begin
      if (rst_n && port_rst_n[p] && pt_up[p].in_reset) saw_restart[p] = 1'b1;
    end
  end

  // Local time cleared only while the event writer is stopped. A clear with
  // the writer running would reach the log as a watermark of cleared time.
  int unsigned clears_stopped[NumPorts];
  int unsigned clears_running[NumPorts];
  bit          clear_watch = 1'b0;

  // From the end of the first core reset, past the start state
  always @(posedge rst_n) begin
    if ($realtime > 0) clear_watch = 1'b1;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_clear_watch
    always @(local_time[p]) begin
      if (clear_watch && local_time[p] == '0) begin
        if (g_port[p].event_rst_n === 1'b0) begin
          clears_stopped[p]++;
        end else begin
          clears_running[p]++;
          $display("%0t: port %0d local time cleared while its event writer runs", $realtime, p);
        end
      end
    end
  end

  // The stop is aimed just after a window is judged, so that the window count
  // cannot time the port out before a bound of up to 27 cycles
  task automatic stop_at_bound(input int unsigned written);
    int unsigned     expected;
    bit              dropped;
    longint unsigned drop_cycle;
    longint unsigned elapsed;
    longint unsigned lock_cycle;
    bit              timeout_with_drop;
    bit              locked_ok;
    real             took_us;
    string           label;

    expected = (written < BoundFloor) ? BoundFloor : (written > BoundCeiling) ? BoundCeiling :
        written;
    label = $sformatf("bound %0d", written);
    timeout_bound = 32'(written);
    wait_us(2.0);
    wait (u_core.u_alive.window[4:0] == 5'd1);
    port_run[StopPort] = 1'b0;

    lock_cycle = 0;
    fork
      begin
        wait (!port_locked[StopPort]);
        lock_cycle = core_cycle;
      end
    join_none

    dropped = 1'b0;
    fork
      begin
        wait_core(4 * int'(WindowCycles));
      end
      begin
        wait (!port_acquired[StopPort]);
        dropped = 1'b1;
      end
    join_any
    disable fork;
    drop_cycle = core_cycle;
    elapsed = drop_cycle - last_alive_cycle[StopPort];
    timeout_with_drop = port_timeout[StopPort];
    $display("%s written, %0d in force: acquisition lost %0d cycles after the last alive change",
             label, expected, elapsed);
    if (expected + 4 < HalfWindowCycles) begin
      check(dropped && elapsed == expected, $sformatf(
            "%s: acquisition lost at the bound (after %0d cycles)", label, elapsed));
    end else begin
      check(dropped && elapsed <= WindowReachCycles, $sformatf(
            "%s: acquisition lost within %0d cycles (after %0d)", label, WindowReachCycles,
            elapsed));
    end
    check(timeout_with_drop, $sformatf("%s: timeout raised with the loss", label));
    check(lock_cycle - last_alive_cycle[StopPort] == LockGapCycles, $sformatf(
          "%s: lock lost %0d cycles after the last alive change", label,
          lock_cycle - last_alive_cycle[StopPort]));
    check(port_locked[0] && port_locked[2] && port_locked[3], $sformatf(
          "%s: other ports stay locked", label));

    port_run[StopPort] = 1'b1;
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok && !port_timeout[StopPort], $sformatf("%s: stopped port relocks", label));
    timeout_bound = 32'(TimeoutCycles);
    wait_us(20.0);
  endtask

  // A pause shorter than the bound clears the lock at once but keeps the port
  // acquired, and the loop pulls the lost time back in. The lock is cleared at
  // most 11 cycles after the pause starts, and the stamps taken before that
  // are marked unlocked by the merger, which releases them later, so they are
  // left out of the budget here.
  localparam int PauseLockCycles = 11;

  // No event control in the pause and burst tasks reads the port argument,
  // because a fork uses it too. Verilator then moves it into the fork's own
  // frame and builds the trigger before that frame exists, which stops the
  // run at time 0. The edge is taken on a static copy, and a wait on one bit
  // loops on a change of the whole vector.
  int pause_edge_port;

  task automatic pause_port(input int port, input real pause_ns);
    bit              timed_out_seen;
    bit              dropped;
    bit              locked_ok;
    real             took_us;
    bit              lost;
    longint unsigned pause_cycle;

    timed_out_seen = 1'b0;
    dropped = 1'b0;
    lost = 1'b0;
    measuring = 1'b0;
    pause_edge_port = port;
    @(negedge port_clk[pause_edge_port]);
    port_run[port] = 1'b0;
    pause_cycle = core_cycle;
    fork
      begin
        while (port_locked[port] !== 1'b0) @(port_locked);
        check(core_cycle - pause_cycle <= PauseLockCycles + 1, $sformatf(
              "pause of %0.0f ns: lock cleared %0d cycles after the last port edge", pause_ns,
              core_cycle - pause_cycle));
        measuring = 1'b1;
      end
      begin
        #(pause_ns);
        port_run[port] = 1'b1;
      end
    join
    fork
      begin
        wait_core(3 * int'(WindowCycles));
      end
      forever begin
        @(posedge clk);
        if (!port_locked[port]) lost = 1'b1;
        if (port_timeout[port]) timed_out_seen = 1'b1;
        if (!port_acquired[port]) dropped = 1'b1;
      end
    join_any
    disable fork;
    check(lost, $sformatf("pause of %0.0f ns: lock cleared at once", pause_ns));
    check(!timed_out_seen && !dropped, $sformatf(
          "pause of %0.0f ns: port stays acquired without a timeout", pause_ns));
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok, $sformatf("pause of %0.0f ns: port relocks", pause_ns));
    $display("pause of %0.0f ns: relocked %0.1f us later", pause_ns, took_us);
  endtask

  // Clock of a port running and pausing in turn for 5 us
  task automatic pause_clock(input int port, input real run_ns, input real stop_ns);
    realtime start;
    start = $realtime;
    while ($realtime - start < 5000.0) begin
      port_run[port] = 1'b1;
      #(run_ns);
      port_run[port] = 1'b0;
      #(stop_ns);
    end
    port_run[port] = 1'b1;
  endtask

  // A port whose stopped clock missed a reset has its time logic restarted
  task automatic expect_restart(input int port, input string what);
    bit      restarted;
    realtime limit;
    restarted = 1'b0;
    limit = $realtime + 20_000.0;
    while (!restarted && $realtime < limit) begin
      @(posedge clk);
      restarted = pt_down[port].restart;
    end
    check(restarted, what);
  endtask

  // Every port relocks, then runs 50 us before the phase report
  task automatic expect_relock(input string what, input string label, input string since,
                               input string phase);
    bit  ok;
    real took;
    wait_locked('1, 300.0, ok, took);
    check(ok, what);
    $display("%s: relocked %0.1f us after %s", label, took, since);
    wait_us(50.0);
    report_phase(phase);
  endtask

  // A clock that runs a few cycles and stops a few tens of nanoseconds, over
  // and over, is timed out by the window count although no gap reaches the
  // bound. It comes back through a fresh acquisition once it runs steadily.
  task automatic burst_port(input int port, input real run_ns, input real stop_ns);
    realtime start;
    realtime lock_lost_t;
    realtime timeout_t;
    bit      locked_ok;
    real     took_us;

    start = $realtime;
    lock_lost_t = 0.0;
    timeout_t = 0.0;
    fork
      pause_clock(port, run_ns, stop_ns);
      begin
        while (port_locked[port] !== 1'b0) @(port_locked);
        lock_lost_t = $realtime;
      end
      begin
        while (port_timeout[port] !== 1'b1) @(port_timeout);
        timeout_t = $realtime;
      end
    join
    $display("burst %0.1f ns on, %0.0f ns off: lock lost after %0.0f ns, timed out after %0.0f ns",
             run_ns, stop_ns, lock_lost_t - start, timeout_t - start);
    check(lock_lost_t - start < 100.0, $sformatf(
          "burst %0.0f/%0.0f: lock cleared within 100 ns", run_ns, stop_ns));
    check(timeout_t - start < 2.0 * WindowCycles * CorePeriod, $sformatf(
          "burst %0.0f/%0.0f: timed out within two windows", run_ns, stop_ns));
    check(port_timeout[port] && !port_acquired[port], $sformatf(
          "burst %0.0f/%0.0f: stays out while bursty", run_ns, stop_ns));
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok && !port_timeout[port], $sformatf(
          "burst %0.0f/%0.0f: port reacquires and relocks", run_ns, stop_ns));
    $display("burst: relocked %0.1f us after the clock ran steadily", took_us);
  endtask

  // A clock that runs most of the time but pauses briefly and often is timed
  // out on the time it has lost, once that reaches min(B, 56) + 2 core cycles,
  // although no gap reaches the bound and every window count is healthy. Its
  // lag behind the PHC while it is acquired stays within the bound plus 6
  // cycles (the phase of the flips and the synchronizer).
  localparam int unsigned LagMarginCycles = 2;
  localparam int unsigned LagSlackCycles = 4;

  task automatic pause_train(input int port, input real run_ns, input real stop_ns);
    realtime start;
    realtime timeout_t;
    real     worst_lag;
    bit      done;
    bit      locked_ok;
    real     took_us;
    real     limit_ns;
    int      limit_cycles;

    limit_cycles = ((TimeoutCycles > 56) ? 56 : TimeoutCycles) + LagMarginCycles;
    limit_ns = real'(limit_cycles + LagSlackCycles) * CorePeriod;
    start = $realtime;
    timeout_t = 0.0;
    worst_lag = 0.0;
    done = 1'b0;
    fork
      pause_clock(port, run_ns, stop_ns);
      begin
        while (!port_timeout[port] && $realtime - start < 10000.0) @(posedge clk);
        if (port_timeout[port]) timeout_t = $realtime;
        done = 1'b1;
      end
      begin
        while (!done) begin
          @(posedge clk);
          #0.001;
          if (port_acquired[port]) begin
            bit  epoch_ok;
            real err;
            err = true_error($realtime, local_time[port], local_epoch[port], epoch_ok);
            if (epoch_ok && -err > worst_lag) worst_lag = -err;
          end
        end
      end
    join
    $display("pauses %0.1f ns on, %0.0f ns off: timed out after %0.0f ns, worst lag %0.1f ns",
             run_ns, stop_ns, timeout_t - start, worst_lag);
    check(timeout_t != 0.0 && timeout_t - start < 1000.0, $sformatf(
          "pauses %0.0f/%0.0f: timed out within 1 us", run_ns, stop_ns));
    check(worst_lag < limit_ns, $sformatf(
          "pauses %0.0f/%0.0f: lag %0.1f ns while acquired, within %0.1f ns", run_ns, stop_ns,
          worst_lag, limit_ns));
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok && !port_timeout[port], $sformatf(
          "pauses %0.0f/%0.0f: port reacquires and relocks", run_ns, stop_ns));
  endtask

  // A clock stop while a step is outstanding at the port: the port is timed
  // out, its time logic restarted, and it reacquires in the PHC's epoch
  task automatic stop_during_step(input bit port_only, input int port);
    bit  locked_ok;
    real took_us;
    string label;

    label = port_only ? "stop during a port-only step" : "stop during a PHC step";
    saw_restart[port] = 1'b0;
    if (port_only) begin
      port_rst_n[port] = 1'b0;
      wait_us(0.5);
      port_rst_n[port] = 1'b1;
      wait (u_core.send_active[port] && !u_core.send_phc[port]);
      wait_core(4);
      port_run[port] = 1'b0;
    end else begin
      request_step(64'sd1_000_000_321);
      wait (u_core.out_valid[port] && !u_core.send_active[port]);
      port_run[port] = 1'b0;
      wait (!step_pending);
    end
    wait_us(4.0);
    check(port_timeout[port] && !port_acquired[port], $sformatf("%s: port timed out", label));
    check(saw_restart[port], $sformatf("%s: time logic restarted", label));
    port_run[port] = 1'b1;
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok && !port_timeout[port], $sformatf("%s: port relocks", label));
    check(local_epoch[port] == EpochWidth'(epoch_model) &&
          local_time[port].high_sec == HighSecWidth'(phc_sec >> LowSecWidth), $sformatf(
          "%s: port back in the PHC's epoch", label));
    $display("%s: relocked %0.1f us after the clock ran again", label, took_us);
  endtask

  // A port disabled after a PHC step has reached it still applies the step
  // at its own T, and a second step requested before its echo replaces the
  // add the core kept for it. The port taken is the one whose next marker
  // after T comes last, so that the second step is requested before its
  // echo, and its time must come back at the PHC's once it is enabled again.
  function automatic int last_echo_port(input realtime t, output real margin);
    real wait_ns[NumPorts];
    int  best;
    best = 0;
    for (int p = 0; p < NumPorts; p++) begin
      real phase;
      phase = (t - marker_seen[p]) - MarkerNs * $floor((t - marker_seen[p]) / MarkerNs);
      wait_ns[p] = MarkerNs - phase;
      if (wait_ns[p] > wait_ns[best]) best = p;
    end
    margin = MarkerNs;
    for (int p = 0; p < NumPorts; p++) begin
      if (p != best && wait_ns[best] - wait_ns[p] < margin) margin = wait_ns[best] - wait_ns[p];
    end
    return best;
  endfunction

  task automatic disable_after_step();
    int      port;
    real     margin;
    int      echo_first;
    bit      locked_ok;
    real     took_us;
    realtime at;
    real     err;
    bit      epoch_ok;

    port = last_echo_port($realtime + real'(StepLeadNs), margin);
    while (margin < 150.0) begin
      #37.0;
      port = last_echo_port($realtime + real'(StepLeadNs), margin);
    end
    saw_restart[port] = 1'b0;
    echo_first = echo_count[port];
    request_step(64'sd1_000_000_000);
    wait_us(0.5);
    check(u_core.out_valid[port] && !u_core.send_active[port], $sformatf(
          "disable after a step: port %0d has the step before the disable", port));
    port_enable[port] = 1'b0;
    wait (!step_pending);
    check(echo_count[port] == echo_first && local_epoch[port] == EpochWidth'(epoch_model),
          $sformatf("disable after a step: port %0d applied it, echo still to come", port));
    request_step(64'sd300);
    wait (!step_pending);
    wait_us(10.0);
    check(saw_restart[port], $sformatf("disable after a step: port %0d restarted", port));
    port_enable[port] = 1'b1;
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok, $sformatf("disable after a step: port %0d relocks", port));
    @(posedge port_clk[port]);
    at = $realtime;
    #0.001;
    err = true_error(at, local_time[port], local_epoch[port], epoch_ok);
    check(epoch_ok && err < Budget && err > -Budget, $sformatf(
          "disable after a step: port %0d time %0.3f ns from the PHC", port, err));
    $display("disable after a step: port %0d relocked %0.1f us after the enable", port, took_us);
  endtask

  // A port ahead of the PHC can apply a step and send its marker before the
  // PHC reaches T. That marker is stored with the step but compared without
  // it, so the sequencer's second pass takes the step back out. We move the
  // PHC back 40 ns, which leaves the ports acquired and ahead, and aim T
  // between the port's T and the capture of its next marker.
  int second_out_count;

  // The state is matched by name, because Verilator fails on a reference to
  // an enum item through the hierarchy in some builds of this bench
  always @(posedge clk) begin
    if (u_core.u_error.second_pass && u_core.u_error.applied &&
        u_core.u_error.state.name() == "SeqStep") begin
      second_out_count++;
    end
  end

  task automatic step_ahead_of_phc(input int port);
    realtime arrival;
    realtime aim;
    int      out_before;
    int      echo_first;
    bit      locked_ok;
    real     took_us;

    measuring = 1'b0;
    @(posedge clk);
    time_add(phc_sec, phc_nsf, -64'sd40);
    wait_us(2.0);
    check(port_acquired == '1, "PHC moved back: ports stay acquired");

    arrival = marker_seen[port] + MarkerNs;
    while (arrival - real'(StepLeadNs) - 15.0 < $realtime + 10.0) arrival += MarkerNs;
    aim = arrival - real'(StepLeadNs) + 15.0 - CorePeriod;
    #(aim - $realtime);
    out_before = second_out_count;
    echo_first = echo_count[port];
    request_step(64'sd5_000);
    wait (!step_pending);
    check(echo_count[port] == echo_first + 1, $sformatf(
          "step ahead of the PHC: port %0d echoed", port));
    check(second_out_count > out_before, $sformatf(
          "step ahead of the PHC: port %0d step taken back out for the comparison", port));
    check(port_acquired == '1, $sformatf("step ahead of the PHC: ports stay acquired (%b)",
                                         port_acquired));
    wait_locked('1, 300.0, locked_ok, took_us);
    check(locked_ok, "step ahead of the PHC: ports relock");
    $display("step ahead of the PHC: relocked %0.1f us later", took_us);
    measuring = 1'b1;
  endtask

  // Lock flag at the port across a clock stop. The stamp units take the flag
  // at every port edge, so from the first edge after the clock runs again
  // none may see it set before the core has locked the port again.
  bit lock_watch = 1'b0;
  bit lock_back;
  int lock_edges;
  int lock_stale;

  always @(posedge port_clk[StopPort]) begin
    if (lock_watch) begin
      lock_edges++;
      if (local_locked[StopPort] && !lock_back) begin
        if (lock_stale == 0) begin
          $display("%0t: port %0d edge %0d after the restart sees the lock set", $realtime,
                   StopPort, lock_edges);
        end
        lock_stale++;
      end
    end
  end

  always @(posedge clk) begin
    if (lock_watch && port_locked[StopPort]) lock_back = 1'b1;
  end

  task automatic lock_after_stop(input real stop_ns);
    bit  locked_ok;
    real took_us;

    lock_back  = 1'b0;
    lock_edges = 0;
    lock_stale = 0;
    @(negedge port_clk[StopPort]);
    port_run[StopPort] = 1'b0;
    #(stop_ns);
    check(!port_locked[StopPort], $sformatf(
          "stop of %0.0f ns: lock lost at the core before the restart", stop_ns));
    check(!local_locked[StopPort], $sformatf(
          "stop of %0.0f ns: lock flag cleared at the stopped port", stop_ns));
    lock_watch = 1'b1;
    port_run[StopPort] = 1'b1;
    wait_locked('1, 300.0, locked_ok, took_us);
    repeat (4) @(posedge port_clk[StopPort]);
    lock_watch = 1'b0;
    check(lock_stale == 0, $sformatf(
          "stop of %0.0f ns: %0d edges after the restart see the lock before it is regained",
          stop_ns, lock_stale));
    check(locked_ok && local_locked[StopPort], $sformatf(
          "stop of %0.0f ns: port relocks and sees its lock", stop_ns));
    $display("stop of %0.0f ns: relocked %0.1f us after the restart, %0d port edges", stop_ns,
             took_us, lock_edges);
  endtask

  // Detector cases, run alone under +test=alive
  task automatic alive_cases();
    clear_worst();
    stop_at_bound(8);
    stop_at_bound(24);
    stop_at_bound(60);
    stop_at_bound(300);
    stop_at_bound(2000);
    report_phase("clock stop at the bound");

    clear_worst();
    pause_port(0, 25.0);
    wait_us(50.0);
    report_phase("short clock pause");

    clear_worst();
    burst_port(2, 20.48, 30.0);
    wait_us(50.0);
    report_phase("bursty clock");

    clear_worst();
    pause_train(1, 70.0 * PortPeriod, 25.0);
    wait_us(50.0);
    report_phase("short repeated pauses");

    clear_worst();
    stop_during_step(1'b0, 3);
    wait_us(50.0);
    stop_during_step(1'b1, 3);
    wait_us(50.0);
    report_phase("clock stop during a step");
  endtask

  // Stimulus
  bit              ok;
  real             took;
  int              echo_before  [NumPorts];
  longint          steps        [       $];
  bit              saw_timeout;
  bit              saw_in_reset;
  bit              saw_drop;
  longint unsigned wrap_target;
  bit              lost_lock;
  string           test_name;

  initial begin
    passed        = 0;
    failed        = 0;
    measuring     = 1'b0;
    worst_overall = 0.0;

    // Resets fall after time zero so that every asynchronous reset sees an edge
    rst_n         = 1'b1;
    port_rst_n    = '1;
    #0.1;
    rst_n          = 1'b0;
    port_rst_n     = '0;
    port_run       = '1;
    port_enable    = '1;
    timeout_bound  = 32'(TimeoutCycles);
    step_cmd       = '0;
    step_cmd_valid = 1'b0;
    step_pending   = 1'b0;
    rate_change    = 1'b0;
    step_scheduled = 1'b0;
    step_waiting   = '0;
    last_delta_ns  = 0;
    epoch_model    = 3;
    step_delta_ns  = 0;
    addend         = NominalAddend;

    // PHC starts 1.2 ms short of a 1,024 s wrap of the low seconds
    phc_sec        = 64'd1_700_000_000 - (64'd1_700_000_000 % 1024) + 1023;
    phc_nsf        = 64'd998_800_000 * FracPerNs + 64'd12345;
    for (int h = 0; h < 2; h++) begin
      edge_time[h]       = 0.0;
      edge_sec[h]        = phc_sec;
      edge_nsf[h]        = phc_nsf;
      edge_addend[h]     = addend;
      edge_epoch[h]      = epoch_model;
      edge_last_delta[h] = 0;
      edge_next_valid[h] = 1'b0;
      edge_next_delta[h] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      echo_count[p] = 0;
      bad_epoch[p]  = 0;
      epoch_mismatch[p] = 0;
      held_acquired[p] = 0;
      invalid_locked[p] = 0;
    end
    second_out_count = 0;
    clear_worst();

    wait_core(10);
    rst_n = 1'b1;
    wait_core(5);
    port_rst_n = '1;

    // Acquisition from reset
    wait_locked('1, 300.0, ok, took);
    check(ok, "all ports lock from reset");
    check(port_acquired == '1 && port_timeout == '0, "acquired and no timeout after lock");
    $display("acquisition from reset: locked after %0.1f us", took);
    for (int p = 0; p < NumPorts; p++) begin
      check(local_epoch[p] == EpochWidth'(epoch_model), $sformatf("port %0d in the PHC epoch", p));
    end

    // Detector cases alone
    if ($value$plusargs("test=%s", test_name) && test_name == "alive") begin
      measuring = 1'b1;
      alive_cases();
      finish_test();
    end

    // Lock flag across clock stops alone
    if (test_name == "lock_stop") begin
      measuring = 1'b1;
      clear_worst();
      lock_after_stop(2200.0);
      wait_us(20.0);
      lock_after_stop(40.0);
      wait_us(20.0);
      report_phase("lock across clock stops");
      finish_test();
    end

    // Trim at its limit
    if (test_name == "windup") begin
      trim_limit_cases();
      finish_test();
    end

    // Tracking, across the 1,024 s wrap of the low seconds
    clear_worst();
    measuring = 1'b1;
    wait_us(1500.0);
    report_phase("tracking");
    check(all_locked(), "still locked after tracking");
    for (int p = 0; p < NumPorts; p++) begin
      check(local_time[p].high_sec == HighSecWidth'(phc_sec >> LowSecWidth), $sformatf(
            "port %0d high seconds follow the PHC past the wrap", p));
    end

    // Servo-sized frequency steps
    clear_worst();
    set_rate(longint'(0.00002 * NominalAddend));
    wait_us(150.0);
    set_rate(-longint'(0.00003 * NominalAddend));
    wait_us(150.0);
    set_rate(longint'(0.00001 * NominalAddend));
    wait_us(150.0);
    report_phase("servo frequency steps");
    check(all_locked(), "still locked after frequency steps");

    // Slew at its ceiling
    clear_worst();
    set_rate(longint'(0.00001 * NominalAddend) + longint'(0.0005 * NominalAddend));
    wait_us(300.0);
    set_rate(longint'(0.00001 * NominalAddend));
    wait_us(300.0);
    set_rate(-longint'(0.0005 * NominalAddend));
    wait_us(300.0);
    set_rate(0);
    wait_us(200.0);
    report_phase("slew at 500 ppm");
    check(all_locked(), "still locked after slews");

    // PHC steps against every marker phase
    clear_worst();
    steps = {
      64'sd1_000,
      -64'sd1_000,
      64'sd3_000_000_017,
      -64'sd1_500_000_003,
      64'sd77,
      -64'sd999_999_999,
      64'sd250_000_000_000,
      -64'sd250_000_000_123,
      64'sd12_345,
      -64'sd2_000_000_000,
      64'sd1,
      -64'sd40_000
    };
    foreach (steps[i]) begin
      for (int p = 0; p < NumPorts; p++) echo_before[p] = echo_count[p];
      // Offset each request by a twelfth of a marker period
      wait_us(20.0 + 0.05461 * i);
      request_step(steps[i]);
      wait (!step_pending);
      wait_us(3.0);
      for (int p = 0; p < NumPorts; p++) begin
        check(echo_count[p] == echo_before[p] + 1, $sformatf("step %0d: port %0d echoed once", i, p
              ));
        check(local_epoch[p] == EpochWidth'(epoch_model), $sformatf(
              "step %0d: port %0d in the new epoch", i, p));
      end
    end
    wait_us(20.0);
    report_phase("PHC steps");
    check(all_locked(), "still locked after steps");
    for (int p = 0; p < NumPorts; p++) begin
      check(bad_epoch[p] == 0, $sformatf("port %0d never left the PHC's epochs", p));
    end

    // Port clock stop and restart
    clear_worst();
    port_run[1] = 1'b0;
    wait_us(50.0);
    saw_timeout = port_timeout[1];
    check(saw_timeout && !port_acquired[1] && !port_locked[1], "stopped port timed out");
    check(port_locked[0] && port_locked[2] && port_locked[3], "other ports stay locked");
    port_run[1] = 1'b1;
    wait_locked('1, 300.0, ok, took);
    check(ok && !port_timeout[1], "stopped port relocks");
    $display("clock stop: relocked %0.1f us after restart", took);
    wait_us(50.0);
    report_phase("clock stop and restart");

    // Clock-alive detector
    alive_cases();

    // Port reset alone
    clear_worst();
    saw_in_reset  = 1'b0;
    port_rst_n[2] = 1'b0;
    wait_us(1.0);
    scramble_rows(4'b0100);
    saw_in_reset  = pt_up[2].in_reset;
    check(!time_valid[2], "time not valid in a port reset");
    port_rst_n[2] = 1'b1;
    wait_core(3);
    check(saw_in_reset && !port_acquired[2], "port in reset seen by the core half");
    check(!time_valid[2], "time not valid after a port reset");
    wait (u_core.out_valid[2] && !u_core.out_phc[2]);
    check(!time_valid[2], "time not valid until the port-only step lands");
    wait (time_valid[2]);
    begin
      realtime at;
      real     err;
      bit      epoch_ok;
      @(posedge port_clk[2]);
      at = $realtime;
      #0.001;
      err = true_error(at, local_time[2], local_epoch[2], epoch_ok);
      check(epoch_ok && err < 100.0 && err > -100.0, $sformatf(
            "time valid with the port-only step landed (error %0.1f ns)", err));
    end
    check(port_locked[0] && port_locked[1] && port_locked[3], "other ports stay locked");
    expect_relock("reset port relocks", "port reset", "release", "port reset alone");

    // Port reset while its clock is stopped. The counter and the writer miss
    // it, so no first marker comes, and the core half, whose state the reset
    // cleared, restarts the port's time logic before it acquires again.
    // The reset synchronizer's release check samples its input only at clock
    // edges, so it takes a pulse that falls and rises between two edges for
    // an output that failed to follow, and is held off for this case.
    clear_worst();
    $assertkill(0, g_port[1].u_port.u_local_reset);
    port_run[1] = 1'b0;
    wait_us(0.2);
    port_rst_n[1] = 1'b0;
    wait_us(0.2);
    port_rst_n[1] = 1'b1;
    scramble_rows(4'b0010);
    wait_us(0.2);
    port_run[1] = 1'b1;
    wait_us(0.1);
    $asserton(0, g_port[1].u_port.u_local_reset);
    expect_restart(1, "port reset in a clock stop restarts the port's time logic");
    expect_relock("port reset in a clock stop relocks", "port reset in a clock stop",
                  "the clock ran again", "port reset in a clock stop");

    // Port disabled, a PHC step while it is out, then enabled again. The
    // disabled port is not given the step and is not waited for, and it comes
    // back through a port-only step into the PHC's new epoch.
    clear_worst();
    port_enable[3] = 1'b0;
    wait_core(2);
    check(!port_acquired[3] && !port_locked[3], "disabled port loses acquisition and lock");
    check(port_locked[0] && port_locked[1] && port_locked[2], "other ports stay locked");
    for (int p = 0; p < NumPorts; p++) echo_before[p] = echo_count[p];
    request_step(64'sd2_000_000_500);
    wait (!step_pending);
    wait_us(3.0);
    check(echo_count[3] == echo_before[3], "disabled port is not waited for");
    check(echo_count[0] == echo_before[0] + 1, "enabled port echoed");
    wait_us(20.0);
    check(!port_acquired[3] && !port_locked[3], "disabled port stays out");
    check(local_epoch[3] != EpochWidth'(epoch_model), "disabled port keeps its old epoch");
    port_enable[3] = 1'b1;
    wait_locked('1, 300.0, ok, took);
    check(ok, "enabled port relocks");
    check(local_epoch[3] == EpochWidth'(epoch_model) &&
          local_time[3].high_sec == HighSecWidth'(phc_sec >> LowSecWidth),
          "enabled port acquires in the PHC's new epoch");
    $display("port enable: relocked %0.1f us after the enable", took);
    wait_us(50.0);
    report_phase("port disable and enable");

    // Step reaching a port ahead of the PHC
    clear_worst();
    step_ahead_of_phc(2);
    wait_us(50.0);
    report_phase("step ahead of the PHC");

    // Disabled after a step has reached the port
    clear_worst();
    disable_after_step();
    wait_us(50.0);
    report_phase("disable after a step");

    // Disabled and enabled again within one marker period
    port_enable[2] = 1'b0;
    wait_core(20);
    check(!port_acquired[2], "briefly disabled port loses acquisition");
    port_enable[2] = 1'b1;
    wait_locked('1, 300.0, ok, took);
    check(ok, "briefly disabled port relocks");
    wait_us(20.0);

    // A step while one port is still acquiring
    clear_worst();
    port_rst_n[3] = 1'b0;
    wait_us(0.5);
    port_rst_n[3] = 1'b1;
    wait (u_core.plan_busy || u_core.send_active[3]);
    for (int p = 0; p < NumPorts; p++) echo_before[p] = echo_count[p];
    request_step(-64'sd7_000_000_321);
    check(!port_acquired[3], "acquiring port is not given the step");
    wait (!step_pending);
    wait_us(3.0);
    check(echo_count[3] == echo_before[3], "acquiring port is not waited for");
    check(echo_count[0] == echo_before[0] + 1, "acquired port echoed");
    wait_locked('1, 300.0, ok, took);
    check(ok && local_epoch[3] == EpochWidth'(epoch_model),
          "acquiring port restarts in the new epoch");
    wait_us(50.0);
    report_phase("step during acquisition");

    // Ports reacquiring across a 1,024 s wrap of the low seconds: step the PHC
    // to 20 us before a wrap, then release port resets at staggered times
    // so that planned steps straddle it
    clear_worst();
    begin
      longint unsigned target_nsf;
      wrap_target = ((phc_sec >> LowSecWidth) + 1) << LowSecWidth;
      if (wrap_target - phc_sec > 500) wrap_target -= 1024;
      request_step(
          (longint'(wrap_target) - longint'(phc_sec) - 1) * 1_000_000_000 +
                   (1_000_000_000 - 20_000) - longint'(phc_nsf / FracPerNs) -
                   longint'(StepLeadNs));
      wait (!step_pending);
      for (int p = 1; p < NumPorts; p++) begin
        target_nsf = (64'd1_000_000_000 - 64'd3_400 + 64'(p - 1) * 64'd800) * FracPerNs;
        while (phc_nsf < target_nsf) @(posedge clk);
        port_rst_n[p] = 1'b0;
        wait_us(0.3);
        port_rst_n[p] = 1'b1;
      end
    end
    wait_locked('1, 300.0, ok, took);
    check(phc_sec >= wrap_target, "PHC passed the wrap");
    check(ok, "ports relock after acquiring across the wrap");
    for (int p = 0; p < NumPorts; p++) begin
      check(local_time[p].high_sec == HighSecWidth'(phc_sec >> LowSecWidth), $sformatf(
            "port %0d high seconds right after acquiring across the wrap", p));
      check(local_epoch[p] == EpochWidth'(epoch_model), $sformatf(
            "port %0d in the PHC epoch after the wrap", p));
    end
    wait_us(50.0);
    report_phase("acquisition at a wrap");

    // Port reset while a port-only step is being planned for that port. The
    // reset is timed to reach the core in the plan's commit cycle, so the plan
    // must be dropped and the planner freed for the port to acquire again.
    clear_worst();
    port_rst_n[3] = 1'b0;
    wait_us(0.5);
    port_rst_n[3] = 1'b1;
    begin
      int waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(u_core.plan_start && u_core.err_port == 2'd3) && waited < 100_000);
      check(waited < 100_000, "port 3 plans a port-only step after its reset");
    end
    @(posedge clk);
    #0.1;
    port_rst_n[3] = 1'b0;
    wait_us(0.01);
    port_rst_n[3] = 1'b1;
    wait_core(8);
    check(!u_core.plan_busy, "planner freed by a reset of the plan's port");
    wait_locked('1, 300.0, ok, took);
    check(ok, "port reset during its planning relocks");
    wait_us(20.0);
    report_phase("port reset during planning");

    // Core reset alone: every port half returns to its reset state and the
    // unit acquires again from scratch
    clear_worst();
    rst_n = 1'b0;
    wait_us(1.0);
    scramble_rows('1);
    check(port_acquired == '0 && local_locked == '0, "core reset clears both halves");
    check(time_valid == '0, "time not valid in a core reset");
    for (int p = 0; p < NumPorts; p++) begin
      check(local_time[p] == '0 && local_epoch[p] == '0, $sformatf(
            "port %0d time held at zero in core reset", p));
    end
    @(posedge clk);
    rst_n = 1'b1;
    expect_relock("all ports relock after a core reset", "core reset", "release",
                  "core reset alone");

    // Core reset while port 0's clock is stopped throughout. Port 0 misses
    // it as in the port case above and is restarted, the others reset.
    clear_worst();
    $assertkill(0, g_port[0].u_port.u_local_reset);
    port_run[0] = 1'b0;
    wait_us(0.2);
    rst_n = 1'b0;
    wait_us(0.5);
    scramble_rows('1);
    @(posedge clk);
    rst_n = 1'b1;
    wait_us(0.2);
    port_run[0] = 1'b1;
    wait_us(0.1);
    $asserton(0, g_port[0].u_port.u_local_reset);
    expect_restart(0, "core reset in a clock stop restarts the port's time logic");
    expect_relock("all ports relock after a core reset in a clock stop",
                  "core reset in a clock stop", "the clock ran again",
                  "core reset in a clock stop");

    // Steps scheduled while port 2 has a port-only step going down or armed.
    // Every port is reset first, so that no port holds the step pending and
    // it completes right after T, as after a core reset. An armed case aims T
    // a few nanoseconds past the marker that follows the port's own step, so
    // that the marker is captured before T and judged after it.
    foreach (send_offsets[i]) step_during_port_step(1'b0, send_offsets[i], i);
    foreach (armed_offsets[i]) step_during_port_step(1'b1, armed_offsets[i], i);
    for (int p = 0; p < NumPorts; p++) begin
      check(epoch_mismatch[p] == 0, $sformatf(
            "port %0d never acquired outside the PHC's epoch", p));
      check(held_acquired[p] == 0, $sformatf(
            "port %0d never acquired while disabled, in reset or timed out", p));
    end

    finish_test();
  end

  // The PHC at 1,410 ppm, where port 1 (-100 ppm) needs a trim 16 ppm inside
  // its limit. Each jump up here comes without the PHC's lead, so port 1
  // falls behind and catches up with its trim at the limit. The jump down
  // that follows must not find an integral that wound up meanwhile.
  task automatic trim_limit_cases();
    longint high_rate;
    longint low_rate;
    high_rate = longint'(0.00141 * NominalAddend);
    low_rate  = longint'(0.00091 * NominalAddend);
    set_rate(low_rate);
    wait_us(300.0);
    clear_worst();
    measuring = 1'b1;
    for (int i = 0; i < 4; i++) begin
      set_rate(high_rate);
      wait_us(60.0);
      set_rate(low_rate);
      wait_us(30.0);
    end
    wait_us(100.0);
    report_phase("trim at its limit");
    check(all_locked(), "still locked with the trim at its limit");
  endtask

  task automatic finish_test();
    measuring = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      check(epoch_mismatch[p] == 0, $sformatf(
            "port %0d never acquired outside the PHC's epoch", p));
      check(held_acquired[p] == 0, $sformatf(
            "port %0d never acquired while disabled, in reset or timed out", p));
      check(invalid_locked[p] == 0, $sformatf("port %0d never locked with its time not valid",
                                              p));
      check(clears_running[p] == 0, $sformatf(
            "port %0d local time cleared %0d times with the event writer running, %0d stopped", p,
            clears_running[p], clears_stopped[p]));
    end
    $display("worst tracking error while locked: %0.3f ns (budget %0.1f ns)", worst_overall,
             Budget);
    $display("%0d cycles of a budget of %0d", clock_cycles, CycleBudget);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "port time test failed");
    $finish;
  endtask

  // Watchdog
  initial begin
    #20ms;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

  // Cycle watchdog
  localparam longint unsigned CycleBudget = 6_000_000;
  longint unsigned clock_cycles = 0;

  always @(posedge clk) begin
    clock_cycles++;
    if (clock_cycles > CycleBudget) begin
      $fatal(1, "tb_port_time: still running after %0d cycles", CycleBudget);
    end
  end

endmodule
