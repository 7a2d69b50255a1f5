// Unit test of the log buffer and DMA against a host ring model
`timescale 1ns / 1fs

module tb_log_dma;
  import elt_pkg::*;

  localparam real ClockPeriod = 2.778;
  localparam longint unsigned FirstRingBase = 64'h0000_0001_FFFF_B000;
  localparam longint unsigned RingSpacing = 64'h0000_0000_0100_0000;
  localparam longint unsigned WritebackAddr = 64'h0000_0002_4000_0108;
  localparam int unsigned GuardBytes = 64;
  localparam int unsigned IrqSlack = 4;
  localparam int unsigned ErrorSlack = 4;

  typedef longint unsigned addr_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #(ClockPeriod / 2) clk = ~clk;

  // DUT ports
  elt_log_rec_t log_rec;
  logic log_ready;
  elt_axi_req_t axi_req;
  elt_axi_rsp_t axi_rsp;
  logic dma_enable;
  logic dma_restart;
  logic [AxiAddrWidth-1:0] ring_base;
  logic [4:0] ring_log2;
  logic [31:0] ring_read_ptr;
  logic [AxiAddrWidth-1:0] writeback_addr;
  logic [15:0] mod_count;
  logic [31:0] mod_timer;
  logic dma_running;
  logic dma_halted;
  logic [1:0] dma_error_resp;
  logic [AxiAddrWidth-1:0] dma_fail_addr;
  logic [31:0] ring_write_ptr;
  logic dma_irq;
  logic dma_error;

  elt_log_dma #(
    .Cfg(BuildCfg)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .log_rec       (log_rec),
    .log_ready     (log_ready),
    .axi_req       (axi_req),
    .axi_rsp       (axi_rsp),
    .dma_enable    (dma_enable),
    .dma_restart   (dma_restart),
    .ring_base     (ring_base),
    .ring_log2     (ring_log2),
    .ring_read_ptr (ring_read_ptr),
    .writeback_addr(writeback_addr),
    .mod_count     (mod_count),
    .mod_timer     (mod_timer),
    .dma_running   (dma_running),
    .dma_halted    (dma_halted),
    .dma_error_resp(dma_error_resp),
    .dma_fail_addr (dma_fail_addr),
    .ring_write_ptr(ring_write_ptr),
    .dma_irq       (dma_irq),
    .dma_error     (dma_error)
  );

  elt_axi_mem u_mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .axi_req(axi_req),
    .axi_rsp(axi_rsp)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", message);
    end
  endfunction

  // Cycle count, advanced by the monitor at every rising edge
  longint unsigned cycle = 0;
  localparam longint unsigned CycleBudget = 600_000;

  // Reference stream: every qword accepted by the DUT, in order
  longint unsigned expected_q[$];
  int unsigned sequence_number = 0;

  // Producer settings
  bit produce_on = 0;
  int unsigned records_left = 0;
  int unsigned rate_percent = 100;
  int unsigned long_percent = 50;
  int unsigned burst_cycles = 0;
  longint unsigned blocked_cycles = 0;
  longint unsigned ready_low_cycles = 0;

  // Consumer settings
  bit consume_on = 1;
  int unsigned consume_percent = 50;
  longint unsigned consumed_qwords = 0;
  longint unsigned mismatches = 0;

  // Ring of the current phase
  addr_t current_base;
  int unsigned current_log2;

  function automatic addr_t ring_size();
    return addr_t'(1) << current_log2;
  endfunction

  function automatic addr_t ring_addr(int unsigned pointer);
    return current_base + (addr_t'(pointer) & (ring_size() - 1));
  endfunction

  // Record producer, driven between clock edges
  always @(negedge clk) begin
    bit want;
    log_rec = '0;
    if (rst_n && produce_on && records_left != 0) begin
      if (burst_cycles != 0) begin
        want = 1;
        burst_cycles--;
      end else begin
        want = $urandom_range(99) < rate_percent;
      end
      if (!log_ready) ready_low_cycles++;
      if (want && !log_ready) blocked_cycles++;
      if (want && log_ready) begin
        longint unsigned q0;
        longint unsigned q1;
        q0 = {sequence_number, 16'h0000, 16'($urandom)};
        q1 = {sequence_number, 16'h0001, 16'($urandom)};
        log_rec.valid = 1'b1;
        log_rec.long_rec = $urandom_range(99) < long_percent;
        log_rec.data = {q1, q0};
        expected_q.push_back(q0);
        if (log_rec.long_rec) expected_q.push_back(q1);
        sequence_number++;
        records_left--;
      end
    end
  end

  // Host side: read the written-back pointer, consume and check ring bytes
  int unsigned host_ptr = 0;
  int unsigned read_ptr = 0;

  function automatic void update_frozen();
    // Bytes between the host read pointer and the written-back pointer must not change
    int unsigned length;
    addr_t first;
    addr_t last;
    length = host_ptr - read_ptr;
    u_mem.clear_frozen(0);
    u_mem.clear_frozen(1);
    if (length == 0) return;
    first = ring_addr(read_ptr);
    last  = ring_addr(host_ptr - 1);
    if (last >= first) begin
      u_mem.set_frozen(0, first, last);
    end else begin
      u_mem.set_frozen(0, first, current_base + ring_size() - 1);
      u_mem.set_frozen(1, current_base, last);
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned visible;
      visible = u_mem.read32(WritebackAddr);
      if (visible != host_ptr) begin
        if (visible - host_ptr > 32'h8000_0000) begin
          check(0, $sformatf("written-back pointer moved back from %0d to %0d", host_ptr, visible));
        end
        if (visible - read_ptr > ring_size()) begin
          check(0, $sformatf("written-back pointer %0d passes the ring from %0d", visible, read_ptr
                ));
        end
        host_ptr = visible;
        update_frozen();
      end
      if (consume_on && host_ptr != read_ptr && $urandom_range(99) < consume_percent) begin
        int unsigned take;
        take = (host_ptr - read_ptr) / 8;
        if (take > 64) take = $urandom_range(64, 1);
        for (int i = 0; i < take; i++) begin
          logic [63:0] value;
          for (int b = 0; b < 8; b++) begin
            value[8*b+:8] = u_mem.read8(ring_addr(read_ptr + b));
          end
          if (expected_q.size() == 0) begin
            mismatches++;
            check(0, $sformatf("ring holds data at %0d beyond the records sent", read_ptr));
          end else begin
            longint unsigned expected_value;
            expected_value = expected_q.pop_front();
            if (value != expected_value) begin
              mismatches++;
              if (mismatches < 10) begin
                check(0, $sformatf(
                      "ring at pointer %0d holds %016h, expected %016h",
                      read_ptr,
                      value,
                      expected_value
                      ));
              end
            end
          end
          read_ptr += 8;
          consumed_qwords++;
        end
        ring_read_ptr = read_ptr;
        update_frozen();
      end
    end
  end

  // Reference of the producer pointer and write-back order, from the AXI traffic
  typedef struct {
    addr_t       addr;
    bit          writeback;
    int unsigned answered_then;
  } aw_entry_t;

  typedef struct {
    int unsigned qwords;
    int unsigned value;
  } w_entry_t;

  aw_entry_t aw_list[$];
  w_entry_t w_list[$];
  int unsigned w_qwords = 0;
  int unsigned model_answered = 0;
  bit model_halted = 0;
  bit restart_requested = 0;
  addr_t model_fail_addr;
  logic [1:0] model_fail_resp;
  longint unsigned model_fail_cycle = 0;
  int unsigned model_errors = 0;
  int unsigned dut_errors = 0;
  int unsigned writeback_count = 0;

  // Interrupt reference
  int unsigned irq_done = 0;
  int unsigned irq_signalled = 0;
  longint unsigned irq_timer_start = 0;
  longint unsigned expected_irq[$];
  int unsigned irq_matched = 0;
  int unsigned irq_count = 0;
  longint unsigned irq_grace_end = 0;

  function automatic addr_t writeback_beat();
    return WritebackAddr & ~addr_t'(15);
  endfunction

  bit aw_was_valid = 0;
  bit aw_was_taken = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      bit writeback_okay;
      int unsigned writeback_value_seen;
      bit pending_before;
      writeback_okay = 0;

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_entry_t entry;
        entry.addr = axi_req.aw.addr;
        entry.writeback = axi_req.aw.addr == writeback_beat();
        entry.answered_then = model_answered;
        aw_list.push_back(entry);
      end
      // A burst presented after the halt took effect
      if (axi_req.aw_valid && (!aw_was_valid || aw_was_taken) && model_halted) begin
        check(cycle <= model_fail_cycle + 1, "burst issued while halted");
      end
      aw_was_valid = axi_req.aw_valid;
      aw_was_taken = axi_req.aw_valid && axi_rsp.aw_ready;

      if (axi_req.w_valid && axi_rsp.w_ready) begin
        for (int q = 0; q < 2; q++) begin
          if (axi_req.w.strb[8*q+:8] == 8'hFF) w_qwords++;
        end
        if (axi_req.w.last) begin
          w_entry_t entry;
          entry.qwords = w_qwords;
          entry.value  = axi_req.w.data[32*WritebackAddr[3:2]+:32];
          w_list.push_back(entry);
          w_qwords = 0;
        end
      end

      if (axi_rsp.b_valid && axi_req.b_ready) begin
        if (aw_list.size() == 0 || w_list.size() == 0) begin
          check(0, "response without a complete burst");
        end else begin
          aw_entry_t aw_entry;
          w_entry_t w_entry;
          bit okay;
          aw_entry = aw_list.pop_front();
          w_entry = w_list.pop_front();
          okay = !axi_rsp.b_resp[1];
          if (aw_entry.writeback) begin
            check(w_entry.value <= aw_entry.answered_then, $sformatf(
                  "write-back of %0d before the data were answered (%0d)",
                  w_entry.value,
                  aw_entry.answered_then
                  ));
            if (okay) begin
              writeback_okay = 1;
              writeback_value_seen = w_entry.value;
              writeback_count++;
            end
          end else if (okay && !model_halted) begin
            model_answered += 8 * w_entry.qwords;
          end
          if (!okay && !model_halted) begin
            model_halted = 1;
            model_fail_addr = aw_entry.addr;
            model_fail_resp = axi_rsp.b_resp;
            model_fail_cycle = cycle;
            model_errors++;
          end
        end
      end

      if (restart_requested && model_halted && aw_list.size() == 0 && !axi_req.aw_valid) begin
        model_halted = 0;
        restart_requested = 0;
      end

      // Interrupt moderation as specified
      pending_before = irq_done != irq_signalled;
      if ((mod_count != 0 && pending_before && irq_done - irq_signalled >= 8 * mod_count) ||
          (mod_timer != 0 && pending_before && cycle - irq_timer_start >= mod_timer)) begin
        expected_irq.push_back(cycle);
        irq_signalled = writeback_okay ? writeback_value_seen : irq_done;
        if (writeback_okay) irq_done = writeback_value_seen;
      end else if (writeback_okay) begin
        irq_done = writeback_value_seen;
        if (!pending_before) irq_timer_start = cycle;
      end
    end
  end

  // Output checks between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (ring_write_ptr != model_answered) begin
        check(0, $sformatf("producer pointer %0d, reference %0d", ring_write_ptr, model_answered));
      end

      // Around a change of the moderation settings either outcome is accepted
      if (dma_irq) begin
        irq_count++;
        if (expected_irq.size() != 0 && expected_irq[0] <= cycle) begin
          void'(expected_irq.pop_front());
          irq_matched++;
        end else if (cycle > irq_grace_end) begin
          check(0, $sformatf("unexpected interrupt at cycle %0d", cycle));
        end
      end
      if (expected_irq.size() != 0 && expected_irq[0] + IrqSlack < cycle) begin
        check(expected_irq[0] <= irq_grace_end, $sformatf(
              "interrupt expected at cycle %0d missing", expected_irq[0]));
        void'(expected_irq.pop_front());
      end

      if (dma_error) begin
        dut_errors++;
        check(model_errors == dut_errors, "error pulse without a failed burst");
        check(cycle - model_fail_cycle <= ErrorSlack, "error pulse late");
        check(dma_fail_addr == model_fail_addr, $sformatf(
              "fail address %h, expected %h", dma_fail_addr, model_fail_addr));
        check(dma_error_resp == model_fail_resp, "error response code");
        check(dma_halted && !dma_running, "halted after an error");
      end
      if (model_errors > dut_errors && cycle - model_fail_cycle > ErrorSlack) begin
        check(0, "failed burst without an error pulse");
        dut_errors = model_errors;
      end
    end
  end

  // Phase helpers
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The programmed size may lie outside 12 to 30, which the DUT clamps
  task automatic setup_ring(int unsigned index, int unsigned log2, int unsigned programmed = log2);
    current_base = FirstRingBase + addr_t'(index) * RingSpacing;
    current_log2 = log2;
    @(negedge clk);
    ring_base = current_base;
    ring_log2 = 5'(programmed);
    u_mem.set_window(0, current_base, current_base + ring_size() - 1);
    u_mem.set_window(1, WritebackAddr, WritebackAddr + 3);
  endtask

  task automatic send(int unsigned records, int unsigned rate, int unsigned long_share);
    rate_percent = rate;
    long_percent = long_share;
    records_left = records;
    produce_on   = 1;
  endtask

  task automatic wait_sent(longint unsigned limit);
    longint unsigned start = cycle;
    while (records_left != 0 && cycle - start < limit) @(posedge clk);
    check(records_left == 0, "records not all sent in time");
  endtask

  task automatic drain(string name, longint unsigned limit = 200000);
    longint unsigned start = cycle;
    wait_sent(limit);
    while ((expected_q.size() != 0 || read_ptr != host_ptr || aw_list.size() != 0) &&
           cycle - start < limit) begin
      @(posedge clk);
    end
    wait_cycles(8);
    check(expected_q.size() == 0, $sformatf(
          "%s: %0d qwords never reached the host", name, expected_q.size()));
    check(host_ptr == ring_write_ptr, $sformatf("%s: written-back pointer behind", name));
    check(u_mem.written_in(current_base - GuardBytes, current_base - 1) == 0, $sformatf(
          "%s: guard below the ring written", name));
    check(u_mem.written_in(current_base + ring_size(), current_base + ring_size() + GuardBytes - 1
          ) == 0, $sformatf("%s: guard above the ring written", name));
    $display("%0t %s: done, pointer %0d, %0d records so far, %0d blocked cycles", $time, name,
             host_ptr, sequence_number, blocked_cycles);
  endtask

  task automatic set_moderation(int unsigned count, int unsigned timer);
    @(negedge clk);
    mod_count = 16'(count);
    mod_timer = timer;
    irq_grace_end = cycle + 2 * IrqSlack;
  endtask

  task automatic pulse_restart();
    @(negedge clk);
    dma_restart = 1'b1;
    restart_requested = 1;
    @(negedge clk);
    dma_restart = 1'b0;
  endtask

  task automatic wait_halted(longint unsigned limit);
    longint unsigned start = cycle;
    while (!dma_halted && cycle - start < limit) @(posedge clk);
    check(dma_halted, "channel did not halt on the error range");
  endtask

  task automatic reset_reference();
    expected_q.delete();
    aw_list.delete();
    w_list.delete();
    w_qwords = 0;
    model_answered = 0;
    model_halted = 0;
    restart_requested = 0;
    host_ptr = 0;
    read_ptr = 0;
    ring_read_ptr = 0;
    irq_done = 0;
    irq_signalled = 0;
    expected_irq.delete();
    model_errors = 0;
    dut_errors   = 0;
    u_mem.clear_frozen(0);
    u_mem.clear_frozen(1);
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    rst_n = 1'b0;
    log_rec = '0;
    dma_enable = 1'b0;
    dma_restart = 1'b0;
    ring_base = '0;
    ring_log2 = 5'd12;
    ring_read_ptr = '0;
    writeback_addr = WritebackAddr;
    mod_count = '0;
    mod_timer = '0;
    current_base = FirstRingBase;
    current_log2 = 12;
    wait_cycles(5);
    #(ClockPeriod / 3) rst_n = 1'b1;

    // Outputs idle straight out of reset
    @(negedge clk);
    check(!axi_req.aw_valid && !axi_req.w_valid, "AXI idle in the first cycle after reset");
    check(!dma_running && !dma_halted && ring_write_ptr == 0, "status cleared by reset");
    @(negedge clk);
    check(log_ready, "log_ready in the second cycle after reset");

    // Small ring, full rate, many wraps, consumer keeps up
    setup_ring(0, 12);
    dma_enable = 1'b1;
    consume_percent = 60;
    send(6000, 100, 50);
    drain("full rate, 4 KB ring");

    // Tails: sparse records leave partial words and beats
    send(300, 2, 50);
    drain("sparse records");
    for (int i = 0; i < 40; i++) begin
      send($urandom_range(3, 1), 100, $urandom_range(100));
      drain("single tails", 5000);
    end

    // Sizes outside the range are clamped
    setup_ring(3, 12, 3);
    send(1500, 100, 50);
    drain("ring size clamped up");
    setup_ring(4, 30, 31);
    send(1500, 100, 50);
    drain("ring size clamped down");
    setup_ring(0, 12);

    // Ring full: the host stops reading, then resumes
    consume_on = 0;
    send(3000, 100, 70);
    wait_cycles(6000);
    check(host_ptr - read_ptr == ring_size(), "ring filled up while the host was away");
    check(ready_low_cycles != 0, "log_ready dropped with the ring full");
    consume_on = 1;
    drain("ring full");

    // Target load: 2 us latency, 30% stall, 64 KB ring, average near 7.5 bytes a cycle
    setup_ring(1, 16);
    u_mem.set_latency(720);
    u_mem.set_stall(30);
    u_mem.clear_stats();
    consume_percent = 80;
    blocked_cycles  = 0;
    for (int i = 0; i < 20; i++) begin
      burst_cycles = 200;
      send(1200, 62, 50);
      wait_sent(100000);
    end
    drain("target load");
    check(blocked_cycles == 0, $sformatf("target load blocked for %0d cycles", blocked_cycles));
    check(u_mem.max_outstanding > 4, $sformatf("only %0d bursts in flight", u_mem.max_outstanding));
    $display("target load: %0d bursts, up to %0d outstanding", u_mem.bursts, u_mem.max_outstanding);

    // Moderation by count
    u_mem.set_latency(60);
    set_moderation(64, 0);
    send(4000, 60, 50);
    drain("moderation by count");
    check(irq_matched > 10, "interrupts by count");

    // Moderation by timer, slow trickle
    u_mem.set_latency(20);
    u_mem.set_stall(10);
    set_moderation(0, 500);
    irq_matched = 0;
    send(400, 3, 50);
    drain("moderation by timer");
    check(irq_matched > 5, "interrupts by timer");
    set_moderation(0, 0);

    // SLVERR on a data range, restart once every response is in
    setup_ring(2, 12);
    u_mem.set_latency(100);
    u_mem.set_stall(30);
    u_mem.set_error(0, current_base + 'h400, current_base + 'h40F, AxiRespSlvErr);
    send(3000, 100, 50);
    wait_halted(50000);
    wait_cycles(300);
    u_mem.clear_error(0);
    while (u_mem.outstanding() != 0) @(posedge clk);
    wait_cycles(20);
    pulse_restart();
    drain("SLVERR and restart");

    // DECERR, restart requested while responses are still out
    u_mem.set_error(0, current_base + 'hA08, current_base + 'hA08, AxiRespDecErr);
    send(3000, 100, 30);
    wait_halted(50000);
    u_mem.clear_error(0);
    pulse_restart();
    drain("DECERR and early restart");

    // Failed write-back
    u_mem.set_error(1, WritebackAddr, WritebackAddr + 3, AxiRespSlvErr);
    send(500, 100, 50);
    wait_halted(50000);
    u_mem.clear_error(1);
    wait_cycles(200);
    pulse_restart();
    drain("write-back error");
    check(model_errors == dut_errors, "every error reported once");

    // Enable low: outstanding bursts finish, nothing new is issued
    send(4000, 100, 50);
    wait_cycles(300);
    @(negedge clk);
    dma_enable = 1'b0;
    wait_cycles(3);
    begin
      int unsigned issued;
      bit aw_pending;
      aw_pending = axi_req.aw_valid;
      issued = u_mem.bursts;
      wait_cycles(3000);
      check(u_mem.bursts <= issued + (aw_pending ? 1 : 0), "no burst issued while disabled");
      check(!dma_running, "not running while disabled");
      check(!log_ready, "buffer filled while disabled");
    end
    @(negedge clk);
    dma_enable = 1'b1;
    drain("disable and enable");

    // Core reset in mid-traffic, then records from the first cycle log_ready allows
    send(5000, 100, 50);
    wait_cycles($urandom_range(2000, 500));
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    produce_on = 0;
    records_left = 0;
    wait_cycles(4);
    reset_reference();
    u_mem.clear_memory();
    #(ClockPeriod / 3);
    rst_n = 1'b1;
    @(negedge clk);
    check(!axi_req.aw_valid && !axi_req.w_valid && !axi_rsp.b_valid,
          "AXI idle after the core reset");
    check(ring_write_ptr == 0 && !dma_halted, "pointers cleared by the core reset");
    send(3000, 100, 50);
    drain("core reset in traffic");

    wait_cycles(100);
    check(u_mem.alerts == 0, $sformatf("%0d memory model alerts", u_mem.alerts));
    check(expected_irq.size() == 0, "interrupts still expected at the end");
    check(mismatches == 0, $sformatf("%0d ring mismatches", mismatches));
    $display("%0d records, %0d qwords checked, %0d write-backs, %0d interrupts", sequence_number,
             consumed_qwords, writeback_count, irq_count);
    $display("%0d cycles of a budget of %0d", cycle, CycleBudget);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_log_dma failed");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > CycleBudget) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_log_dma still running after %0d cycles", CycleBudget);
    end
  end

  initial begin
    #(ClockPeriod * 3_000_000);
    $fatal(1, "tb_log_dma timed out");
  end

endmodule
