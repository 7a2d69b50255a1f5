// Synchronizer wrappers: bit, handshake register and reset
module tb_sync;
  timeunit 1ps; timeprecision 1ps;

  localparam int Stages = 2;
  localparam int NumPhases = 5;
  localparam int LoadsPerPhase = 60;

  // Source period, destination period, destination phase shift (ps)
  localparam int PhaseTable[NumPhases][3] = '{
      '{2778, 2560, 0},
      '{2560, 2778, 700},
      '{1000, 4700, 300},
      '{4700, 1000, 50},
      '{2600, 2600, 1300}
  };

  // Clocks
  bit src_clk;
  bit dst_clk;
  int src_half = 1389;
  int dst_half = 1280;
  int dst_shift;

  initial begin
    forever begin
      #(src_half);
      src_clk = ~src_clk;
    end
  end

  initial begin
    forever begin
      if (dst_shift != 0) begin
        #(dst_shift);
        dst_shift = 0;
      end
      #(dst_half);
      dst_clk = ~dst_clk;
    end
  end

  // Units under test
  typedef logic [15:0] word_t;

  localparam word_t ResetWord = 16'hA5C3;

  logic src_rst_n = 1'b1;
  logic dst_rst_n = 1'b1;
  logic src_load;
  word_t src_data;
  logic src_busy;
  word_t dst_data;
  logic dst_update;
  logic reset_in_n = 1'b1;
  logic reset_async_n;
  logic reset_sync_n;
  logic [7:0] bit_in;
  logic [7:0] bit_out;

  // Both instances write their bundle registers through clock gates, as the
  // ports do. The proof covers the enabled registers.
  elt_sync_handshake #(
    .data_t    (word_t),
    .ResetValue(ResetWord),
    .GateData  (1'b1)
  ) u_handshake (
    .src_clk   (src_clk),
    .src_rst_n (src_rst_n),
    .src_load  (src_load),
    .src_data  (src_data),
    .src_busy  (src_busy),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .dst_data  (dst_data),
    .dst_update(dst_update)
  );

  // The same loads through a handshake without a destination copy
  logic  src_busy_pass;
  word_t dst_data_pass;
  logic  dst_update_pass;

  elt_sync_handshake #(
    .data_t    (word_t),
    .ResetValue(ResetWord),
    .HoldData  (1'b0),
    .GateData  (1'b1)
  ) u_handshake_pass (
    .src_clk   (src_clk),
    .src_rst_n (src_rst_n),
    .src_load  (src_load),
    .src_data  (src_data),
    .src_busy  (src_busy_pass),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .dst_data  (dst_data_pass),
    .dst_update(dst_update_pass)
  );

  elt_sync_reset #(
    .Stages    (Stages),
    .SyncAssert(1'b0)
  ) u_reset_async (
    .clk      (dst_clk),
    .rst_n_in (reset_in_n),
    .rst_n_out(reset_async_n)
  );

  elt_sync_reset #(
    .Stages    (Stages),
    .SyncAssert(1'b1)
  ) u_reset_sync (
    .clk      (dst_clk),
    .rst_n_in (reset_in_n),
    .rst_n_out(reset_sync_n)
  );

  elt_sync_bit #(
    .Width     (8),
    .Stages    (Stages),
    .ResetValue(8'h3c)
  ) u_bit (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (bit_in),
    .q    (bit_out)
  );

  // Results
  int passes;
  int fails;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("%s", what);
    end
  endtask

  // Handshake monitor: every load arrives once, in order, with its data
  word_t expected[$];
  word_t last_loaded;
  int    updates_seen;

  always @(posedge dst_clk) begin
    if (dst_rst_n === 1'b1 && dst_update) begin
      updates_seen++;
      check(expected.size() > 0, "update without a load");
      if (expected.size() > 0) begin
        check(dst_data == expected[0], $sformatf("update %h expected %h", dst_data, expected[0]));
        void'(expected.pop_front());
      end
    end
  end

  // The handshake without a copy gives each update a cycle before the other
  // one, with the same bundle, and its source side is busy alike
  word_t pass_seen[$];

  always @(posedge dst_clk) begin
    if (dst_rst_n === 1'b1) begin
      if (dst_update) begin
        check(pass_seen.size() > 0, "update without an earlier update from the copyless handshake");
        if (pass_seen.size() > 0) begin
          check(dst_data == pass_seen[0], $sformatf(
                "copyless handshake gave %h, expected %h", pass_seen[0], dst_data));
          void'(pass_seen.pop_front());
        end
      end
      if (dst_update_pass) begin
        pass_seen.push_back(dst_data_pass);
      end
    end
  end

  always @(posedge src_clk) begin
    if (src_rst_n === 1'b1) begin
      check(src_busy_pass == src_busy, "copyless handshake busy out of step");
    end
  end

  // Bit synchronizer: q follows d after Stages edges
  logic [Stages-1:0][7:0] bit_history;
  int                     bit_known;

  always @(posedge dst_clk) begin
    if (dst_rst_n === 1'b1) begin
      if (bit_known >= Stages) begin
        check(bit_out == bit_history[Stages-1], "bit synchronizer output");
      end
      bit_history = {bit_history[Stages-2:0], bit_in};
      bit_known++;
      bit_in <= 8'($urandom);
    end else begin
      bit_known = 0;
      check(bit_out == 8'h3c, "bit synchronizer reset value");
    end
  end

  task automatic src_cycles(input int count);
    repeat (count) @(posedge src_clk);
  endtask

  task automatic dst_cycles(input int count);
    repeat (count) @(posedge dst_clk);
  endtask

  // src_busy rises in the cycle after a load, so it is read just past the edge
  task automatic wait_idle();
    #1;
    while (src_busy) begin
      @(posedge src_clk);
      #1;
    end
  endtask

  // One load when free, then optionally wait for it
  task automatic send_load(input bit wait_done);
    wait_idle();
    src_load <= 1'b1;
    src_data <= word_t'($urandom);
    @(posedge src_clk);
    expected.push_back(src_data);
    last_loaded = src_data;
    src_load <= 1'b0;
    if (wait_done) begin
      wait_idle();
    end
  endtask

  // Reset edge counted in destination clock edges
  task automatic check_reset_edges(input bit level);
    int edges;
    edges = 0;
    #($urandom_range(200, 2 * dst_half - 200));
    reset_in_n = level;
    if (!level) begin
      #1;
      check(!reset_async_n, "asynchronous reset not asserted at once");
      while (reset_sync_n) begin
        @(posedge dst_clk);
        #1;
        edges++;
      end
      check(edges == Stages, $sformatf("synchronous assertion after %0d edges", edges));
    end else begin
      while (!reset_async_n || !reset_sync_n) begin
        @(posedge dst_clk);
        #1;
        edges++;
        check(reset_async_n == reset_sync_n, "the two releases differ");
      end
      check(edges == Stages, $sformatf("release after %0d edges", edges));
    end
  endtask

  initial begin
    int updates_reset;
    src_load  = 1'b0;
    src_data  = '0;
    bit_in    = '0;

    for (int phase = 0; phase < NumPhases; phase++) begin
      src_half  = PhaseTable[phase][0] / 2;
      dst_half  = PhaseTable[phase][1] / 2;
      dst_shift = PhaseTable[phase][2];

      // Both sides reset together
      #1;
      src_rst_n  = 1'b0;
      dst_rst_n  = 1'b0;
      reset_in_n = 1'b0;
      src_cycles(4);
      dst_cycles(4);
      check(!reset_async_n && !reset_sync_n, "reset outputs during reset");
      check(dst_data == ResetWord && !dst_update, "handshake reset value");
      updates_reset = updates_seen;
      @(posedge src_clk);
      src_rst_n <= 1'b1;
      @(posedge dst_clk);
      dst_rst_n <= 1'b1;
      check_reset_edges(1'b1);
      dst_cycles(Stages + 2);
      check(dst_data == ResetWord && updates_seen == updates_reset, "priming gave an update");
      expected.delete();
      pass_seen.delete();

      // Loads, back to back as soon as free
      for (int i = 0; i < LoadsPerPhase; i++) begin
        send_load(1'b0);
        if ($urandom_range(3) == 0) begin
          src_cycles($urandom_range(1, 10));
        end
      end
      wait_idle();
      dst_cycles(2);
      check(expected.size() == 0, "loads not delivered");
      check(pass_seen.size() == 0, "copyless handshake gave an extra update");
      check(dst_data == last_loaded, "final value");

      // Destination reset alone: the last value comes back without an update
      begin
        int updates_before;
        @(posedge dst_clk);
        dst_rst_n <= 1'b0;
        dst_cycles(3);
        check(dst_data == ResetWord, "destination reset value");
        dst_rst_n <= 1'b1;
        updates_before = updates_seen;
        dst_cycles(Stages + 3);
        check(dst_data == last_loaded, "value not restored after destination reset");
        check(updates_seen == updates_before, "destination reset gave an update");
        send_load(1'b1);
        dst_cycles(2);
        check(dst_data == last_loaded && expected.size() == 0, "load after destination reset");
      end

      // Destination reset during a transfer: the newest value still arrives
      send_load(1'b0);
      dst_rst_n = 1'b0;
      dst_cycles(2);
      dst_rst_n <= 1'b1;
      expected.delete();
      pass_seen.delete();
      wait_idle();
      dst_cycles(Stages + 3);
      check(dst_data == last_loaded, "value lost in a destination reset during transfer");

      // Source reset alone: ResetValue or the old value, then loads work again
      @(posedge src_clk);
      src_rst_n <= 1'b0;
      src_cycles(3);
      src_rst_n <= 1'b1;
      src_cycles(2);
      wait_idle();
      dst_cycles(Stages + 3);
      check(dst_data == ResetWord || dst_data == last_loaded, "value after source reset");
      expected.delete();
      pass_seen.delete();
      send_load(1'b1);
      dst_cycles(2);
      check(dst_data == last_loaded, "load after source reset");

      // Reset synchronizers: assertion and release counted in edges
      check_reset_edges(1'b0);
      check_reset_edges(1'b1);
    end

    check(updates_seen > 0, "nothing sent");
    $display("%0d updates", updates_seen);
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "synchronizer test failed");
    end
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "synchronizer test timed out");
  end

endmodule
