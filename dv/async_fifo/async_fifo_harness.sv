// One register-file FIFO under random traffic, swept over clock ratios and phases
module async_fifo_harness #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Streams = 2,
  parameter int unsigned ItemsPerPhase = 400
) (
  output bit done,
  output int passes,
  output int fails
);
  timeunit 1ps; timeprecision 1ps;

  typedef struct packed {
    logic [15:0] seq;
    logic [7:0]  tag;
  } item_t;

  localparam logic [7:0] PoisonTag = 8'hEE;
  localparam int unsigned NumPhases = 8;

  // Write period, read period, read phase shift (ps)
  localparam int PhaseTable[NumPhases][3] = '{
      '{2560, 2778, 0},
      '{2778, 2560, 400},
      '{2600, 2602, 0},
      '{2600, 2600, 1300},
      '{1000, 4700, 250},
      '{4700, 1000, 90},
      '{2560, 2560, 10},
      '{3000, 2000, 777}
  };

  // Clocks
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  int wr_half = 1280;
  int rd_half = 1389;
  int rd_shift;

  initial begin
    forever begin
      #(wr_half);
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    forever begin
      if (rd_shift != 0) begin
        #(rd_shift);
        rd_shift = 0;
      end
      #(rd_half);
      rd_clk = ~rd_clk;
    end
  end

  // DUT
  localparam int unsigned LevelWidth = $clog2(Depth) + 1;

  logic                                wr_ptr_rst_n;
  logic                                wr_rst_n;
  logic  [Streams-1:0]                 wr_en;
  item_t [Streams-1:0]                 wr_data;
  logic  [Streams-1:0]                 wr_full;
  logic  [Streams-1:0][LevelWidth-1:0] wr_level;
  logic                                rd_rst_n;
  logic  [Streams-1:0]                 rd_valid;
  logic  [Streams-1:0]                 rd_more;
  logic  [Streams-1:0]                 rd_pop;
  logic                                rd_req;
  logic                                rd_req_stream;
  logic                                rd_data_valid;
  logic                                rd_data_stream;
  item_t [Streams-1:0]                 rd_data;

  elt_async_fifo #(
    .data_t (item_t),
    .Depth  (Depth),
    .Streams(Streams)
  ) u_dut (.*);

  // Stimulus state
  bit                 running;
  bit                 port_hold;
  bit    [Streams-1:0] want_write;
  bit                 want_pop;
  int unsigned        write_percent = 50;
  int unsigned        read_percent = 50;
  int unsigned        port_reset_left;
  logic        [15:0] next_seq;
  item_t              scoreboard         [Streams][$];
  int unsigned        accepted;
  int unsigned        delivered;

  // Coverage counters
  int unsigned        full_cycles;
  int unsigned        empty_checks;
  int unsigned        poison_offers;
  int unsigned        port_resets;
  int unsigned        first_cycle_writes;
  int unsigned        head_checks;
  int unsigned        joint_writes;

  // Never offer a write to a full FIFO while the port is out of reset
  assign wr_en = want_write & (~wr_full | {Streams{!wr_rst_n}});

  // The reader pops the head on the read data when it wants to
  for (genvar s = 0; s < Streams; s++) begin : g_pop
    assign rd_pop[s] = want_pop && rd_data_valid && (Streams == 1 || rd_data_stream == 1'(s));
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("depth %0d, %0d streams: %s", Depth, Streams, what);
    end
  endtask

  // Writer
  always @(posedge wr_clk) begin
    if (wr_ptr_rst_n === 1'b1) begin
      for (int s = 0; s < Streams; s++) begin
        if (wr_level[s] == 0) begin
          check(scoreboard[s].size() == 0, "level zero with entries unread");
          empty_checks++;
        end
        if (wr_full[s]) begin
          full_cycles++;
        end
        // The level lags reads only, so it never shows fewer entries than are unread
        check(wr_level[s] >= scoreboard[s].size() && wr_level[s] <= Depth, $sformatf(
              "stream %0d level %0d with %0d entries unread", s, wr_level[s],
              scoreboard[s].size()));
      end
      for (int s = 0; s < Streams; s++) begin
        if (wr_en[s] && wr_rst_n && !wr_full[s]) begin
          check(wr_data[s].tag != PoisonTag, "poison offered while out of reset");
          scoreboard[s].push_back(wr_data[s]);
          accepted++;
        end
      end
      if (wr_rst_n && (wr_en & ~wr_full) == '1 && Streams > 1) begin
        joint_writes++;
      end
    end

    if ($urandom_range(63) == 0) begin
      write_percent = 10 * $urandom_range(1, 10);
    end

    // Every stream gets an offer of its own in each cycle, and a sequence number that
    // counts the offers of both
    if (port_hold) begin
      wr_rst_n   <= 1'b0;
      want_write <= '0;
    end else if (!running) begin
      wr_rst_n   <= 1'b1;
      want_write <= '0;
      port_reset_left = 0;
    end else if (port_reset_left > 0) begin
      // Port reset: offers here must be ignored
      port_reset_left = port_reset_left - 1;
      if (port_reset_left == 0) begin
        wr_rst_n <= 1'b1;
        for (int s = 0; s < Streams; s++) begin
          want_write[s] <= 1'b1;
          wr_data[s]    <= '{seq: next_seq, tag: 8'($urandom_range(0, 8'hED))};
          next_seq = next_seq + 1'b1;
        end
        first_cycle_writes++;
      end else begin
        for (int s = 0; s < Streams; s++) begin
          want_write[s] <= 1'($urandom_range(1));
          wr_data[s]    <= '{seq: 16'($urandom), tag: PoisonTag};
        end
        poison_offers++;
      end
    end else if (wr_rst_n && $urandom_range(299) == 0) begin
      port_reset_left = $urandom_range(1, 20);
      port_resets++;
      wr_rst_n <= 1'b0;
      for (int s = 0; s < Streams; s++) begin
        want_write[s] <= 1'b1;
        wr_data[s]    <= '{seq: 16'($urandom), tag: PoisonTag};
      end
      poison_offers++;
    end else begin
      wr_rst_n <= 1'b1;
      for (int s = 0; s < Streams; s++) begin
        want_write[s] <= $urandom_range(99) < write_percent;
        wr_data[s]    <= '{seq: next_seq, tag: 8'($urandom_range(0, 8'hED))};
        next_seq = next_seq + 1'b1;
      end
    end
  end

  // Reader: every head on the read data is the oldest unread entry of its stream
  always @(posedge rd_clk) begin
    int s;
    if (rd_rst_n === 1'b1) begin
      if (rd_data_valid) begin
        s = Streams > 1 ? int'(rd_data_stream) : 0;
        check(scoreboard[s].size() > 0, "head shown with nothing written");
        if (scoreboard[s].size() > 0) begin
          check(rd_data[s] == scoreboard[s][0], $sformatf("stream %0d head %h expected %h", s,
                rd_data[s], scoreboard[s][0]));
          head_checks++;
        end
        if (want_pop && scoreboard[s].size() > 0) begin
          void'(scoreboard[s].pop_front());
          delivered++;
        end
      end
    end

    if ($urandom_range(63) == 0) begin
      read_percent = 10 * $urandom_range(1, 10);
    end
    want_pop      <= !running || ($urandom_range(99) < read_percent);
    rd_req        <= !running || ($urandom_range(99) < read_percent + 10);
    rd_req_stream <= Streams > 1 ? 1'($urandom_range(1)) : 1'b0;
  end

  // Phases
  initial begin
    // Reset edges come after time zero, so that no flop misses them
    wr_ptr_rst_n = 1'b1;
    rd_rst_n     = 1'b1;
    port_hold    = 1'b1;
    next_seq     = '0;

    for (int phase = 0; phase < NumPhases; phase++) begin
      // Core reset with clocks running
      wr_half  = PhaseTable[phase][0] / 2;
      rd_half  = PhaseTable[phase][1] / 2;
      rd_shift = PhaseTable[phase][2];
      #1;
      wr_ptr_rst_n = 1'b0;
      rd_rst_n     = 1'b0;
      port_hold    = 1'b1;
      repeat (6) @(posedge wr_clk);
      repeat (6) @(posedge rd_clk);
      @(posedge rd_clk);
      rd_rst_n <= 1'b1;
      @(posedge wr_clk);
      wr_ptr_rst_n <= 1'b1;
      repeat (2) @(posedge wr_clk);
      port_hold = 1'b0;

      // Traffic
      accepted  = 0;
      delivered = 0;
      running   = 1'b1;
      wait (accepted >= ItemsPerPhase);
      @(posedge wr_clk);
      running = 1'b0;

      // Drain
      repeat (8 * Depth + 40) @(posedge rd_clk);
      repeat (8) @(posedge wr_clk);
      for (int s = 0; s < Streams; s++) begin
        check(scoreboard[s].size() == 0, $sformatf(
              "phase %0d: %0d entries lost", phase, scoreboard[s].size()));
      end
      check(delivered == accepted, $sformatf(
            "phase %0d: %0d written, %0d read", phase, accepted, delivered));
      check(rd_valid == '0, "valid after drain");
      check(wr_level == '0, "level not zero after drain");
      for (int s = 0; s < Streams; s++) scoreboard[s].delete();
    end

    check(full_cycles > 0, "FIFO never full");
    check(empty_checks > 0, "wr_empty never seen");
    check(poison_offers > 0, "no write offered in port reset");
    check(port_resets > 0, "no port reset");
    check(first_cycle_writes > 0, "no write in the first cycle after a port reset");
    check(head_checks > 0, "no head checked");
    check(Streams == 1 || joint_writes > 0, "no cycle with a write to every stream");
    $display("depth %0d: %0d port resets, %0d poison offers, %0d full cycles", Depth, port_resets,
             poison_offers, full_cycles);
    done = 1'b1;
  end

endmodule
