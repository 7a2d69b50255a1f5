// Latency samples of the TX stamp unit against a model of the latency rule
module tb_tx_latency;
  timeunit 1ps; timeprecision 1ps;
  import elt_pkg::*;
  import elt_hist_pkg::*;
  import elt_port_stim_pkg::*;

  localparam longint SubPerNs = 16;
  localparam longint SubPerSecond = NsPerSecond * SubPerNs;
  localparam longint Clamp = (64'd1 << HistLatencyWidth) - 1;
  localparam int Cycles = 40000;

  bit                                clk;
  logic                              rst_n;
  logic                              stream_rst_n;
  logic                              event_rst_n;
  elt_port_cfg_t                     port_cfg;
  elt_port_time_t                    local_time;
  logic           [  EpochWidth-1:0] local_epoch;
  logic                              local_locked;
  elt_axis_tx_t                      tx_mac;
  logic                              tx_mac_ready;
  elt_tx_event_t  [             1:0] tx_event;
  elt_capture_t                      tx_frontier;
  logic                              sof_stamping;
  logic           [HighSecWidth-1:0] egress_high_sec;
  elt_hist_sample_t                  hist_sample;

  always #1280 clk = ~clk;

  // Resets as the port wires them
  elt_tb_port_resets #(
    .StreamStages(3)
  ) u_resets (
    .clk         (clk),
    .port_rst_n  (rst_n),
    .core_rst_n  (1'b1),
    .stream_rst_n(stream_rst_n),
    .event_rst_n (event_rst_n),
    .track_rst_n ()
  );

  elt_axis_tx_t tx_open;

  always_comb begin
    tx_open        = tx_mac;
    tx_open.tvalid = tx_mac.tvalid && stream_rst_n;
  end

  elt_tx_stamp #(
    .Cfg(ExtendedCfg)
  ) u_dut (
    .port_clk       (clk),
    .port_rst_n     (event_rst_n),
    .stream_rst_n   (stream_rst_n),
    .port_cfg       (port_cfg),
    .local_time     (local_time),
    .local_epoch    (local_epoch),
    .local_locked   (local_locked),
    .tx_mac         (tx_open),
    .tx_mac_ready   (tx_mac_ready),
    .decision       ('0),
    .tx_event       (tx_event),
    .tx_frontier    (tx_frontier),
    .sof_stamping   (sof_stamping),
    .egress_high_sec(egress_high_sec),
    .hist_sample    (hist_sample)
  );

  int unsigned seen[8];
  int unsigned clamped;
  int unsigned second_ahead;
  int unsigned second_behind;
  int unsigned near_clamp;

  // SOF stamp: local time plus egress, truncated to 1/16 ns, in 1/16 ns
  // within its second, and its low seconds
  function automatic void sof_stamp(input elt_port_time_t at, input int unsigned egress,
                                    output longint sub, output int unsigned sec);
    longint total;
    total = longint'(at.ns) * (64'd1 << 24) + longint'(at.frac) + longint'(egress) * (64'd1 << 16);
    sec = at.sec;
    if (total >= NsPerSecond * (64'd1 << 24)) begin
      total -= NsPerSecond * (64'd1 << 24);
      sec = (sec + 1) % 1024;
    end
    sub = total >> 20;
  endfunction

  // Expected sample of the SOF in this cycle
  typedef struct {
    bit          valid;
    int unsigned code;
    longint      value;
  } expect_t;

  expect_t pipe[2];
  bit      model_in_frame;

  function automatic expect_t expected_sample(elt_trigger_t trigger);
    expect_t e;
    longint  sub;
    int unsigned sec;
    int      delta;
    longint  latency;
    sof_stamp(local_time, port_cfg.egress, sub, sec);
    delta = int'((sec - trigger.sec) % 4);
    if (delta == 3) delta = -1;
    latency = longint'(delta) * SubPerSecond + sub -
        (longint'(trigger.ns) * SubPerNs + longint'(trigger.subns));
    e.valid = 1;
    e.value = -1;
    if (trigger.epoch != local_epoch) e.code = 1;
    else if (!local_locked) e.code = 2;
    else if (!trigger.locked) e.code = 3;
    else if (latency < 0) e.code = 4;
    else begin
      e.code  = 0;
      e.value = latency > Clamp ? Clamp : latency;
      if (latency >= Clamp) clamped++;
      if (latency > Clamp - 100 && latency < Clamp + 100) near_clamp++;
    end
    if (delta == 1) second_behind++;
    if (delta == -1) second_ahead++;
    return e;
  endfunction

  // A trigger at a chosen distance before (or after) the SOF
  function automatic elt_trigger_t random_trigger(elt_port_time_t at, int unsigned egress,
                                                 logic [EpochWidth-1:0] epoch);
    elt_trigger_t t;
    longint sub;
    int unsigned sec;
    longint distance;
    longint trigger_sub;
    longint trigger_sec;
    sof_stamp(at, egress, sub, sec);
    case ($urandom_range(5))
      0: distance = longint'($urandom_range(0, 4000)) - 400;
      1: distance = longint'($urandom_range(0, 2_000_000)) - 1000;
      2: distance = Clamp + longint'($urandom_range(0, 200)) - 100;
      3: distance = SubPerSecond + longint'($urandom_range(0, 4000)) - 2000;
      4: distance = longint'($urandom_range(0, 3)) * SubPerSecond + longint'($urandom_range(0, 1_000_000));
      default: distance = longint'($urandom) * 16 - SubPerSecond;
    endcase
    trigger_sub = sub - distance;
    trigger_sec = sec;
    while (trigger_sub < 0) begin
      trigger_sub += SubPerSecond;
      trigger_sec--;
    end
    while (trigger_sub >= SubPerSecond) begin
      trigger_sub -= SubPerSecond;
      trigger_sec++;
    end
    t.valid  = $urandom_range(9) != 0;
    t.locked = $urandom_range(15) != 0;
    t.epoch  = ($urandom_range(15) == 0) ? epoch + 1'b1 : epoch;
    t.sec    = 2'(trigger_sec);
    t.ns     = 30'(trigger_sub / SubPerNs);
    t.subns  = 4'(trigger_sub % SubPerNs);
    return t;
  endfunction

  // Model of the cycle just ending, and the stimulus of the next
  int unsigned cycle;

  always @(posedge clk) begin
    expect_t now;
    bit      handshake;
    now = '{default: 0};
    if (stream_rst_n !== 1'b1) model_in_frame = 1'b0;
    handshake = tx_open.tvalid && tx_mac_ready;
    if (event_rst_n === 1'b1 && handshake && !model_in_frame && port_cfg.enable &&
        tx_mac.tuser.trigger.valid) begin
      now = expected_sample(tx_mac.tuser.trigger);
    end
    if (handshake) model_in_frame = !tx_mac.tlast;
    if (event_rst_n !== 1'b1) begin
      pipe[0].valid = 0;
      pipe[1].valid = 0;
    end

    // Outputs of this cycle belong to the SOF two cycles back
    if (cycle > 8) begin
      check(hist_sample.valid == pipe[1].valid, $sformatf("cycle %0d: sample valid %0b, expected %0b",
                                                          cycle, hist_sample.valid, pipe[1].valid));
      if (pipe[1].valid && hist_sample.valid) begin
        check(int'(hist_sample.entry.code) == pipe[1].code, $sformatf(
              "cycle %0d: code %0d, expected %0d", cycle, hist_sample.entry.code, pipe[1].code));
        if (pipe[1].code == 0) begin
          check(longint'(hist_sample.entry.value) == pipe[1].value, $sformatf(
                "cycle %0d: latency %0d, expected %0d", cycle, hist_sample.entry.value, pipe[1].value));
        end
        seen[hist_sample.entry.code]++;
      end
    end
    pipe[1] = pipe[0];
    pipe[0] = now;
    cycle++;

    // Next cycle: random time, some of it near a second's end. A new beat
    // gets a trigger at a chosen distance from the stamp it would get.
    begin
      elt_port_time_t         next_time;
      logic [LatencyWidth-1:0] next_egress;
      logic [EpochWidth-1:0]  next_epoch;
      next_time.high_sec = HighSecWidth'($urandom);
      next_time.sec      = LowSecWidth'($urandom);
      next_time.ns       = ($urandom_range(3) == 0) ? 30'(NsPerSecond - $urandom_range(1, 200)) :
          30'($urandom_range(0, NsPerSecond - 1));
      next_time.frac     = PortFracWidth'($urandom);
      next_egress        = LatencyWidth'($urandom);
      next_epoch         = ($urandom_range(63) == 0) ? local_epoch + 1'b1 : local_epoch;
      local_time      <= next_time;
      port_cfg.egress <= next_egress;
      local_epoch     <= next_epoch;
      local_locked    <= $urandom_range(15) != 0;
      port_cfg.enable <= $urandom_range(31) != 0;
      tx_mac_ready    <= $urandom_range(3) != 0;
      if (!(tx_mac.tvalid && !tx_mac_ready)) begin
        tx_mac.tvalid            <= $urandom_range(3) != 0;
        tx_mac.tlast             <= 1'($urandom_range(1));
        tx_mac.tdata             <= {$urandom, $urandom};
        tx_mac.tkeep             <= '1;
        tx_mac.tuser.trigger     <= random_trigger(next_time, next_egress, next_epoch);
        tx_mac.tuser.frame_id    <= $urandom;
        tx_mac.tuser.speculative <= 1'($urandom);
        tx_mac.tuser.two_step    <= 1'($urandom);
      end
    end
  end

  initial begin
    // Local time is drawn afresh every cycle to reach every case of the
    // latency rule, so the unit's check that its frontier never goes back
    // does not apply here
    $assertoff(0, u_dut.a_frontier_never_back);
    cycle = 0;
    model_in_frame = 0;
    pipe[0] = '{default: 0};
    pipe[1] = '{default: 0};
    rst_n = 1'b0;
    tx_mac = '0;
    tx_mac_ready = 1'b0;
    port_cfg = '0;
    local_time = '0;
    local_epoch = '0;
    local_locked = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    // A port reset in mid-traffic: a sample already formed still comes out
    #100;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    #100;
    rst_n <= 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    check(seen[0] > 1000 && seen[1] > 20 && seen[2] > 20 && seen[3] > 20 && seen[4] > 100,
          $sformatf("codes seen %0d %0d %0d %0d %0d", seen[0], seen[1], seen[2], seen[3], seen[4]));
    check(clamped > 20 && near_clamp > 5 && second_ahead > 20 && second_behind > 20,
          $sformatf("clamped %0d, near the clamp %0d, a second ahead %0d, a second behind %0d",
                    clamped, near_clamp, second_ahead, second_behind));
    $display("samples by code: %0d binned, %0d epoch, %0d port unlocked, %0d trigger unlocked, %0d late",
             seen[0], seen[1], seen[2], seen[3], seen[4]);
    finish_run($sformatf("tb_tx_latency: %0d checks failed", fails));
  end

endmodule
