// The port writer of both event streams against model FIFOs, every write checked
//
// A scoreboard per stream keeps the events offered, in order. Every event entry must be
// the next one offered, and every event passed over must be counted in a loss entry
// (two-step captures aside). Marks must carry the stream's frontier and come only when
// the FIFO holds marks alone.
module merger_writer_harness
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Depth = 32
) (
    output bit done,
    output int passes,
    output int fails
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned LevelWidth = $clog2(Depth) + 1;
  localparam longint FinePerSecond = 64'd16_000_000_000;
  localparam longint FinePerCycle = 41;
  localparam int unsigned MarksQueued = 3;

  typedef struct {
    elt_capture_t stamp;
    logic [EntryPayloadWidth-1:0] payload;
    bit two_step;
    bit after_reset;
  } event_t;

  // Clock and resets
  bit   clk;
  logic rst_n = 1'b0;
  logic port_reset = 1'b0;

  always #1280 clk = ~clk;

  // DUT
  logic            [1:0]                 tx_valid = '0;
  elt_capture_t    [1:0]                 tx_stamp;
  elt_tx_payload_t [1:0]                 tx_payload;
  elt_capture_t                          tx_frontier;
  logic                                  rx_valid = 1'b0;
  elt_capture_t                          rx_stamp;
  elt_rx_payload_t                       rx_payload;
  elt_capture_t                          rx_frontier;
  logic            [1:0]                 wr_en;
  elt_entry_t      [1:0]                 wr_data;
  logic            [1:0]                 wr_full = '0;
  logic            [1:0][LevelWidth-1:0] wr_level = '0;

  elt_merger_writer #(
      .HasRx    (1'b1),
      .FifoDepth(Depth)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_reset (port_reset),
      .tx_valid   (tx_valid),
      .tx_stamp   (tx_stamp),
      .tx_payload (tx_payload),
      .tx_frontier(tx_frontier),
      .rx_valid   (rx_valid),
      .rx_stamp   (rx_stamp),
      .rx_payload (rx_payload),
      .rx_frontier(rx_frontier),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_full    (wr_full),
      .wr_level   (wr_level)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("writer: %s", what);
    end
  endtask

  // Time in 1/16 ns, kept whole so that seconds wrap only in the 10-bit capture
  longint now_fine = 64'd1023 * FinePerSecond + FinePerSecond - 64'd40_000;

  function automatic elt_capture_t capture_of(longint fine);
    elt_capture_t capture;
    longint       in_second = fine % FinePerSecond;
    capture.epoch = 4'd5;
    capture.sec   = 10'(fine / FinePerSecond);
    capture.ns    = 30'(in_second / 16);
    capture.subns = 4'(in_second % 16);
    return capture;
  endfunction

  // Model FIFOs: the entries written and not yet read, as tags. A stream can also be
  // shown full whatever it holds.
  elt_entry_tag_e fifo[2][$];
  int unsigned    read_percent = 100;
  bit [1:0]       held_full = '0;

  // Scoreboards
  event_t      offered[2][$];
  longint      passed_over[2] = '{0, 0};
  longint      loss_reported[2] = '{0, 0};
  longint      events_written[2] = '{0, 0};
  bit          restart_due[2] = '{1'b1, 1'b1};
  int unsigned carried[2] = '{0, 0};
  int unsigned rx_wait_worst = 0;
  int unsigned rx_waiting = 0;
  bit          rx_in_writer = 1'b0;
  bit          in_reset = 1'b0;

  function automatic bit same_payload(int s, logic [EntryPayloadWidth-1:0] a,
                                      logic [EntryPayloadWidth-1:0] b);
    if (s == 0) return a[TxPayloadWidth-1:0] == b[TxPayloadWidth-1:0];
    return a[RxPayloadWidth-1:0] == b[RxPayloadWidth-1:0];
  endfunction

  // Every write, decoded
  task automatic check_write(input int s);
    if (rst_n && wr_en[s]) begin
      check(!wr_full[s], $sformatf("stream %0d written while full", s));
      case (wr_data[s].tag)
        TagRestart: begin
          check(restart_due[s], $sformatf("stream %0d restart without a reset", s));
          restart_due[s] = 1'b0;
        end
        TagMark: begin
          check(!restart_due[s], $sformatf("stream %0d mark before its restart", s));
          check(wr_data[s].capture == (s == 0 ? tx_frontier : rx_frontier),
                $sformatf("stream %0d mark is not the frontier", s));
          check(fifo[s].size() < MarksQueued,
                $sformatf("stream %0d mark with %0d entries queued", s, fifo[s].size()));
          foreach (fifo[s][i]) begin
            check(fifo[s][i] != TagEvent && fifo[s][i] != TagLoss,
                  $sformatf("stream %0d mark queued behind an event or loss", s));
          end
        end
        TagLoss: begin
          loss_reported[s] += longint'(wr_data[s].capture[EntryLossWidth-1:0]);
        end
        default: begin
          while (offered[s].size() != 0 &&
                 !(offered[s][0].stamp == wr_data[s].capture &&
                   same_payload(s, offered[s][0].payload, wr_data[s].payload))) begin
            if (!offered[s][0].two_step) passed_over[s]++;
            void'(offered[s].pop_front());
          end
          check(offered[s].size() != 0,
                $sformatf("stream %0d event written that was not offered or out of order", s));

          // Between a reset and the restart only the event that the writer held or kept
          // waiting when the reset came may be written, during the reset or after it if
          // the FIFO was full
          if ((in_reset || restart_due[s]) && offered[s].size() != 0) begin
            check(!offered[s][0].after_reset && carried[s] == 0, $sformatf(
                  "stream %0d event taken in or after a reset written before its restart", s));
            carried[s]++;
          end
          if (offered[s].size() != 0) void'(offered[s].pop_front());
          events_written[s]++;
          if (s == 1) begin
            if (rx_waiting > rx_wait_worst) rx_wait_worst = rx_waiting;
            rx_in_writer = 1'b0;
          end
        end
      endcase
      fifo[s].push_back(wr_data[s].tag);
    end
  endtask

  // Offers the DUT saw at this edge
  task automatic record_offers();
    event_t item;
    if (rx_in_writer) rx_waiting++;
    if (port_reset) begin
      if (!in_reset) carried = '{0, 0};
      in_reset = 1'b1;
    end else if (in_reset) begin
      restart_due = '{1'b1, 1'b1};
      in_reset = 1'b0;
    end
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (tx_valid[lane]) begin
          item.stamp       = tx_stamp[lane];
          item.payload     = EntryPayloadWidth'(tx_payload[lane]);
          item.two_step    = tx_payload[lane].two_step;
          item.after_reset = in_reset || restart_due[0];
          offered[0].push_back(item);
        end
      end
      if (rx_valid) begin
        item.stamp       = rx_stamp;
        item.payload     = EntryPayloadWidth'(rx_payload);
        item.two_step    = 1'b0;
        item.after_reset = in_reset || restart_due[1];
        offered[1].push_back(item);
        rx_in_writer = 1'b1;
        rx_waiting   = 0;
      end
    end
  endtask

  // Offers first, then the write of this edge, then the model reader
  always @(posedge clk) begin
    record_offers();
    check_write(0);
    check_write(1);
    for (int s = 0; s < 2; s++) begin
      if (fifo[s].size() != 0 && $urandom_range(99) < read_percent) void'(fifo[s].pop_front());
      wr_full[s]  <= fifo[s].size() >= Depth || held_full[s];
      wr_level[s] <= LevelWidth'(fifo[s].size());
    end
  end

  // Stimulus
  bit          traffic_on = 1'b0;
  int unsigned tx_percent = 0;
  int unsigned pair_percent = 0;
  int unsigned rx_spacing = 11;
  int unsigned tx_spacing = 11;
  int unsigned since_rx = 0;
  int unsigned since_decision = 0;
  int unsigned since_sof = 0;
  int unsigned frame_id = 0;
  int unsigned sequence_id = 0;

  function automatic elt_tx_payload_t make_tx_payload(int unsigned kind);
    elt_tx_payload_t payload;
    payload.kind        = 2'(kind);
    payload.locked      = $urandom_range(1);
    payload.speculative = $urandom_range(1);
    payload.two_step    = kind == 0 && $urandom_range(7) == 0;
    payload.frame_id    = 32'(frame_id++);
    return payload;
  endfunction

  task automatic offer(input bit decision, input bit sof, input bit rx);
    elt_capture_t stamp;
    stamp = capture_of(now_fine);
    tx_valid <= {sof, decision};
    for (int lane = 0; lane < 2; lane++) begin
      tx_stamp[lane]   <= stamp;
      tx_payload[lane] <= make_tx_payload(lane == 0 ? 1 + $urandom_range(1) : 0);
    end
    rx_valid <= rx;
    rx_stamp <= capture_of(now_fine - 64'd960);
    rx_payload <= '{locked: $urandom_range(1), msg_type: 4'($urandom_range(3)), domain: 8'd0,
                    sequence_id: 16'(sequence_id++)};
  endtask

  always @(posedge clk) begin
    bit decision;
    bit sof;
    bit rx;
    now_fine += FinePerCycle;
    tx_frontier <= capture_of(now_fine);
    rx_frontier <= capture_of(now_fine - 64'd960);
    if (traffic_on) begin
      since_decision++;
      since_sof++;
      decision = since_decision >= tx_spacing && $urandom_range(99) < tx_percent;
      sof = since_sof >= tx_spacing &&
            ($urandom_range(99) < tx_percent || (decision && $urandom_range(99) < pair_percent));
      if (decision) since_decision = 0;
      if (sof) since_sof = 0;
      since_rx++;
      rx = since_rx >= rx_spacing && $urandom_range(9) == 0;
      if (rx) since_rx = 0;
      offer(decision, sof, rx);
    end
  end

  // The writer still writes what it holds during a port reset, drops and counts what is
  // offered during it, and each stream starts again with a restart after it
  task automatic pulse_port_reset();
    @(posedge clk);
    port_reset <= 1'b1;
    repeat (4) @(posedge clk);
    port_reset <= 1'b0;
  endtask

  // Idle until the model FIFOs and the writer have nothing left, then settle the books
  task automatic drain_and_settle(input string phase);
    traffic_on = 1'b0;
    tx_valid <= '0;
    rx_valid <= 1'b0;
    read_percent = 100;
    repeat (80) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      foreach (offered[s][i]) if (!offered[s][i].two_step) passed_over[s]++;
      offered[s].delete();
      check(passed_over[s] == loss_reported[s],
            $sformatf("%s: stream %0d passed over %0d events, loss entries report %0d", phase,
                      s, passed_over[s], loss_reported[s]));
      check(!restart_due[s], $sformatf("%s: stream %0d never restarted", phase, s));
      passed_over[s]   = 0;
      loss_reported[s] = 0;
    end
  endtask

  // A decision in the SOF cycle with an RX event in the same cycle, into empty FIFOs.
  // The TX port takes the decision at once and the SOF from the hold a cycle later, and
  // the RX port takes the RX event at once. The same offers with the RX stream full
  // write the TX events as before and count the RX event as lost.
  task automatic decision_sof_rx();
    elt_tx_payload_t decision;
    elt_tx_payload_t sof;
    elt_rx_payload_t rx;
    elt_capture_t    stamp;
    longint          rx_lost;
    repeat (20) @(posedge clk);
    @(negedge clk);
    stamp = capture_of(now_fine);
    decision = make_tx_payload(1);
    sof = make_tx_payload(0);
    sof.two_step = 1'b0;
    rx = '{locked: 1'b1, msg_type: 4'd0, domain: 8'd3, sequence_id: 16'(sequence_id++)};
    tx_valid = 2'b11;
    tx_stamp = {stamp, stamp};
    tx_payload = {sof, decision};
    rx_valid = 1'b1;
    rx_stamp = capture_of(now_fine - 64'd960);
    rx_payload = rx;
    #1;
    check(wr_en[0] && wr_data[0].tag == TagEvent &&
          wr_data[0].payload[TxPayloadWidth-1:0] == decision, "decision not written first");
    check(wr_en[1] && wr_data[1].tag == TagEvent &&
          wr_data[1].payload[RxPayloadWidth-1:0] == rx, "RX event not written at once");
    @(negedge clk);
    tx_valid = '0;
    rx_valid = 1'b0;
    #1;
    check(wr_en[0] && wr_data[0].tag == TagEvent &&
          wr_data[0].payload[TxPayloadWidth-1:0] == sof, "SOF not written second");
    check(!wr_en[1] || wr_data[1].tag != TagEvent, "RX event written twice");
    repeat (20) @(posedge clk);

    // Same cycle with the RX stream full. The TX writes go on, and the RX event is
    // dropped and counted.
    @(negedge clk);
    held_full[1] = 1'b1;
    rx_lost = loss_reported[1];
    @(negedge clk);
    stamp = capture_of(now_fine);
    decision = make_tx_payload(1);
    sof = make_tx_payload(0);
    sof.two_step = 1'b0;
    rx = '{locked: 1'b1, msg_type: 4'd0, domain: 8'd3, sequence_id: 16'(sequence_id++)};
    tx_valid = 2'b11;
    tx_stamp = {stamp, stamp};
    tx_payload = {sof, decision};
    rx_valid = 1'b1;
    rx_stamp = capture_of(now_fine - 64'd960);
    rx_payload = rx;
    #1;
    check(wr_en[0] && wr_data[0].tag == TagEvent &&
          wr_data[0].payload[TxPayloadWidth-1:0] == decision,
          "decision not written beside a full RX stream");
    check(!wr_en[1], "RX event written into a full stream");
    @(negedge clk);
    tx_valid = '0;
    rx_valid = 1'b0;
    #1;
    check(wr_en[0] && wr_data[0].tag == TagEvent &&
          wr_data[0].payload[TxPayloadWidth-1:0] == sof,
          "SOF not written beside a full RX stream");
    check(!wr_en[1], "RX stream written while full");
    @(negedge clk);
    held_full[1] = 1'b0;
    repeat (20) @(posedge clk);
    check(loss_reported[1] == rx_lost + 1,
          $sformatf("%0d RX events reported lost, expected 1", loss_reported[1] - rx_lost));
  endtask

  // A decision in the SOF cycle with an RX event beside them, then a decision in each of
  // the next three cycles, which keep the TX hold full. Every event is written and nothing
  // is counted.
  task automatic decision_run_rx();
    elt_capture_t stamp;
    longint       tx_before;
    longint       rx_before;
    repeat (20) @(posedge clk);
    tx_before = events_written[0];
    rx_before = events_written[1];
    @(negedge clk);
    for (int cycle = 0; cycle < 4; cycle++) begin
      stamp = capture_of(now_fine);
      tx_valid = cycle == 0 ? 2'b11 : 2'b01;
      tx_stamp = {stamp, stamp};
      tx_payload[0] = make_tx_payload(1);
      tx_payload[1] = make_tx_payload(0);
      tx_payload[1].two_step = 1'b0;
      rx_valid = cycle == 0;
      rx_stamp = capture_of(now_fine - 64'd960);
      rx_payload = '{locked: 1'b1, msg_type: 4'd0, domain: 8'd0, sequence_id: 16'(sequence_id++)};
      @(negedge clk);
    end
    tx_valid = '0;
    rx_valid = 1'b0;
    repeat (10) @(negedge clk);
    check(events_written[0] - tx_before == 5,
          $sformatf("%0d of 5 TX events written", events_written[0] - tx_before));
    check(events_written[1] - rx_before == 1,
          $sformatf("%0d of 1 RX event written", events_written[1] - rx_before));
    check(loss_reported[0] == 0 && loss_reported[1] == 0, "events counted as lost");
  endtask

  // An RX loss entry beside TX watermarks, with nothing else to write. The RX stream is
  // shown full while two RX events arrive, so both are counted. Once the stream has room
  // the loss entry goes into the RX FIFO, and the TX stream keeps writing its watermarks.
  task automatic rx_loss_tx_mark();
    bit loss_seen;
    bit mark_after;
    int unsigned same_cycle;
    repeat (20) @(posedge clk);
    @(negedge clk);
    held_full[1] = 1'b1;
    repeat (3) @(negedge clk);
    for (int i = 0; i < 2; i++) begin
      rx_valid   = 1'b1;
      rx_stamp   = capture_of(now_fine - 64'd960);
      rx_payload = '{locked: 1'b1, msg_type: 4'd1, domain: 8'd0, sequence_id: 16'(sequence_id++)};
      @(negedge clk);
    end
    rx_valid = 1'b0;
    repeat (4) @(negedge clk);
    held_full[1] = 1'b0;
    loss_seen  = 1'b0;
    mark_after = 1'b0;
    same_cycle = 0;
    repeat (12) begin
      @(negedge clk);
      check(!(wr_en[0] && wr_data[0].tag == TagLoss), "RX loss entry written into the TX FIFO");
      if (wr_en[1] && wr_data[1].tag == TagLoss) begin
        loss_seen = 1'b1;
        if (wr_en[0] && wr_data[0].tag == TagMark) same_cycle++;
      end
      if (loss_seen && wr_en[0] && wr_data[0].tag == TagMark) begin
        mark_after = 1'b1;
      end
    end
    check(loss_seen, "no loss entry written");
    check(mark_after, "no TX watermark beside or after the RX loss entry");
    $display("RX loss entry and TX watermark in one cycle: %0d", same_cycle);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    tx_stamp   = '0;
    tx_payload = '0;
    rx_stamp   = '0;
    rx_payload = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    if (test_name == "decision_sof_rx") begin
      decision_sof_rx();
      drain_and_settle("decision, SOF and RX");
    end else if (test_name == "decision_run_rx") begin
      decision_run_rx();
      drain_and_settle("decision run and RX");
    end else if (test_name == "rx_loss_tx_mark") begin
      rx_loss_tx_mark();
      drain_and_settle("RX loss and TX watermark");
    end else begin
      // Line rate: decisions and SOFs with some in one cycle, an RX event per frame at
      // most. Nothing is lost and an RX event waits at most two cycles.
      traffic_on = 1'b1;
      tx_percent = 40;
      pair_percent = 30;
      rx_spacing = 11;
      tx_spacing = 11;
      repeat (4000) @(posedge clk);
      drain_and_settle("line rate");
      check(rx_wait_worst <= 2, $sformatf("an RX event waited %0d cycles", rx_wait_worst));

      // Decisions in SOF cycles against a slow reader: full FIFOs, losses counted
      traffic_on = 1'b1;
      tx_percent = 60;
      pair_percent = 80;
      rx_spacing = 2;
      tx_spacing = 1;
      read_percent = 20;
      repeat (3000) @(posedge clk);
      drain_and_settle("overload");

      // Port resets in mid-traffic
      for (int i = 0; i < 4; i++) begin
        traffic_on = 1'b1;
        tx_percent = 30;
        pair_percent = 50;
        rx_spacing = 4;
        tx_spacing = 1;
        read_percent = 50;
        repeat ($urandom_range(200, 600)) @(posedge clk);
        pulse_port_reset();
        repeat (200) @(posedge clk);
        drain_and_settle("port reset");
      end

      // Idle: watermarks only, and never more than the queued limit
      repeat (2000) @(posedge clk);
      drain_and_settle("idle");
    end
    done = 1'b1;
  end

endmodule
