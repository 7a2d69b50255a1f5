// Histogram unit test: bins, statistics, banks and commands against a model
module tb_hist;
  import elt_pkg::*;
  import elt_hist_pkg::*;

  localparam elt_cfg_t Cfg = ExtendedCfg;
  localparam int NumPorts = 4;
  localparam int Words = 74;
  localparam realtime CorePeriod = 2.7778ns;
  localparam realtime PortPeriod = 2.56ns;
  localparam realtime SwapBound = 35ns;

  localparam int unsigned AddrCtrl = 'h600;
  localparam int unsigned AddrCmd = 'h604;
  localparam int unsigned AddrStatus = 'h608;
  localparam int unsigned AddrIntEn = 'h60C;
  localparam int unsigned AddrAddr = 'h610;
  localparam int unsigned AddrData = 'h614;

  localparam logic [31:0] StatusRefused = 32'h1;
  localparam logic [31:0] StatusSwapDone = 32'h2;
  localparam logic [31:0] StatusClearDone = 32'h4;
  localparam logic [31:0] StatusActive = 32'h100;
  localparam logic [31:0] StatusClearing = 32'h200;
  localparam logic [31:0] StatusReady = 32'h400;
  localparam logic [31:0] StatusInit = 32'h800;

  // Clocks and reset
  logic                              clk;
  logic                              rst_n;
  logic             [NumPorts-1:0]   port_clk;
  elt_hist_sample_t [NumPorts-1:0]   sample;
  elt_apb_req_t                      apb_req;
  logic                              apb_ready;
  logic             [31:0]           read_value;
  logic                              read_hit;
  logic                              irq;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_clock
    initial begin
      port_clk[p] = 1'b0;
      #(0.37ns * (p + 1));
      forever #(PortPeriod / 2) port_clk[p] = ~port_clk[p];
    end
  end

  // pready as the register block gives it: low in reset and one cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_ready <= 1'b0;
    else apb_ready <= 1'b1;
  end

  elt_hist #(
    .Cfg(Cfg)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_clk  (port_clk),
    .hist_sample(sample),
    .apb_req   (apb_req),
    .apb_ready (apb_ready),
    .read_value(read_value),
    .read_hit  (read_hit),
    .irq       (irq)
  );

  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // APB. A transfer starts at a rising edge and leaves the bus at the edge
  // ending its access phase, so transfers run back to back. The tasks write
  // a shadow of the request, because of two nonblocking writes from one
  // suspended process in a time step Verilator keeps the first.
  elt_apb_req_t drive;

  always @(drive) apb_req <= drive;

  task automatic apb_start(input bit write, input int unsigned addr, input logic [31:0] data,
                           input logic [3:0] lanes = 4'hF);
    drive.psel    = 1'b1;
    drive.penable = 1'b0;
    drive.pwrite  = write;
    drive.paddr   = addr[ApbAddrWidth-1:0];
    drive.pwdata  = data;
    drive.pstrb   = write ? lanes : 4'h0;
    drive.pprot   = '0;
  endtask

  task automatic apb_transfer(input bit write, input int unsigned addr,
                              input logic [31:0] data, output logic [31:0] rdata,
                              input logic [3:0] lanes = 4'hF);
    bit hit;
    apb_start(write, addr, data, lanes);
    @(negedge clk);
    rdata = read_value;
    hit   = read_hit;
    @(posedge clk);
    drive.penable = 1'b1;
    while (1) begin
      @(posedge clk);
      if (apb_ready) break;
    end
    drive.psel    = 1'b0;
    drive.penable = 1'b0;
    check(hit, $sformatf("access to 0x%03h not mapped", addr));
  endtask

  task automatic write_reg(input int unsigned addr, input logic [31:0] data,
                           input logic [3:0] lanes = 4'hF);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, unused, lanes);
  endtask

  task automatic read_reg(input int unsigned addr, output logic [31:0] data);
    apb_transfer(1'b0, addr, '0, data);
  endtask

  // Model
  typedef struct {
    elt_hist_code_e code;
    int unsigned    value;
    realtime        written;
  } sent_t;

  typedef logic [31:0] bank_words_t[NumPorts][Words];

  sent_t       sent[NumPorts][$];
  int unsigned taken[NumPorts];
  int unsigned base[NumPorts];
  int unsigned shift[NumPorts];
  bit          active_bank;

  function automatic int unsigned bin_of(int unsigned port, int unsigned value);
    longint unsigned steps;
    if (value == 32'(HistLatencyMax)) return 63;
    if (value < base[port]) return 0;
    steps = longint'(value - base[port]) >> shift[port];
    return steps >= 62 ? 63 : int'(steps) + 1;
  endfunction

  function automatic logic [31:0] add32(logic [31:0] a, longint unsigned b);
    longint unsigned total = longint'(a) + b;
    return total > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : total[31:0];
  endfunction

  // Expected words of entries first..last-1 of a port
  function automatic void expect_words(int unsigned port, int unsigned first, int unsigned last,
                                       ref logic [31:0] words[Words]);
    longint unsigned sum;
    logic [31:0] count;
    logic [31:0] low;
    logic [31:0] high;
    foreach (words[i]) words[i] = '0;
    sum = 0;
    count = 0;
    low = 0;
    high = 0;
    for (int unsigned i = first; i < last; i++) begin
      sent_t s = sent[port][i];
      case (s.code)
        HistBinned: begin
          words[bin_of(port, s.value)] = add32(words[bin_of(port, s.value)], 1);
          if (count == 0 || s.value < low) low = s.value;
          if (count == 0 || s.value > high) high = s.value;
          count = add32(count, 1);
          sum += s.value;
        end
        HistLost: words[73] = add32(words[73], s.value);
        default: words[68 + int'(s.code)] = add32(words[68 + int'(s.code)], 1);
      endcase
    end
    words[64] = count;
    words[65] = low;
    words[66] = high;
    words[67] = sum[31:0];
    words[68] = sum[63:32];
  endfunction

  // Sample drivers
  typedef struct {
    elt_hist_code_e code;
    int unsigned    value;
    int unsigned    gap;
  } plan_t;

  plan_t plan[NumPorts][$];

  for (genvar p = 0; p < NumPorts; p++) begin : g_driver
    initial begin
      sample[p] = '0;
      forever begin
        @(posedge port_clk[p]);
        sample[p] <= '0;
        if (plan[p].size() != 0) begin
          if (plan[p][0].gap != 0) begin
            plan[p][0].gap--;
          end else begin
            plan_t next;
            next = plan[p].pop_front();
            sample[p].valid       <= 1'b1;
            sample[p].entry.code  <= next.code;
            sample[p].entry.value <= next.value[HistLatencyWidth-1:0];
            sent[p].push_back('{next.code, next.value, $realtime + PortPeriod});
          end
        end
      end
    end
  end

  function automatic plan_t random_entry(int unsigned port, int unsigned gap);
    plan_t e;
    int unsigned pick = $urandom_range(0, 99);
    e.gap = gap;
    e.code = HistBinned;
    if (pick < 8) e.code = elt_hist_code_e'($urandom_range(1, 4));
    if (pick < 12 && e.code == HistBinned) e.value = 32'(HistLatencyMax);
    else if (pick < 20) e.value = $urandom_range(0, 32'(HistLatencyMax));
    else if (pick < 30 && base[port] > 0) e.value = $urandom_range(0, base[port] - 1);
    else e.value = base[port] + $urandom_range(0, (64 << shift[port]));
    return e;
  endfunction

  task automatic wait_idle();
    bit busy;
    do begin
      busy = 0;
      for (int p = 0; p < NumPorts; p++) if (plan[p].size() != 0) busy = 1;
      @(posedge clk);
    end while (busy);
    repeat (40) @(posedge clk);
  endtask

  // Read a whole bank back to back, checking the address steps
  task automatic read_bank(input bit bank, output bank_words_t words);
    logic [31:0] data;
    write_reg(AddrAddr, {19'b0, bank, 12'b0});
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < Words; i++) begin
        read_reg(AddrData, data);
        words[p][i] = data;
      end
    end
    read_reg(AddrAddr, data);
    check(data == {19'b0, bank, 12'b0}, $sformatf("HIST_ADDR 0x%08h after a full bank read", data));
  endtask

  task automatic status(output logic [31:0] value);
    read_reg(AddrStatus, value);
  endtask

  task automatic clear_frozen();
    logic [31:0] value;
    write_reg(AddrCmd, 32'h2);
    do status(value); while (value & StatusClearing);
    check((value & StatusClearDone) != 0 && (value & StatusReady) != 0,
          $sformatf("clear did not finish cleanly, HIST_STATUS 0x%08h", value));
    write_reg(AddrStatus, StatusClearDone);
  endtask

  // Swap, then check the newly frozen bank against the model. The split of
  // each port's entries between the banks is found from the counts and then
  // held against the time of the swap.
  task automatic swap_and_check(input string what);
    logic [31:0] value;
    bank_words_t words;
    realtime     swap_time;
    write_reg(AddrStatus, 32'h7);
    apb_start(1'b1, AddrCmd, 32'h1);
    @(posedge clk);
    swap_time = $realtime;
    drive.penable = 1'b1;
    @(posedge clk);
    drive.psel    = 1'b0;
    drive.penable = 1'b0;
    status(value);
    check((value & StatusRefused) == 0 && ((value & StatusActive) != 0) != active_bank,
          $sformatf("%s: swap not taken, HIST_STATUS 0x%08h", what, value));
    active_bank = !active_bank;
    write_reg(AddrStatus, StatusSwapDone);
    read_bank(!active_bank, words);
    for (int p = 0; p < NumPorts; p++) begin
      logic [31:0] expected[Words];
      int unsigned total = words[p][64] + words[p][69] + words[p][70] + words[p][71] + words[p][72];
      longint      lost = words[p][73];
      int unsigned last = taken[p];
      while (last < sent[p].size() && (total != 0 || lost > 0)) begin
        if (sent[p][last].code == HistLost) lost -= sent[p][last].value;
        else total--;
        last++;
      end
      check(total == 0 && lost == 0, $sformatf("%s: port %0d bank does not split the entries sent", what, p));
      expect_words(p, taken[p], last, expected);
      for (int i = 0; i < Words; i++) begin
        check(words[p][i] === expected[i], $sformatf("%s: port %0d word %0d is 0x%08h, expected 0x%08h",
                                                   what, p, i, words[p][i], expected[i]));
      end
      for (int unsigned i = taken[p]; i < sent[p].size(); i++) begin
        if (i < last) begin
          check(sent[p][i].written < swap_time, $sformatf("%s: port %0d entry %0d written at %0t after the swap at %0t is in the old bank",
                what, p, i, sent[p][i].written, swap_time));
        end else begin
          check(sent[p][i].written > swap_time - SwapBound,
                $sformatf("%s: port %0d entry %0d written at %0t missed the swap at %0t",
                          what, p, i, sent[p][i].written, swap_time));
        end
      end
      taken[p] = last;
    end
  endtask

  task automatic setup(input bit random_settings);
    for (int p = 0; p < NumPorts; p++) begin
      base[p]  = random_settings ? $urandom_range(0, 4000) : 1000;
      shift[p] = random_settings ? $urandom_range(0, 6) : 2;
      write_reg('h620 + 8 * p, base[p]);
      write_reg('h624 + 8 * p, shift[p]);
    end
    write_reg(AddrCtrl, 32'h1);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_init();
    logic [31:0] value;
    do status(value); while (value & StatusInit);
    check((value & 32'hF00) == StatusReady, $sformatf("HIST_STATUS 0x%08h after the reset clear", value));
    active_bank = 0;
  endtask

  // One bin row hit in consecutive cycles. Bursts of four per port fill the
  // crossings exactly, and one to four ports busy give read-after-write
  // distances of one to four on the same rows.
  task automatic test_raw();
    setup(0);
    for (int ports = 1; ports <= NumPorts; ports++) begin
      for (int round = 0; round < 6; round++) begin
        for (int p = 0; p < ports; p++) begin
          for (int i = 0; i < 4; i++) begin
            plan_t e;
            e.gap = (i == 0) ? 12 : 0;
            e.code = HistBinned;
            // Bins 5 and 6 share a row, bin 5 taken twice as often
            e.value = base[p] + (((i % 3) == 2) ? 5 << shift[p] : 4 << shift[p]) + round;
            if (round == 5 && i == 3) e.code = HistTriggerLate;
            plan[p].push_back(e);
          end
        end
        wait_idle();
      end
      swap_and_check($sformatf("raw %0d ports", ports));
      clear_frozen();
    end
  endtask

  // Swaps and clears at random points while the plans run, then a last swap
  // once they are done, after which every entry sent must have been found
  task automatic swap_rounds(input string what, input int rounds, input int shortest,
                             input int longest);
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(shortest, longest)) @(posedge clk);
      swap_and_check($sformatf("%s %0d", what, round));
      clear_frozen();
    end
    wait_idle();
    swap_and_check({what, " after load"});
    for (int p = 0; p < NumPorts; p++) begin
      check(taken[p] == sent[p].size(), $sformatf("port %0d: %0d of %0d entries found", p, taken[p], sent[p].size()));
    end
  endtask

  // Swaps and clears at random points of steady traffic from every port
  task automatic test_swap_load();
    setup(1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 400; i++) plan[p].push_back(random_entry(p, $urandom_range(5, 14)));
    end
    swap_rounds("swap under load", 8, 50, 400);
  endtask

  // A swap during a clear, or before one, is refused and changes nothing,
  // and the bank being cleared reads 0
  task automatic test_refused();
    logic [31:0] value;
    bank_words_t words;
    setup(0);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 30; i++) plan[p].push_back(random_entry(p, $urandom_range(5, 14)));
    end
    wait_idle();
    swap_and_check("first swap");
    write_reg(AddrIntEn, StatusRefused);
    check(!irq, "irq high with no event enabled");

    // No clear yet
    write_reg(AddrCmd, 32'h1);
    status(value);
    check((value & StatusRefused) != 0 && ((value & StatusActive) != 0) == active_bank,
          $sformatf("swap onto a dirty bank not refused, HIST_STATUS 0x%08h", value));
    check(irq, "irq low with SWAP_REFUSED enabled and set");
    write_reg(AddrStatus, StatusRefused);
    @(negedge clk);
    check(irq, "irq low in the cycle SWAP_REFUSED was cleared");
    @(negedge clk);
    check(!irq, "irq high a cycle after SWAP_REFUSED was cleared");

    // During a clear, with reads of the clearing bank
    write_reg(AddrCmd, 32'h2);
    write_reg(AddrCmd, 32'h1);
    status(value);
    check((value & (StatusRefused | StatusClearing)) == (StatusRefused | StatusClearing) &&
          ((value & StatusActive) != 0) == active_bank,
          $sformatf("swap during a clear not refused, HIST_STATUS 0x%08h", value));
    // Port 3's bin rows are the last the clear reaches
    write_reg(AddrAddr, {19'b0, !active_bank, 12'b0} | 32'h180);
    for (int i = 0; i < 20; i++) begin
      read_reg(AddrData, value);
      check(value == 0, $sformatf("read of the clearing bank gave 0x%08h", value));
    end
    read_reg(AddrAddr, value);
    check(value == ({19'b0, !active_bank, 12'b0} | 32'h194),
          $sformatf("HIST_ADDR 0x%08h after reads of the clearing bank", value));

    // SWAP and CLEAR together: the clear runs and the swap is refused
    do status(value); while (value & StatusClearing);
    write_reg(AddrStatus, 32'h7);
    write_reg(AddrCmd, 32'h3);
    status(value);
    check((value & (StatusRefused | StatusClearing)) == (StatusRefused | StatusClearing),
          $sformatf("SWAP with CLEAR gave HIST_STATUS 0x%08h", value));
    do status(value); while (value & StatusClearing);

    // Reads of the active bank give 0
    read_bank(active_bank, words);
    foreach (words[p, i]) check(words[p][i] == 0, "read of the active bank not 0");
    swap_and_check("swap after the clear");
  endtask

  // Core reset under traffic: both banks are cleared first, and entries taken
  // meanwhile are counted in INIT_DROPPED
  task automatic test_reset();
    logic [31:0] value;
    bank_words_t words;
    int unsigned dropped;
    setup(1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 200; i++) plan[p].push_back(random_entry(p, $urandom_range(5, 14)));
    end
    repeat (300) @(posedge clk);
    reset_dut();
    for (int p = 0; p < NumPorts; p++) plan[p].delete();
    status(value);
    check(value == (StatusInit | StatusClearing), $sformatf("HIST_STATUS 0x%08h after the reset", value));
    write_reg(AddrCtrl, 32'h1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 3; i++) plan[p].push_back('{code: HistBinned, value: 100, gap: 2});
    end
    read_reg(AddrData, value);
    check(value == 0, $sformatf("read during the reset clear gave 0x%08h", value));
    write_reg(AddrCmd, 32'h1);
    status(value);
    check((value & StatusRefused) != 0, "swap during the reset clear not refused");
    wait_init();
    read_reg(AddrStatus, value);
    dropped = value[23:16];
    check(dropped == 3 * NumPorts, $sformatf("INIT_DROPPED %0d, expected %0d", dropped, 3 * NumPorts));
    read_bank(1'b1, words);
    foreach (words[p, i]) check(words[p][i] == 0, $sformatf("bank 1 word %0d of port %0d not cleared", i, p));
    for (int p = 0; p < NumPorts; p++) begin
      sent[p].delete();
      taken[p] = 0;
    end
    setup(1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 40; i++) plan[p].push_back(random_entry(p, $urandom_range(5, 14)));
    end
    wait_idle();
    swap_and_check("swap after the reset");
  endtask

  // Counters and the sum saturate. Rows of port 0 are loaded close to the top
  // of the active bank through the register file model, then filled.
  task automatic test_saturate();
    localparam int unsigned StatRowBits = 152;
    localparam logic [63:0] SumStart = 64'hFFFF_FFFF_C000_0000;
    logic [StatRowBits-1:0] row;
    logic [31:0] start[Words];
    logic [31:0] expected[Words];
    logic [31:0] data;
    longint unsigned sum;
    bank_words_t words;
    setup(0);
    foreach (start[i]) start[i] = '0;
    start[63] = 32'hFFFF_FFF8;
    start[64] = 32'hFFFF_FFF0;
    start[65] = 32'd500;
    start[66] = 32'd600;
    start[67] = SumStart[31:0];
    start[68] = SumStart[63:32];
    start[69] = 32'hFFFF_FFFA;
    row = '0;
    row[31:0] = start[64];
    row[59:32] = start[65][27:0];
    row[87:60] = start[66][27:0];
    row[151:88] = SumStart;
    dut.g_bank[0].u_stats.memory[0] = row;
    dut.g_bank[0].u_stats.memory[1] = {120'b0, start[69]};
    dut.g_bank[0].u_bins.memory[31] = {start[63], 32'b0};
    for (int i = 0; i < 20; i++) plan[0].push_back('{code: HistBinned, value: 32'(HistLatencyMax), gap: 3});
    for (int i = 0; i < 10; i++) plan[0].push_back('{code: HistEpochMismatch, value: 7, gap: 3});
    wait_idle();
    write_reg(AddrCmd, 32'h1);
    read_bank(1'b0, words);
    expected = start;
    sum = SumStart;
    foreach (sent[0][i]) begin
      if (sent[0][i].code == HistBinned) begin
        expected[63] = add32(expected[63], 1);
        expected[64] = add32(expected[64], 1);
        expected[66] = sent[0][i].value;
        sum = (sum > 64'hFFFF_FFFF_FFFF_FFFF - sent[0][i].value) ? 64'hFFFF_FFFF_FFFF_FFFF : sum + sent[0][i].value;
      end else begin
        expected[69] = add32(expected[69], 1);
      end
    end
    expected[67] = sum[31:0];
    expected[68] = sum[63:32];
    check(expected[64] == 32'hFFFF_FFFF && sum == 64'hFFFF_FFFF_FFFF_FFFF, "saturation not reached by the model");
    for (int i = 0; i < Words; i++) begin
      check(words[0][i] === expected[i], $sformatf("saturate: word %0d is 0x%08h, expected 0x%08h",
                                                 i, words[0][i], expected[i]));
    end
  endtask

  // Crossings overrun: every sample is binned, counted or counted lost
  task automatic test_loss();
    bank_words_t words;
    longint unsigned total[NumPorts];
    logic [31:0] value;
    setup(1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 300; i++) plan[p].push_back(random_entry(p, (i % 50 == 0) ? 30 : 0));
    end
    wait_idle();
    write_reg(AddrCmd, 32'h1);
    read_bank(1'b0, words);
    for (int p = 0; p < NumPorts; p++) begin
      total[p] = 0;
      for (int i = 64; i <= 73; i++) if (i == 64 || i >= 69) total[p] += words[p][i];
      check(words[p][73] != 0, $sformatf("port %0d lost nothing at four samples a port cycle", p));
      check(total[p] == sent[p].size(), $sformatf("port %0d: %0d entries counted of %0d sent",
                                                  p, total[p], sent[p].size()));
    end
    status(value);
  endtask

  // Bursts of entries of one port, taken in consecutive core cycles, so each
  // reads the rows the one before it writes. Each burst runs up or down in
  // value and is binned, counted by one cause or sent as loss entries, and
  // swaps fall at random among the bursts.
  task automatic test_back_to_back();
    setup(1);
    for (int p = 0; p < NumPorts; p++) begin
      for (int burst = 0; burst < 80; burst++) begin
        int unsigned    start = base[p] + $urandom_range(0, 64 << shift[p]);
        int unsigned    step = $urandom_range(0, 2 << shift[p]);
        bit             down = 1'($urandom_range(0, 1));
        int unsigned    pick = $urandom_range(0, 99);
        elt_hist_code_e code = HistBinned;
        if (pick < 15) code = elt_hist_code_e'($urandom_range(1, 4));
        else if (pick < 25) code = HistLost;
        for (int i = 0; i < 4; i++) begin
          plan_t e;
          e.gap   = (i == 0) ? $urandom_range(24, 80) : 0;
          e.code  = code;
          e.value = start + (down ? 3 - i : i) * step;
          if (code == HistLost) e.value = $urandom_range(1, 65535);
          plan[p].push_back(e);
        end
      end
    end
    swap_rounds("back to back", 30, 20, 200);
  endtask

  // Samples and losses of a port in a bank read back
  function automatic longint unsigned taken_words(bank_words_t words, int unsigned port);
    return longint'(words[port][64]) + words[port][69] + words[port][70] + words[port][71] +
        words[port][72];
  endfunction

  // Every port sends without a break, so its count of losses not yet sent
  // saturates, and the one loss entry at the end carries 65,535. Port 0's
  // LOST word starts close to its own limit and saturates as well.
  task automatic test_loss_saturate();
    localparam int unsigned Samples = 90000;
    localparam int unsigned LossLimit = 65535;
    localparam logic [31:0] LostStart = 32'hFFFF_FFF0;
    localparam int unsigned LostRow = 5;
    bank_words_t     words;
    longint unsigned lost;
    longint unsigned expected;
    setup(1);
    dut.g_bank[0].u_stats.memory[LostRow] = {120'b0, LostStart};
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < Samples; i++) plan[p].push_back(random_entry(p, 0));
    end
    wait_idle();
    write_reg(AddrCmd, 32'h1);
    read_bank(1'b0, words);
    for (int p = 0; p < NumPorts; p++) begin
      lost = sent[p].size() - taken_words(words, p);
      check(lost > LossLimit, $sformatf("port %0d lost only %0d samples", p, lost));
      expected = (lost > LossLimit) ? LossLimit : lost;
      if (p == 0) expected = add32(LostStart, expected);
      check(words[p][73] == expected, $sformatf("port %0d: LOST 0x%08h after %0d losses, expected 0x%08h",
                                                p, words[p][73], lost, expected));
    end
  endtask

  // Entries taken during the reset clear are counted in INIT_DROPPED, here
  // far more than it holds. Short breaks in the bursts let loss entries out.
  task automatic test_init_dropped();
    localparam int unsigned DroppedLimit = 255;
    logic [31:0]     value;
    bank_words_t     words;
    longint unsigned dropped;
    setup(0);
    reset_dut();
    for (int p = 0; p < NumPorts; p++) plan[p].delete();
    write_reg(AddrCtrl, 32'h1);
    for (int p = 0; p < NumPorts; p++) begin
      sent[p].delete();
      for (int i = 0; i < 400; i++) plan[p].push_back(random_entry(p, (i % 20 == 0) ? 5 : 0));
    end
    wait_init();
    wait_idle();
    write_reg(AddrCmd, 32'h1);
    read_bank(1'b0, words);
    dropped = 0;
    for (int p = 0; p < NumPorts; p++) begin
      dropped += sent[p].size() - taken_words(words, p) - words[p][73];
    end
    read_reg(AddrStatus, value);
    check(dropped > DroppedLimit, $sformatf("only %0d entries taken during the reset clear", dropped));
    check(value[23:16] == DroppedLimit, $sformatf("INIT_DROPPED %0d after %0d entries, expected %0d",
                                                  value[23:16], dropped, DroppedLimit));
  endtask

  // HIST_ADDR written one byte lane at a time: a lane that is off keeps its
  // fields, and the next HIST_DATA read steps from the merged address
  task automatic test_addr_lanes();
    localparam logic [31:0] AddrFields = 32'h11FF;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] data;
    logic [ 3:0] lanes;
    expected = 32'h1185;
    write_reg(AddrAddr, expected);
    for (int i = 0; i < 40; i++) begin
      data  = $urandom;
      lanes = 4'($urandom);
      if (i < 16) lanes = 4'(i);
      write_reg(AddrAddr, data, lanes);
      for (int b = 0; b < 4; b++) begin
        if (lanes[b]) expected[8*b+:8] = data[8*b+:8];
      end
      expected &= AddrFields;
      read_reg(AddrAddr, value);
      check(value == expected, $sformatf("HIST_ADDR 0x%08h after 0x%08h on lanes %04b, expected 0x%08h",
                                         value, data, lanes, expected));
      read_reg(AddrData, value);
      expected = (expected[6:0] >= 73) ? {expected[31:9], expected[8:7] + 2'd1, 7'd0} :
          expected + 1;
      read_reg(AddrAddr, value);
      check(value == expected, $sformatf("HIST_ADDR 0x%08h after a HIST_DATA read, expected 0x%08h",
                                         value, expected));
    end
  endtask

  initial begin
    string name;
    passed  = 0;
    failed  = 0;
    drive   = '0;
    rst_n   = 1'b0;
    for (int p = 0; p < NumPorts; p++) taken[p] = 0;
    if (!$value$plusargs("test=%s", name)) name = "raw";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_init();
    case (name)
      "raw": test_raw();
      "swap_load": test_swap_load();
      "refused": test_refused();
      "reset": test_reset();
      "loss": test_loss();
      "saturate": test_saturate();
      "back_to_back": test_back_to_back();
      "loss_saturate": test_loss_saturate();
      "init_dropped": test_init_dropped();
      "addr_lanes": test_addr_lanes();
      default: check(0, {"unknown test ", name});
    endcase
    repeat (10) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hist: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "tb_hist: timed out");
  end

endmodule
