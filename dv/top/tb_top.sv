`timescale 1ns / 1fs
// Top-level testbench of elt_tsu
module tb_top;
  import elt_pkg::*;
  import elt_tb_pkg::*;

  localparam elt_cfg_t Cfg = BuildCfg;
  localparam int NumPorts = Cfg.NumPorts;
  localparam real CoreMhz = 360.0;
  localparam real PortMhz = 390.625;

  // Ring placement, above 4 GB
  localparam longint unsigned RingBase = 64'h0000_0001_2340_0000;
  localparam longint unsigned WbAddr = 64'h0000_0001_233F_F040;
  localparam int GuardBytes = 64;
  localparam bit [7:0] GuardByte = 8'hEE;
  localparam bit [7:0] PoisonByte = 8'hA5;

  logic                               clk;
  logic                               rst_n;
  logic                [NumPorts-1:0] port_clk;
  logic                [NumPorts-1:0] port_rst_n;
  elt_apb_req_t                       apb_req;
  elt_apb_rsp_t                       apb_rsp;
  logic                               irq;
  elt_axi_req_t                       axi_req;
  elt_axi_rsp_t                       axi_rsp;
  logic                               ref_in;
  logic                               pps_out;
  elt_axis_tx_t        [NumPorts-1:0] tx_client;
  logic                [NumPorts-1:0] tx_client_ready;
  elt_axis_tx_t        [NumPorts-1:0] tx_mac;
  logic                [NumPorts-1:0] tx_mac_ready;
  elt_decision_t       [NumPorts-1:0] decision;
  elt_axis_rx_t        [NumPorts-1:0] rx_mac;
  elt_axis_rx_client_t [NumPorts-1:0] rx_client;
  logic                [NumPorts-1:0] sof_next;

  // Outside world
  elt_osc #(
      .FreqMhz(CoreMhz),
      .StartNs(0.5)
  ) u_core_osc (
      .clk(clk)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    elt_osc #(
        .FreqMhz(PortMhz),
        .StartNs(0.37 + 0.61 * p)
    ) u_osc (
        .clk(port_clk[p])
    );

    elt_order_engine #(
        .Port(p)
    ) u_engine (
        .clk            (port_clk[p]),
        .rst_n          (port_rst_n[p]),
        .tx_client      (tx_client[p]),
        .tx_client_ready(tx_client_ready[p]),
        .decision       (decision[p]),
        .mac_sof_next   (sof_next[p])
    );

    elt_mac_tx_sink #(
        .Port(p)
    ) u_tx_sink (
        .clk         (port_clk[p]),
        .rst_n       (port_rst_n[p]),
        .tx_mac      (tx_mac[p]),
        .tx_mac_ready(tx_mac_ready[p]),
        .sof_next    (sof_next[p])
    );

    elt_mac_rx_source #(
        .Port(p)
    ) u_rx_source (
        .clk      (port_clk[p]),
        .rst_n    (port_rst_n[p] | rx_mac_free[p]),
        .rx_mac   (rx_mac[p]),
        .rx_client(rx_client[p])
    );
  end

  elt_ref_source u_ref (.ref_out(ref_in));

  elt_apb_master u_apb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (apb_req),
      .rsp  (apb_rsp)
  );

  elt_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  // Failing burst address, for FAIL_ADDR
  longint unsigned aw_addresses[$];
  bit              fail_seen;
  longint unsigned fail_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addresses.delete();
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_addresses.push_back(axi_req.aw.addr);
        check(axi_req.aw.id == 0, $sformatf(
              "burst at %h with ID %0d", axi_req.aw.addr, axi_req.aw.id));
        check(axi_req.aw.len < 64, $sformatf(
              "burst at %h with %0d beats", axi_req.aw.addr, axi_req.aw.len + 1));
      end
      if (axi_rsp.b_valid && axi_req.b_ready && aw_addresses.size() > 0) begin
        if (axi_rsp.b_resp[1] && !fail_seen) begin
          fail_seen = 1;
          fail_addr = aw_addresses[0];
        end
        void'(aw_addresses.pop_front());
      end
    end
  end

  // Design
  elt_tsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .irq            (irq),
      .axi_req        (axi_req),
      .axi_rsp        (axi_rsp),
      .ref_in         (ref_in),
      .pps_out        (pps_out),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .tx_client      (tx_client),
      .tx_client_ready(tx_client_ready),
      .tx_mac         (tx_mac),
      .tx_mac_ready   (tx_mac_ready),
      .decision       (decision),
      .rx_mac         (rx_mac),
      .rx_client      (rx_client)
  );

  tb_cover #(
      .NumPorts(NumPorts)
  ) u_cover (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .axi_req     (axi_req),
      .axi_rsp     (axi_rsp),
      .port_clk    (port_clk),
      .port_rst_n  (port_rst_n),
      .tx_mac      (tx_mac),
      .tx_mac_ready(tx_mac_ready),
      .decision    (decision)
  );

  // ---------------------------------------------------------------------------
  // PHC model clock and irq checks
  // ---------------------------------------------------------------------------

  realtime core_rise;
  longint  core_cycle;
  longint  int_en_written_cycle;
  int      irq_checked_cycles;

  always @(posedge clk) begin
    core_rise = $realtime;
    core_cycle++;
  end

  always @(negedge clk) if (rst_n) phc.tick(core_rise);

  // With every enable off, irq must stay low in every cycle
  always @(posedge clk) begin
    if (regs != null && rst_n && core_cycle > int_en_written_cycle + 2) begin
      if (regs.mirror_of(RegIntEn) == 0) begin
        irq_checked_cycles++;
        check(irq === 1'b0, "irq is high with INT_EN all zero");
      end
    end
  end

  // Each STATUS read bounds irq around the read
  always @(posedge clk) begin
    if (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_req.pwrite &&
        apb_req.paddr == ApbAddrWidth'(RegStatus) && !apb_rsp.pslverr) begin
      automatic bit [31:0] enabled = apb_rsp.prdata & regs.mirror_of(RegIntEn);
      if (enabled == 0) begin
        check(irq === 1'b0, $sformatf(
              "irq high while STATUS %08h and INT_EN %08h give 0",
              apb_rsp.prdata,
              regs.mirror_of(
                  RegIntEn
              )
              ));
      end else begin
        fork
          begin
            @(posedge clk);
            check(irq === 1'b1, $sformatf(
                  "irq low after STATUS %08h with INT_EN %08h",
                  apb_rsp.prdata,
                  regs.mirror_of(
                      RegIntEn
                  )
                  ));
          end
        join_none
      end
    end
    if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        apb_req.paddr == ApbAddrWidth'(RegIntEn))
      int_en_written_cycle = core_cycle;
  end

  // ---------------------------------------------------------------------------
  // Reset behaviour at the ports
  // ---------------------------------------------------------------------------

  // From random state a flop held in reset only resets at its first edge
  bit core_started;
  bit [NumPorts-1:0] port_started;

  always @(posedge clk) core_started <= 1'b1;
  for (genvar p = 0; p < NumPorts; p++) begin : g_started
    always @(posedge port_clk[p]) port_started[p] <= 1'b1;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) core_started && !rst_n |-> !irq)
  else check(0, "irq high during the core reset");
  assert property (@(posedge clk) core_started && !rst_n |-> !apb_rsp.pready)
  else check(0, "pready high during the core reset");
  assert property (@(posedge clk) core_started && !rst_n |-> !axi_req.aw_valid && !axi_req.w_valid)
  else check(0, "AXI request made during the core reset");
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ))
  else check(0, "AW changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ))
  else check(0, "W changed before it was taken");

  for (genvar p = 0; p < NumPorts; p++) begin : g_reset_checks
    assert property (@(posedge port_clk[p]) port_started[p] && !port_rst_n[p] |-> !tx_client_ready[p])
    else check(0, $sformatf("tx_client_ready of port %0d high during its reset", p));
    assert property (@(posedge port_clk[p]) port_started[p] && !port_rst_n[p] |-> !tx_mac[p].tvalid)
    else check(0, $sformatf("tx_mac valid on port %0d during its reset", p));
    assert property (@(posedge port_clk[p]) port_started[p] && !port_rst_n[p] |-> !rx_client[p].tvalid)
    else check(0, $sformatf("rx_client valid on port %0d during its reset", p));
  end
`endif

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic wait_ns(real ns);
    #(ns);
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_reg(int unsigned addr, bit [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic read_reg(int unsigned addr, output bit [31:0] data);
    logic [31:0] value;
    u_apb.read(addr, value);
    data = value;
  endtask

  task automatic set_port_clock(int p, real ppm, real drift_ppm_per_us);
    case (p)
      0: begin
        g_port[0].u_osc.set_ppm(ppm);
        g_port[0].u_osc.set_drift(drift_ppm_per_us, 100.0);
      end
      1: begin
        g_port[1].u_osc.set_ppm(ppm);
        g_port[1].u_osc.set_drift(drift_ppm_per_us, 100.0);
      end
      2: begin
        g_port[2].u_osc.set_ppm(ppm);
        g_port[2].u_osc.set_drift(drift_ppm_per_us, 100.0);
      end
      default: begin
        g_port[3].u_osc.set_ppm(ppm);
        g_port[3].u_osc.set_drift(drift_ppm_per_us, 100.0);
      end
    endcase
  endtask

  task automatic run_port_clock(int p, bit run);
    case (p)
      0:
      if (run) g_port[0].u_osc.start();
      else g_port[0].u_osc.stop();
      1:
      if (run) g_port[1].u_osc.start();
      else g_port[1].u_osc.stop();
      2:
      if (run) g_port[2].u_osc.start();
      else g_port[2].u_osc.stop();
      default:
      if (run) g_port[3].u_osc.start();
      else g_port[3].u_osc.stop();
    endcase
  endtask

  function automatic bit engine_idle(int p);
    case (p)
      0: return g_port[0].u_engine.idle();
      1: return g_port[1].u_engine.idle();
      2: return g_port[2].u_engine.idle();
      default: return g_port[3].u_engine.idle();
    endcase
  endfunction

  function automatic int at_sof_decisions();
    return g_port[0].u_engine.at_sof_sent + g_port[1].u_engine.at_sof_sent +
        g_port[2].u_engine.at_sof_sent + g_port[3].u_engine.at_sof_sent;
  endfunction

  // ---------------------------------------------------------------------------
  // Resets and bring-up
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    port_rst_n = '0;
    cycles(16);
    for (int p = 0; p < NumPorts; p++) port_rst_n[p] = 1'b1;
    wait_ns(1.3);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    cycles(16);
  endtask

  task automatic clear_status(bit [31:0] bits);
    write_reg(RegStatus, bits);
  endtask

  task automatic wait_step_done(real timeout_us = 20.0);
    bit [31:0] value;
    realtime limit;
    limit = $realtime + timeout_us * 1000.0;
    do begin
      cycles(64);
      read_reg(RegPhcStatus, value);
    end while (value[4] && $realtime < limit);
    check(!value[4], "step still pending after its lead time");
    clear_status(32'h3);
  endtask

  task automatic time_write(longint sec, int unsigned ns);
    write_reg(RegSetNs, ns);
    write_reg(RegSetSecLo, sec[31:0]);
    write_reg(RegSetSecHi, {16'h0, sec[47:32]});
  endtask

  task automatic step_request(longint sec, int unsigned ns);
    write_reg(RegStepNs, ns);
    write_reg(RegStepSecLo, sec[31:0]);
    write_reg(RegStepSecHi, {16'h0, sec[47:32]});
  endtask

  // PHC read against the model: TIME_NS first, which latches the shadow. The
  // shadow holds the PHC of the access cycle, the value before the edge that
  // completes the read.
  real worst_time_read_ns;
  real time_write_offset_ns;

  task automatic read_time(output tb_time_t seen, output tb_time_t expected, output bit valid);
    bit [31:0] ns_word;
    bit [31:0] sec_low;
    bit [31:0] sec_high;
    bit [31:0] frac;
    read_reg(RegTimeNs, ns_word);
    valid = phc.ideal_at($realtime, expected);
    expected = tb_add_nf(expected, -phc.last_increment);
    read_reg(RegTimeSecLo, sec_low);
    read_reg(RegTimeSecHi, sec_high);
    read_reg(RegTimeFrac, frac);
    seen = tb_make({sec_high[15:0], sec_low}, ns_word[29:0], frac);
    check(sec_high[19:16] == 4'(phc.epoch), $sformatf(
          "PHC epoch %0d, model %0d", sec_high[19:16], phc.epoch % 16));
  endtask

  task automatic check_time_read();
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    real      difference;
    read_time(seen, expected, valid);
    if (!valid) return;
    difference = tb_diff_ns(seen, expected);
    if (trace_stamps) $display("TIMEREAD %s %s %.4f", tb_str(seen), tb_str(expected), difference);
    if ((difference < 0 ? -difference : difference) > worst_time_read_ns)
      worst_time_read_ns = (difference < 0 ? -difference : difference);
    check(difference > -0.5 && difference < 0.5, $sformatf(
          "PHC read %s, model %s (%.3f ns)", tb_str(seen), tb_str(expected), difference));
  endtask

  // After a time write: measure where the write put the PHC, then follow it
  task automatic calibrate_time();
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    read_time(seen, expected, valid);
    if (!valid) return;
    time_write_offset_ns = tb_diff_ns(seen, expected);
    check(time_write_offset_ns > -3.0 && time_write_offset_ns < 3.0, $sformatf(
          "time write put the PHC %.3f ns from the written time plus the time since",
          time_write_offset_ns
          ));
    phc.calibrate(tb_sub(seen, expected));
    figure("time_write_offset_ns", $sformatf("%.3f", tb_diff_ns(phc.write_offset, tb_make(0, 0, 0))
           ));
  endtask

  task automatic configure_ports(real egress_ns, real ingress_ns);
    for (int p = 0; p < NumPorts; p++) begin
      write_reg(port_reg(p, PortEgress), $rtoi(egress_ns * 256.0 + 0.5));
      write_reg(port_reg(p, PortIngress), $rtoi(ingress_ns * 256.0 + 0.5));
      write_reg(port_reg(p, PortCtrl), 1);
    end
  endtask

  real lock_time_us;

  task automatic wait_locked(bit [NumPorts-1:0] ports, real timeout_us = 400.0);
    bit [31:0] value;
    bit [NumPorts-1:0] locked;
    realtime start;
    realtime limit;
    start  = $realtime;
    limit  = $realtime + timeout_us * 1000.0;
    locked = '0;
    while ((locked & ports) != ports && $realtime < limit) begin
      wait_ns(2000.0);
      for (int p = 0; p < NumPorts; p++) begin
        if (ports[p] && !locked[p]) begin
          read_reg(port_reg(p, PortStatus), value);
          locked[p] = value[1];
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (ports[p]) begin
        check(locked[p], $sformatf("port %0d not locked after %.0f us", p, timeout_us));
        port_locked[p] = locked[p];
      end
    end
    lock_time_us = ($realtime - start) / 1000.0;
  endtask

  // ---------------------------------------------------------------------------
  // Host: ring set-up and consumer
  // ---------------------------------------------------------------------------

  bit                     host_on;
  bit                     two_step_service;
  int                     host_poll_cycles;

  // A test that keeps the APB busy holds the read pointer writes back
  bit                     host_rdptr_hold;
  int                     ring_log2;
  longint unsigned        ring_base;
  bit              [31:0] host_rdptr;
  bit              [31:0] last_wrptr;
  int                     host_bytes;
  int                     two_step_checked;
  int                     two_step_reads;

  // An overflow seen since the FIFO was last read empty: the entries still
  // in it may follow dropped captures, even once the bit is cleared
  bit                     ts_dropping      [NumPorts];
  bit                     ts_skip_unread;
  int                     ts_unread_skips;
  int                     two_step_dropped;
  real                    worst_two_step_ns;

  function automatic longint unsigned ring_size();
    return 64'd1 << ring_log2;
  endfunction

  task automatic host_setup(longint unsigned base, int log2_size, int mod_count = 0,
                            int mod_timer = 0);
    ring_base  = base;
    ring_log2  = log2_size;
    host_rdptr = 0;
    last_wrptr = 0;
    host_bytes = 0;
    u_mem.set_max_beats(64);
    u_mem.set_window(0, base, base + ring_size() - 1);
    u_mem.set_window(1, WbAddr, WbAddr + 3);
    for (int i = 0; i < 4; i++) u_mem.write8(WbAddr + i, 8'h00);
    for (longint unsigned i = 0; i < ring_size(); i++) u_mem.write8(base + i, PoisonByte);
    for (int i = 1; i <= GuardBytes; i++) begin
      u_mem.write8(base - i, GuardByte);
      u_mem.write8(base + ring_size() + i - 1, GuardByte);
    end
    write_reg(RegRingBaseLo, base[31:0]);
    write_reg(RegRingBaseHi, base[63:32]);
    write_reg(RegRingLog2, log2_size);
    write_reg(RegRingRdptr, 0);
    write_reg(RegWbAddrLo, WbAddr[31:0]);
    write_reg(RegWbAddrHi, WbAddr[63:32]);
    write_reg(RegModCount, mod_count);
    write_reg(RegModTimer, mod_timer);
    write_reg(RegDmaCtrl, 1);
    host_on = 1;
  endtask

  function automatic bit [7:0] ring_byte(bit [31:0] pointer);
    return u_mem.read8(ring_base + (longint'(pointer) & (ring_size() - 1)));
  endfunction

  task automatic host_poll();
    bit [31:0] wrptr;
    bit        moved;
    wrptr = u_mem.read32(WbAddr);
    check(wrptr[2:0] == 0, $sformatf("written-back pointer %08h is not in 8-byte units", wrptr));
    check(wrptr - last_wrptr < 32'h8000_0000, $sformatf(
          "written-back pointer went back from %08h to %08h", last_wrptr, wrptr));
    check(wrptr - host_rdptr <= ring_size(), $sformatf(
          "written-back pointer %08h is more than the ring ahead of the read pointer %08h",
          wrptr,
          host_rdptr
          ));
    last_wrptr = wrptr;
    moved = 0;
    while (wrptr - host_rdptr >= 8) begin
      bit [127:0] raw;
      int         length;
      raw = '0;
      for (int i = 0; i < 8; i++) raw[i*8+:8] = ring_byte(host_rdptr + i);
      length = raw[3] ? 16 : 8;
      if (wrptr - host_rdptr < length) break;
      for (int i = 8; i < length; i++) raw[i*8+:8] = ring_byte(host_rdptr + i);
      for (int i = 0; i < length; i++) begin
        longint unsigned a = ring_base + ((longint'(host_rdptr) + i) & (ring_size() - 1));
        check(u_mem.was_written(a), $sformatf(
              "ring byte at %h below the written-back pointer was never written", a));
        u_mem.write8(a, PoisonByte);
      end
      sb.record(raw);
      host_rdptr += length;
      host_bytes += length;
      moved = 1;
    end
    if (moved && !host_rdptr_hold) write_reg(RegRingRdptr, host_rdptr);
  endtask

  // Two-step captures read back over APB
  task automatic two_step_poll(int p);
    bit [31:0] frame_id;
    bit [31:0] ns_word;
    bit [31:0] sec_low;
    bit [31:0] sec_high;
    read_reg(port_reg(p, PortTsFrameId), frame_id);
    if (frame_id == 0) begin
      ts_dropping[p] = 0;
      return;
    end
    read_reg(port_reg(p, PortTsNs), ns_word);
    read_reg(port_reg(p, PortTsSecLo), sec_low);
    read_reg(port_reg(p, PortTsSecHi), sec_high);
    two_step_check(p, frame_id, ns_word, sec_low, sec_high);
  endtask

  // One capture read from a completion FIFO, against the model
  task automatic two_step_check(int p, bit [31:0] frame_id, bit [31:0] ns_word,
                                bit [31:0] sec_low, bit [31:0] sec_high);
    two_step_reads++;
    if (two_step_queue[p].size() == 0) begin
      check(0, $sformatf("two-step capture %08h on port %0d that the model lacks", frame_id, p));
      return;
    end
    begin
      tb_two_step_t expected;
      tb_time_t     seen;
      tb_time_t     offset;
      int           epoch;
      real          error_ns;
      expected = two_step_queue[p].pop_front();
      // A full completion FIFO drops the newest capture and sets TS_STATUS.overflow, so
      // after an overflow the captures the model still holds ahead of this one were dropped
      if (frame_id != expected.frame_id && ts_skip_unread) begin
        // A host that must keep its read rate takes the skip now, and the
        // sticky overflow bit is checked once it stops
        ts_unread_skips++;
        while (frame_id != expected.frame_id && two_step_queue[p].size() > 0) begin
          two_step_dropped++;
          expected = two_step_queue[p].pop_front();
        end
      end
      if (frame_id != expected.frame_id) begin
        bit [31:0] ts_status;
        read_reg(port_reg(p, PortTsStatus), ts_status);
        if (ts_status[8]) ts_dropping[p] = 1;
        if (ts_dropping[p]) begin
          while (frame_id != expected.frame_id && two_step_queue[p].size() > 0) begin
            two_step_dropped++;
            expected = two_step_queue[p].pop_front();
          end
          if (ts_status[8]) write_reg(port_reg(p, PortTsStatus), 32'h100);
        end
      end
      check(frame_id == expected.frame_id, $sformatf(
            "two-step capture on port %0d is frame %08h, expected %08h",
            p,
            frame_id,
            expected.frame_id
            ));
      check(sec_high[31], $sformatf("two-step capture %08h without its valid bit", frame_id));
      seen  = tb_make({sec_high[15:0], sec_low}, ns_word[29:0], longint'(sec_high[23:20]) << 28);
      ptp.two_step_read(p, frame_id, seen);
      epoch = sb.epoch_nearest(expected.epoch, sec_high[19:16]);
      if (expected.locked && expected.time_valid && phc.epoch_offset(
              expected.epoch, epoch, offset
          )) begin
        error_ns = tb_diff_ns(seen, tb_add(expected.true_time, offset));
        two_step_checked++;
        if ((error_ns < 0 ? -error_ns : error_ns) > worst_two_step_ns)
          worst_two_step_ns = (error_ns < 0 ? -error_ns : error_ns);
        check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
              "two-step capture %08h is %.3f ns from the line time", frame_id, error_ns));
      end
    end
  endtask

  initial begin
    host_on = 0;
    two_step_service = 0;
    host_poll_cycles = 128;
    wait_ns(1.0);
    forever begin
      cycles(host_poll_cycles);
      if (host_on && rst_n) host_poll();
      if (two_step_service && rst_n) begin
        for (int p = 0; p < NumPorts; p++) two_step_poll(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic and closing checks
  // ---------------------------------------------------------------------------

  task automatic traffic(bit [NumPorts-1:0] ports, bit rx);
    for (int p = 0; p < NumPorts; p++) begin
      traffic_on[p] = ports[p];
      rx_on[p] = ports[p] && rx;
    end
  endtask

  task automatic drain(real timeout_us = 60.0);
    realtime        limit;
    bit      [31:0] wrptr;
    int             stable;
    traffic('0, 0);
    limit = $realtime + timeout_us * 1000.0;
    for (int p = 0; p < NumPorts; p++) begin
      while (!engine_idle(p) && $realtime < limit) cycles(32);
    end
    // Let the idle tail flush and the host catch up
    stable = 0;
    while (stable < 8 && $realtime < limit) begin
      wrptr = last_wrptr;
      wait_ns(1000.0);
      if (last_wrptr == wrptr && host_rdptr == last_wrptr && sb.unmatched() == 0) stable += 2;
      else if (last_wrptr == wrptr && host_rdptr == last_wrptr) stable++;
      else stable = 0;
    end
  endtask

  task automatic closing_checks(bit lossless, string tag);
    int        missing;
    int        uncertain;
    bit [31:0] lost_count;
    missing   = sb.unmatched();
    uncertain = sb.unmatched_uncertain();
    if (missing != sb.gap_total) sb.report_unmatched(trace_stamps ? 100000 : 10);
    check(missing - uncertain <= sb.gap_total && sb.gap_total <= missing, $sformatf(
          "%s: %0d captured events missing from the log (%0d of them may go either way), gap records count %0d",
          tag,
          missing,
          uncertain,
          sb.gap_total
          ));
    read_reg(RegLostCount, lost_count);
    check(lost_count == sb.gap_total, $sformatf(
          "%s: LOST_COUNT %0d, gap records count %0d", tag, lost_count, sb.gap_total));
    if (lossless) begin
      check(missing == 0 && sb.gap_total == 0, $sformatf(
            "%s: %0d events lost under the lossless envelope", tag, missing));
    end
    check(sb.events.size() > 0, $sformatf("%s: no events were captured", tag));
    check(sb.records > 0, $sformatf("%s: no records reached the host", tag));
    for (int i = 1; i <= GuardBytes; i++) begin
      check(u_mem.read8(ring_base - i) == GuardByte && u_mem.read8(ring_base + ring_size() + i - 1
            ) == GuardByte, $sformatf("%s: guard byte %0d around the ring was written", tag, i));
    end
    for (int p = 0; p < NumPorts; p++) begin
      check(tx_client_beats[p].size() < 3 && tx_mac_beats[p].size() < 3, $sformatf(
            "%s: port %0d TX beats left unmatched (%0d sent, %0d seen)",
            tag,
            p,
            tx_client_beats[p].size(),
            tx_mac_beats[p].size()
            ));
    end
  endtask

  task automatic report_figures(string tag);
    figure($sformatf("%s.events", tag), $sformatf("%0d", sb.events.size()));
    figure($sformatf("%s.records", tag), $sformatf("%0d", sb.records));
    figure($sformatf("%s.records_8byte", tag), $sformatf("%0d", sb.short_records));
    figure($sformatf("%s.loss_count", tag), $sformatf("%0d", sb.gap_total));
    figure($sformatf("%s.missing_events", tag), $sformatf("%0d", sb.unmatched()));
    figure($sformatf("%s.missing_either_way", tag), $sformatf("%0d", sb.unmatched_uncertain()));
    figure($sformatf("%s.order_violations", tag), $sformatf("%0d", sb.order_violations));
    figure($sformatf("%s.worst_order_violation_ns", tag), $sformatf("%.3f", sb.worst_order_ns));
    figure($sformatf("%s.stamps_checked", tag), $sformatf("%0d", sb.accuracy_checked));
    figure($sformatf("%s.worst_stamp_error_ns", tag), $sformatf("%.3f", sb.worst_error_ns));
    figure($sformatf("%s.mean_stamp_error_ns", tag), $sformatf(
           "%.3f", sb.accuracy_checked > 0 ? sb.sum_error_ns / sb.accuracy_checked : 0.0));
    figure($sformatf("%s.unlocked_records", tag), $sformatf("%0d", sb.unlocked_records));
    figure($sformatf("%s.same_cycle_decisions", tag), $sformatf("%0d", sb.same_cycle_pairs()));
  endtask

  // Standard start: reset, time, ports, lock, ring
  real egress_override;

  task automatic bring_up(real egress_ns = 60.0, real ingress_ns = 40.0, int log2_size = 16);
    if (egress_override >= 0.0) egress_ns = egress_override;
    reset_all();
    time_write(64'd1000, 32'd250_000_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    configure_ports(egress_ns, ingress_ns);
    wait_locked('1);
    figure("lock_time_us", $sformatf("%.1f", lock_time_us));
    host_setup(RingBase, log2_size);
    wait_included(has_rx ? 8'hFF : 8'h55);
  endtask

  task automatic wait_included(bit [7:0] streams, real timeout_us = 20.0);
    bit [31:0] value;
    realtime limit;
    limit = $realtime + timeout_us * 1000.0;
    do begin
      wait_ns(500.0);
      read_reg(RegStreamIncl, value);
    end while (value[7:0] != streams && $realtime < limit);
    check(value[7:0] == streams, $sformatf("STREAM_INCL %02h, expected %02h", value[7:0], streams));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_main();
    beats_min = 8;
    beats_max = 24;
    speculative_pct = 70;
    two_step_pct = 3;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 20;
      gap_min[p] = 0;
      gap_max[p] = 6;
    end
    u_mem.set_stall(10);
    u_mem.set_latency(200);
    u_ref.enable = 1;
    bring_up();
    two_step_service = 1;
    traffic('1, 1);
    for (int i = 0; i < 6; i++) begin
      wait_ns(5000.0);
      check_time_read();
    end
    drain();
    two_step_service = 0;
    for (int p = 0; p < NumPorts; p++) begin
      two_step_poll(p);
      check(two_step_queue[p].size() == 0, $sformatf(
            "port %0d: %0d two-step captures never reached the completion FIFO",
            p,
            two_step_queue[p].size()
            ));
    end
    closing_checks(1, "main");
    report_figures("main");
    figure("main.two_step_checked", $sformatf("%0d", two_step_checked));
    figure("main.worst_two_step_error_ns", $sformatf("%.3f", worst_two_step_ns));
    figure("main.worst_time_read_ns", $sformatf("%.3f", worst_time_read_ns));
  endtask

  task automatic test_audit();
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    two_step_pct = 0;
    sof_decision_pct = 25;
    decision_delay_max = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      ifg_mode[p] = 1;
      gap_min[p] = 0;
      gap_max[p] = 0;
    end
    u_mem.set_stall(30);
    u_mem.set_latency(720);
    bring_up(100.0, 60.0, 16);
    traffic('1, 1);
    wait_ns(100_000.0);
    drain();
    closing_checks(1, "audit");
    report_figures("audit");
    figure("audit.at_sof_decisions", $sformatf("%0d", at_sof_decisions()));
    figure("audit.axi_max_outstanding", $sformatf("%0d", u_mem.max_outstanding));
  endtask

  task automatic test_accuracy();
    set_port_clock(0, 100.0, 0.0);
    set_port_clock(1, -100.0, 0.0);
    set_port_clock(2, 60.0, 0.8);
    set_port_clock(3, -70.0, -0.8);
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 30;
      gap_min[p] = 0;
      gap_max[p] = 10;
    end
    bring_up(90.0, 50.0);
    traffic('1, 1);
    wait_ns(10_000.0);
    // Frequency steps of the kind a servo makes
    write_reg(RegFreqAdj, 32'(50 * 65536));
    wait_ns(10_000.0);
    write_reg(RegFreqAdj, 32'(-40 * 65536));
    wait_ns(10_000.0);
    // Slew at its ceiling
    write_reg(RegSlewRate, 500);
    write_reg(RegSlewOffset, 32'(20));
    wait_ns(30_000.0);
    write_reg(RegFreqAdj, 0);
    wait_ns(10_000.0);
    drain();
    closing_checks(1, "accuracy");
    report_figures("accuracy");
  endtask

  task automatic test_rollover();
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);
    // 1023 s wraps the 10-bit capture seconds at the next second
    time_write(64'd1023, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    wait_ns(15_000.0);
    check_time_read();
    drain();
    closing_checks(1, "rollover");
    report_figures("rollover");
  endtask

  task automatic test_neg_step();
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 3;
    end
    u_mem.set_latency(300);
    bring_up();
    traffic('1, 1);
    wait_ns(5000.0);
    // -700 ns
    step_request(-64'sd1, 32'd999_999_300);
    wait_step_done();
    check_time_read();
    wait_ns(4000.0);
    // +1.2 us
    step_request(0, 32'd1200);
    wait_step_done();
    wait_ns(4000.0);
    // -3 us, more than the step lead
    step_request(-64'sd1, 32'd999_997_000);
    wait_step_done();
    check_time_read();
    wait_ns(5000.0);
    drain();
    closing_checks(1, "neg_step");
    report_figures("neg_step");
    figure("neg_step.steps_applied", $sformatf("%0d", phc.steps_applied));
  endtask

  task automatic test_clock_stop();
    bit [31:0] value;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up();
    traffic('1, 1);
    wait_ns(5000.0);
    run_port_clock(1, 0);
    wait_ns(8000.0);
    read_reg(port_reg(1, PortStatus), value);
    check(value[2] && !value[3], $sformatf("port 1 status %08h with its clock stopped", value));
    read_reg(RegStreamIncl, value);
    check(value[3:2] == 0, $sformatf("STREAM_INCL %02h with port 1 stopped", value[7:0]));
    // A stopped clock loses acquisition after 256 core cycles, normally before
    // the timeout bound, so either reason is correct here
    check(sb.excl_records[1] > 0 &&
          (sb.excl_reason[1][ReasonTimeout] || sb.excl_reason[1][ReasonAcquired]),
          "no exclusion record with reason timeout or acquisition lost for the stopped port");
    run_port_clock(1, 1);
    wait_locked(4'b0010, 300.0);
    wait_ns(5000.0);
    check(sb.incl_records[1] > 0, "no inclusion record after the port returned");
    for (int p = 0; p < NumPorts; p++) begin
      if (p != 1) check(sb.excl_records[p] == 0, $sformatf("port %0d excluded", p));
    end
    drain();
    closing_checks(0, "clock_stop");
    report_figures("clock_stop");
  endtask

  task automatic test_resets();
    bit   [31:0] value;
    bit          err;
    logic [31:0] data;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up();
    traffic('1, 1);

    // Each port reset alone
    for (int p = 0; p < NumPorts; p++) begin
      wait_ns(3000.0);
      port_rst_n[p] = 1'b0;
      wait_ns(60.0);
      port_rst_n[p] = 1'b1;
      if (trace_stamps) $display("PORTRESET %0d released at %t", p, $realtime);
      port_locked[p] = 0;
      wait_ns(3000.0);
      check(sb.excl_records[p] > 0 && sb.excl_reason[p][ReasonPortReset], $sformatf(
            "no exclusion record with reason port reset for port %0d", p));
      wait_locked(NumPorts'(1) << p, 300.0);
      wait_ns(3000.0);
      check(sb.incl_records[p] > 0, $sformatf("no inclusion record after port %0d reset", p));
    end
    drain();
    closing_checks(0, "port_resets");
    report_figures("port_resets");

    // Core reset alone, with traffic running
    traffic('1, 1);
    wait_ns(3000.0);
    host_on = 0;
    @(posedge clk);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    for (int p = 0; p < NumPorts; p++) begin
      port_locked[p] = 0;
      two_step_queue[p].delete();
    end
    @(posedge clk);
    u_apb.transfer(1'b0, ApbAddrWidth'(RegId), 32'h0, 4'h0, data, err, 1'b1);
    check(data == 32'h454C_5401 && !err, $sformatf("first read after the core reset: %08h", data));
    time_write(64'd2000, 32'd100);
    wait_step_done();
    calibrate_time();
    configure_ports(egress_override >= 0.0 ? egress_override : 60.0, 40.0);
    wait_locked('1);
    host_setup(RingBase + 64'h10_0000, 16);
    wait_ns(10_000.0);
    drain();
    closing_checks(0, "core_reset");
    report_figures("core_reset");
  endtask

  task automatic wait_dma_error(real timeout_us);
    bit [31:0] value;
    realtime limit;
    limit = $realtime + timeout_us * 1000.0;
    do begin
      wait_ns(500.0);
      read_reg(RegStatus, value);
    end while (!value[StatusDmaError] && $realtime < limit);
    check(value[StatusDmaError], "STATUS.DMA_ERROR not set after an error response");
  endtask

  task automatic test_axi_error();
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 20;
      gap_max[p] = 60;
    end
    u_mem.set_latency(100);
    bring_up(60.0, 40.0, 14);
    traffic('1, 1);
    for (int round = 0; round < 2; round++) begin
      longint unsigned first;
      logic [1:0] resp;
      resp = (round == 0) ? AxiRespSlvErr : AxiRespDecErr;
      wait_ns(3000.0);
      // The next 4 KB page of the ring fails
      first = ring_base + (((longint'(last_wrptr) & (ring_size() - 1)) + 64'h1000) &
                           ~64'hFFF & (ring_size() - 1));
      fail_seen = 0;
      u_mem.set_error(0, first, first + 63, resp);
      wait_dma_error(60.0);
      read_reg(RegDmaStatus, value);
      check(value[1] && value[3:2] == resp, $sformatf(
            "DMA_STATUS %08h after response %0d", value, resp));
      read_reg(RegFailAddrLo, low);
      read_reg(RegFailAddrHi, high);
      check({high, low} == fail_addr, $sformatf(
            "FAIL_ADDR %h, failing burst at %h", {high, low}, fail_addr));
      wait_ns(2000.0);
      u_mem.clear_error(0);
      clear_status(32'(1) << StatusDmaError);
      write_reg(RegDmaCtrl, 32'h3);
      wait_ns(2000.0);
      read_reg(RegDmaStatus, value);
      check(value[0] && !value[1], $sformatf("DMA_STATUS %08h after restart", value));
    end
    wait_ns(5000.0);
    drain();
    closing_checks(1, "axi_error");
    report_figures("axi_error");
    figure("axi_error.error_responses", $sformatf("%0d", u_mem.error_bursts));
  endtask

  // Beyond the lossless envelope: losses are counted and no port is excluded
  task automatic test_overload();
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ifg_mode[p] = 1;
      gap_min[p]  = 0;
      gap_max[p]  = 0;
    end
    u_mem.set_stall(30);
    u_mem.set_latency(720);
    bring_up(127.0, 127.0, 16);
    traffic('1, 1);
    wait_ns(20_000.0);
    drain();
    for (int p = 0; p < NumPorts; p++) begin
      check(sb.excl_records[p] == 0, $sformatf("port %0d excluded under overload", p));
    end
    closing_checks(0, "overload");
    report_figures("overload");
  endtask

  // A host that stops reading: the ring fills, then the log buffer, and the
  // losses come back as gap records once the host reads again
  task automatic test_ring_full();
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up(60.0, 40.0, 12);
    traffic('1, 1);
    wait_ns(3000.0);
    host_on = 0;
    wait_ns(30_000.0);
    host_on = 1;
    wait_ns(10_000.0);
    drain();
    check(sb.gap_records > 0, "no gap record after the ring was full");
    closing_checks(0, "ring_full");
    report_figures("ring_full");
  endtask

  // Register model method: reset values, bit bash, unmapped sweep, irq
  task automatic test_regs();
    bit   [31:0] value;
    bit   [31:0] expected;
    bit          err;
    logic [31:0] data;
    int          bashed;
    int          swept;
    reset_all();

    // Reset values outside volatile fields
    foreach (regs.list[i]) begin
      if (regs.list[i].volatile_mask != 32'hFFFF_FFFF) read_reg(regs.list[i].addr, value);
    end

    // Bit bash
    bashed = 0;
    foreach (regs.list[i]) begin
      elt_reg r = regs.list[i];
      if (r.skip_bash || r.volatile_mask == 32'hFFFF_FFFF) continue;
      for (int b = 0; b < 32; b++) begin
        if (r.volatile_mask[b] || r.w1c_mask[b] || r.w1s_mask[b]) continue;
        if (r.addr == RegSlewRate && b == 9) continue;
        for (int pass = 0; pass < 2; pass++) begin
          write_reg(r.addr, r.mirror ^ (32'(1) << b));
          expected = r.mirror;
          read_reg(r.addr, value);
          bashed++;
        end
      end
    end
    figure($sformatf("regs.%s.bits_bashed", minimal_build ? "minimal" : "default"), $sformatf(
           "%0d", bashed));

    // Every address outside the map, aligned or not
    swept = 0;
    for (int unsigned a = 0; a < (1 << ApbAddrWidth); a++) begin
      if (regs.mapped(a)) continue;
      u_apb.transfer(1'b0, ApbAddrWidth'(a), 32'h0, 4'h0, data, err);
      u_apb.transfer(1'b1, ApbAddrWidth'(a), 32'hFFFF_FFFF, 4'hF, data, err);
      swept++;
    end
    foreach (regs.list[i]) begin
      if (regs.list[i].volatile_mask != 32'hFFFF_FFFF) read_reg(regs.list[i].addr, value);
    end
    figure("regs.unmapped_addresses", $sformatf("%0d", swept));

    // irq with every enable off: a refused step and a completed one set STATUS
    write_reg(RegIntEn, 0);
    step_request(0, 32'd100);
    step_request(0, 32'd100);
    cycles(1000);
    read_reg(RegStatus, value);
    check(value[StatusStepRefused] && value[StatusStepDone], $sformatf(
          "STATUS %08h after a refused and a completed step", value));

    // Then each enable alone
    for (int b = 0; b < StatusBits; b++) begin
      write_reg(RegIntEn, 32'(1) << b);
      cycles(3);
      read_reg(RegStatus, value);
      cycles(3);
      check(irq === value[b], $sformatf(
            "irq %0b with only INT_EN bit %0d and STATUS %08h", irq, b, value));
    end
    write_reg(RegIntEn, 32'h3);
    read_reg(RegStatus, value);
    clear_status(32'(1) << StatusStepRefused);
    read_reg(RegStatus, value);
    check(!value[StatusStepRefused], "STEP_REFUSED still set after its W1C write");
    clear_status(32'(1) << StatusStepDone);
    cycles(3);
    read_reg(RegStatus, value);
    cycles(3);
    check(irq === 1'b0, $sformatf("irq high after clearing the enabled bits, STATUS %08h", value));
    write_reg(RegIntEn, 0);
    foreach (regs.list[i]) begin
      if (regs.list[i].volatile_mask != 32'hFFFF_FFFF) read_reg(regs.list[i].addr, value);
    end
    figure("regs.irq_cycles_checked", $sformatf("%0d", irq_checked_cycles));
    figure("regs.reads", $sformatf("%0d", regs.reads));
    figure("regs.writes", $sformatf("%0d", regs.writes));
    figure("regs.mismatches", $sformatf("%0d", regs.mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  // One process per test, so that no single process holds every test
  string test_name;
  bit    test_started;
  bit    test_finished;
  bit    test_known;

  `include "tests_merger.svh"
  `include "tests_ptp.svh"
  `include "tests_ports.svh"
  `include "tests_closure.svh"
  `include "tests_hist.svh"
  `include "tests_probe_ptp.svh"
  `include "tests_probe_log.svh"
  `include "tests_restart.svh"

  initial begin
    wait (test_started);
    test_known = test_name inside {"main", "audit", "accuracy", "rollover", "neg_step",
                                   "clock_stop", "resets", "axi_error", "regs", "overload",
                                   "ring_full"} || servo_test_known(test_name) ||
                                   merger_test(test_name) ||
                                   ptp_test(test_name) || ports_test(test_name) ||
                                   closure_test(test_name) || hist_test(test_name) ||
                                   probe_ptp_test(test_name) || probe_log_test(test_name) ||
                                   probe_req_test(test_name) || restart_test(test_name) ||
`ifndef ELT_TB_COVERAGE
                                   slew_random_test(test_name) || slew_probe_test(test_name) ||
                                   slew_timing_test(test_name) ||
`endif
                                   time_edges_test(test_name);
    if (!test_known) begin
      check(0, $sformatf("unknown test %s", test_name));
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "main") begin
      test_main();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "audit") begin
      test_audit();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "accuracy") begin
      test_accuracy();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rollover") begin
      test_rollover();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "neg_step") begin
      test_neg_step();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "clock_stop") begin
      test_clock_stop();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "resets") begin
      test_resets();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "axi_error") begin
      test_axi_error();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "regs") begin
      test_regs();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "overload") begin
      test_overload();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "ring_full") begin
      test_ring_full();
      test_finished = 1;
    end
  end

  initial begin
    string test;
    real   timeout_us;
    real   reset_fall_ns;
    string pcap_path;
    if (!$value$plusargs("reset_fall_ns=%f", reset_fall_ns)) reset_fall_ns = 0.5;
`ifdef ELT_MINIMAL
    init_models(1'b1);
`else
    init_models(1'b0);
`endif
    // Resets low from the start, with one short release before the first
    // clock edge: a design that starts from random state then sees a falling
    // reset edge, as a level-sensitive reset would give it in silicon
    rst_n = 1'b0;
    port_rst_n = '0;
    #(reset_fall_ns);
    rst_n = 1'b1;
    port_rst_n = '1;
    #0.1;
    rst_n = 1'b0;
    port_rst_n = '0;
    check(Cfg.HasRx == has_rx, "bench and design disagree on the build");
    worst_time_read_ns   = 0;
    int_en_written_cycle = 0;
    if (!$value$plusargs("test=%s", test)) test = "main";
    trace_stamps = $test$plusargs("trace_stamps");
    if ($value$plusargs("pcap=%s", pcap_path)) pcap_open(pcap_path);
    if (!$value$plusargs("egress_ns=%f", egress_override)) egress_override = -1.0;
    if (!$value$plusargs("timeout_us=%f", timeout_us)) timeout_us = 3000.0;
    $display("tb_top: test %s, %s build", test, minimal_build ? "minimal" : "default");
    test_name = test;
    test_started = 1;
    fork
      wait (test_finished);
      begin
        wait_ns(timeout_us * 1000.0);
        check(0, $sformatf("test %s did not finish in %.0f us of simulated time", test, timeout_us
              ));
      end
    join_any
    figure($sformatf("%s.simulated_us", test), $sformatf("%.1f", $realtime / 1000.0));
    figure($sformatf("%s.memory_alerts", test), $sformatf("%0d", u_mem.alerts));
    check(u_mem.alerts == 0, "host memory raised alerts");
    report_failure_kinds();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (pcap_fd != 0) $fclose(pcap_fd);
    if (checks_failed > 0) $fatal(1, "tb_top: test %s failed", test);
    $finish;
  end

  `include "tests_servo.svh"
  `include "tests_probe_req.svh"
  `include "tests_time_edges.svh"
  `include "tests_slew_train.svh"

  // The coverage models leave out slew tests that make coverage does not
  // run. Every test process gets its tasks inlined into one generated
  // function, and with these the largest took over 6 GB to compile.
`ifndef ELT_TB_COVERAGE
  `include "tests_slew_random.svh"
  `include "tests_slew_probe.svh"
  `include "tests_slew_timing.svh"
`endif

endmodule
