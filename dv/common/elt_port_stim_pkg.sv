// Checks, local time, latency and step stimulus shared by the port unit tests
package elt_port_stim_pkg;
  import elt_pkg::*;

  localparam longint FracPerNs = 64'd1 << 24;
  localparam longint NsPerSecond = 64'd1_000_000_000;
  localparam longint PortStep = 64'd42_949_673;  // 2.56 ns in 2^-24 ns

  // Check counts of the bench
  int passes;
  int fails;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("%s", what);
    end
  endfunction

  // Totals, and the end of the run
  task automatic finish_run(input string failure);
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "%s", failure);
    $finish;
  endtask

  // Local time from the model's seconds, nanoseconds and fraction
  function automatic elt_port_time_t port_time(input longint sec, input longint ns,
                                               input longint frac);
    elt_port_time_t now;
    now.high_sec = sec[SecWidth-1:LowSecWidth];
    now.sec      = sec[LowSecWidth-1:0];
    now.ns       = ns[NsWidth-1:0];
    now.frac     = frac[PortFracWidth-1:0];
    return now;
  endfunction

  // Local time one port cycle on, at the nominal rate
  function automatic void advance(input longint sec, input longint ns, input longint frac,
                                  output longint next_sec, output longint next_ns,
                                  output longint next_frac);
    next_frac = frac + (PortStep % FracPerNs);
    next_ns   = ns + PortStep / FracPerNs + next_frac / FracPerNs;
    next_frac = next_frac % FracPerNs;
    next_sec  = sec;
    if (next_ns >= NsPerSecond) begin
      next_ns  = next_ns - NsPerSecond;
      next_sec = next_sec + 1;
    end
  endfunction

  // Cycle within a segment, and the segment
  function automatic void next_cycle(inout int segment, inout int segment_cycle,
                                     input int cycles);
    segment_cycle++;
    if (segment_cycle == cycles) begin
      segment++;
      segment_cycle = 0;
    end
  endfunction

  // Latency of a segment: zero, the largest, or random
  function automatic int segment_latency(int segment);
    case (segment % 4)
      0: return 0;
      1: return (1 << LatencyWidth) - 1;
      default: return int'($urandom_range(0, (1 << LatencyWidth) - 1));
    endcase
  endfunction

  // Seconds at a segment start: random, often at the end of a 1,024 s span,
  // and in some segments with the low 26 bits of the high seconds all ones,
  // so that the next second carries across the stamp's grouped increment
  function automatic longint segment_seconds(int segment);
    longint sec;
    sec = {$urandom, $urandom};
    sec = sec & ((64'd1 << SecWidth) - 1);
    if (segment % 3 == 0) sec = sec | 64'h3ff;
    if (segment % 6 == 3) sec = sec | 64'hF_FFFF_FFFF;
    return sec;
  endfunction

  // Step under traffic: up to 1,000 s either way, to a random nanosecond
  function automatic void step(inout longint sec, output longint ns);
    longint jump;
    jump = longint'($urandom_range(0, 2000)) - 64'd1000;
    sec  = (sec + jump < 0) ? sec - jump : sec + jump;
    ns   = 64'($urandom_range(0, NsPerSecond - 1));
  endfunction
endpackage
