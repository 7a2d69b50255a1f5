// RX writer against a model FIFO: whole events in order or counted, restart first,
// watermarks from the frontier while the stream is idle
module rx_writer_harness
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Depth   = 4,
    parameter int unsigned ReadLag = 3
) (
    output bit done,
    output int passes,
    output int fails
);
  timeunit 1ps; timeprecision 1ps;

  localparam longint FinePerSecond = 64'd16_000_000_000;
  localparam longint FinePerCycle = 41;
  localparam longint FrontierLag = 4000;
  localparam int unsigned MarkSpacing = 3;

  bit   clk;
  logic rst_n = 1'b0;
  logic port_reset = 1'b0;

  always #1280 clk = ~clk;

  // DUT
  logic                              event_valid = 1'b0;
  elt_capture_t                      event_stamp;
  elt_rx_payload_t                   event_payload;
  elt_capture_t                      frontier;
  logic                              wr_en;
  elt_rx_entry_t                     wr_data;
  logic                              wr_full = 1'b0;
  logic            [$clog2(Depth):0] wr_level = '0;

  elt_merger_rx_writer #(
      .FifoDepth(Depth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_reset   (port_reset),
      .event_valid  (event_valid),
      .event_stamp  (event_stamp),
      .event_payload(event_payload),
      .frontier     (frontier),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .wr_full      (wr_full),
      .wr_level     (wr_level)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("RX writer: %s", what);
    end
  endtask

  function automatic elt_capture_t capture_of(longint fine);
    elt_capture_t capture;
    longint       in_second = fine % FinePerSecond;
    capture.epoch = 4'd9;
    capture.sec   = 10'(fine / FinePerSecond);
    capture.ns    = 30'(in_second / 16);
    capture.subns = 4'(in_second % 16);
    return capture;
  endfunction

  // Stimulus settings
  bit            events_on = 1'b0;
  int unsigned   event_percent = 0;
  int unsigned   read_percent = 100;

  // Model FIFO, with reads seen by the writer ReadLag cycles late
  elt_rx_entry_t fifo               [      $];
  int unsigned   reads_seen         [ReadLag];
  int unsigned   written = 0;
  int unsigned   read_count = 0;

  // Scoreboard
  typedef struct {
    elt_capture_t    stamp;
    elt_rx_payload_t payload;
  } event_t;

  event_t      sent                                             [$];
  longint      now_fine = 64'd700 * FinePerSecond - 64'd200_000;
  longint      lost = 0;
  longint      reported = 0;
  int unsigned serial = 0;
  bit          expect_restart = 1'b1;
  int unsigned idle_cycles = 0;
  int unsigned restarts = 0;
  int unsigned marks = 0;
  int unsigned loss_entries = 0;

  always @(posedge clk) begin
    elt_rx_entry_t entry;
    event_t        offered;
    bit            offer;

    // Write side, checked against the inputs of this cycle
    if (rst_n) begin
      if (wr_en) begin
        check(!wr_full && !port_reset, "write while full or in port reset");
        entry = wr_data;
        if (expect_restart) begin
          check(entry.tag == TagRestart, "first entry after a reset is not a restart");
          expect_restart = 1'b0;
          restarts++;
        end else begin
          check(entry.tag != TagRestart, "restart without a reset");
        end
        case (entry.tag)
          TagEvent: begin
            check(event_valid, "event entry with no event");
            check(entry.capture == event_stamp && entry.payload == event_payload,
                  "event entry differs from the event");
            check(
                sent.size() != 0 && sent[$].stamp == event_stamp &&
                      sent[$].payload == event_payload,
                "event out of order");
          end
          TagLoss: begin
            check(entry.capture[EntryLossWidth-1:0] != '0, "loss entry with count 0");
            reported += longint'(entry.capture[EntryLossWidth-1:0]);
            loss_entries++;
          end
          default: begin
            check(entry.capture == (event_valid ? event_stamp : frontier),
                  "mark does not carry the frontier");
            if (entry.tag == TagMark) begin
              check(!event_valid, "watermark in a cycle with an event");
              marks++;
            end
          end
        endcase
        if (event_valid && entry.tag != TagEvent) lost++;
        fifo.push_back(entry);
        written++;
      end else if (event_valid) begin
        check(wr_full || port_reset, "event neither written nor refused by a full FIFO");
        lost++;
      end

      // Watermark spacing while idle and empty
      if (!event_valid && !wr_en && fifo.size() == 0 && !port_reset && u_dut.loss_q == '0) begin
        idle_cycles++;
        check(idle_cycles <= MarkSpacing + ReadLag, "idle stream without a watermark");
      end else begin
        idle_cycles = 0;
      end
    end

    // Reads
    if (fifo.size() != 0 && $urandom_range(99) < read_percent) begin
      void'(fifo.pop_front());
      read_count++;
    end
    for (int i = ReadLag - 1; i > 0; i--) reads_seen[i] = reads_seen[i-1];
    reads_seen[0] = read_count;
    wr_level <= ($clog2(Depth) + 1)'(written - reads_seen[ReadLag-1]);
    wr_full  <= written - reads_seen[ReadLag-1] >= Depth;

    // Next event: at most one per cycle, time only moves forward
    now_fine += FinePerCycle;
    offer = events_on && $urandom_range(99) < event_percent;
    offered.stamp = capture_of(now_fine - FrontierLag + longint'($urandom_range(200)));
    offered.payload = elt_rx_payload_t'({$urandom, 16'(serial)});
    event_valid   <= offer;
    event_stamp   <= offer ? offered.stamp : elt_capture_t'({$urandom, $urandom});
    event_payload <= offered.payload;
    frontier      <= capture_of(now_fine - FrontierLag);
    if (offer) begin
      sent.push_back(offered);
      serial++;
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic phase(int unsigned percent, int unsigned reads, int n);
    event_percent = percent;
    read_percent  = reads;
    events_on     = 1'b1;
    cycles(n);
    events_on = 1'b0;
    read_percent = 100;
    cycles(20);
  endtask

  initial begin
    cycles(3);
    rst_n = 1'b1;
    cycles(20);

    // Sparse events, fast reads, crossing a second
    now_fine = (now_fine / FinePerSecond + 1) * FinePerSecond - 64'd3000;
    phase(10, 100, 3000);

    // One event every cycle with slow reads: the FIFO fills and events are counted
    phase(100, 20, 2000);

    // Random load and reads
    phase(30, 50, 5000);

    // Port reset in mid-traffic, then an event in the first cycle after it
    event_percent = 40;
    read_percent = 60;
    events_on = 1'b1;
    cycles(300);
    port_reset = 1'b1;
    expect_restart = 1'b1;
    cycles(10);
    port_reset = 1'b0;
    event_percent = 100;
    cycles(1);
    event_percent = 30;
    cycles(2000);
    events_on = 1'b0;
    cycles(40);

    check(restarts == 2, $sformatf("%0d restarts, expected 2", restarts));
    check(marks > 100, "too few watermarks");
    check(loss_entries > 0, "no loss entry");
    check(lost == reported + longint'(u_dut.loss_q), $sformatf(
          "%0d events lost, %0d reported", lost, reported));
    done = 1'b1;
  end

endmodule
