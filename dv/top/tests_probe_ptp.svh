  // PHC steps at their edges, completion FIFO rules and register write bounds

  function automatic bit probe_ptp_test(string name);
    return name inside {"probe_regs", "probe_step_meet", "probe_ts_fifo", "probe_steps"};
  endfunction

  localparam int unsigned ProbeServoStepTh = 'h40C;
  localparam int unsigned ProbeServoClamp = 'h410;
  localparam int unsigned ProbeServoLastOffset = 'h428;
  localparam longint ProbeAddendMax = 64'h02_C71E_43CF;
  localparam longint ProbeAddendMin = 64'h02_C71A_9FBF;
  localparam int unsigned ProbeNsMax = 999_999_999;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic strobe_write(int unsigned addr, bit [31:0] data, bit [3:0] strb);
    logic [31:0] unused;
    bit          err;
    u_apb.transfer(1'b1, ApbAddrWidth'(addr), data, strb, unused, err);
  endtask

  task automatic expect_reg(int unsigned addr, bit [31:0] expected, string what);
    bit [31:0] value;
    read_reg(addr, value);
    check(value == expected, $sformatf(
          "%s: %03h reads %08h, expected %08h", what, addr, value, expected));
  endtask

  // The effective addend against base + round(base x adj x 2^-16 x 10^-6),
  // once the rate unit has had its 100 core cycles
  real probe_worst_addend_lsb;

  localparam int RampLimitCycles = 100 + 57 * 79;

  task automatic check_addend(longint base, int adj, int wait_cycles, string what);
    bit     [31:0] frac;
    bit     [31:0] whole;
    bit     [31:0] status;
    longint        seen;
    longint        expected;
    real           exact;
    real           error;
    int            waited;
    cycles(wait_cycles);

    // A new word is reached in a ramp of at most 57 steps, 79 cycles apart,
    // with the busy bit set until it ends
    waited = wait_cycles;
    read_reg(RegPhcStatus, status);
    while (status[6] && waited < wait_cycles + RampLimitCycles) begin
      cycles(100);
      waited += 100;
      read_reg(RegPhcStatus, status);
    end
    read_reg(RegAddendCurFrac, frac);
    read_reg(RegAddendCurInt, whole);
    read_reg(RegPhcStatus, status);
    seen = longint'({whole[7:0], frac});
    exact = real'(base) * real'(adj) / 65536.0 * 1.0e-6;
    expected = base + longint'($rtoi(exact + (exact >= 0.0 ? 0.5 : -0.5)));
    error = real'(seen - expected);
    if ((error < 0 ? -error : error) > probe_worst_addend_lsb)
      probe_worst_addend_lsb = (error < 0 ? -error : error);
    check(seen >= expected - 1 && seen <= expected + 1, $sformatf(
          "%s: ADDEND_CUR %010h, expected %010h (base %010h, FREQ_ADJ %08h)",
          what,
          seen,
          expected,
          base,
          adj
          ));
    check(!status[6], $sformatf(
          "%s: rate unit still busy %0d cycles after the write", what, waited));
  endtask

  // Waits until the model's PHC is at or past ns within second sec, and
  // fails when the PHC has already left that second
  task automatic wait_model_ns(longint sec, longint ns_at_least, string what);
    while (phc.now.sec == sec && phc.now.nf / NfPerNs < ns_at_least) @(posedge clk);
    check(phc.now.sec == sec && phc.now.nf / NfPerNs < ns_at_least + 1000, $sformatf(
          "%s: PHC model at %s, past the planned request time", what, tb_str(phc.now)));
  endtask

  // Polls STATUS from the request on. STEP_DONE must not show before the PHC
  // has reached T, in a read whose setup edge comes after the model's step.
  real probe_worst_done_ns;
  int  probe_early_done;

  task automatic step_done_timed(string what, real timeout_us = 20.0);
    bit      [31:0] value;
    realtime        limit;
    realtime        setup_edge;
    int             pending_epoch;
    limit = $realtime + timeout_us * 1000.0;
    pending_epoch = phc.epoch;
    do begin
      read_reg(RegStatus, value);
      setup_edge = $realtime - 1000.0 / CoreMhz;
      if (value[StatusStepDone]) begin
        if (phc.epoch == pending_epoch || setup_edge < phc.step_applied_at - 0.5) begin
          probe_early_done++;
          check(0, $sformatf(
                "%s: STEP_DONE read at %.1f ns, before the PHC reached T", what, setup_edge));
        end else if (setup_edge - phc.step_applied_at > probe_worst_done_ns) begin
          probe_worst_done_ns = setup_edge - phc.step_applied_at;
        end
      end
    end while (!value[StatusStepDone] && $realtime < limit);
    check(value[StatusStepDone], $sformatf("%s: no STEP_DONE within %.0f us", what, timeout_us));
    read_reg(RegPhcStatus, value);
    check(!value[4], $sformatf("%s: step still pending after STEP_DONE", what));
    check(value[3:0] == 4'(phc.epoch), $sformatf(
          "%s: PHC_STATUS epoch %0d, model %0d", what, value[3:0], phc.epoch % 16));
    clear_status(32'h3);
  endtask

  // ---------------------------------------------------------------------------
  // Register write bounds, strobes and shadows
  // ---------------------------------------------------------------------------

  task automatic test_probe_regs();
    string           tag;
    bit       [31:0] value;
    bit       [31:0] frac_word;
    tb_time_t        seen;
    tb_time_t        expected;
    bit              valid;
    int              before_second;
    int              after_second;
    tag = minimal_build ? "probe_regs_minimal" : "probe_regs";
    probe_worst_addend_lsb = 0.0;
    reset_all();
    time_write(64'd5000, 32'd0);
    wait_step_done();
    calibrate_time();

    // FREQ_ADJ through single bytes
    strobe_write(RegFreqAdj, 32'h7F00_0000, 4'b1000);
    expect_reg(RegFreqAdj, 32'h0384_0000, "FREQ_ADJ top byte 7F");
    check_addend(AddendNominal, 32'h0384_0000, 100, "FREQ_ADJ +900 ppm");
    strobe_write(RegFreqAdj, 32'h8000_0000, 4'b1000);
    expect_reg(RegFreqAdj, 32'hFC7C_0000, "FREQ_ADJ top byte 80 over 03840000");
    check_addend(AddendNominal, 32'hFC7C_0000, 100, "FREQ_ADJ -900 ppm");
    strobe_write(RegFreqAdj, 32'h0000_0001, 4'b0001);
    expect_reg(RegFreqAdj, 32'hFC7C_0001, "FREQ_ADJ low byte inside the bound");
    strobe_write(RegFreqAdj, 32'h0300_0000, 4'b1000);
    expect_reg(RegFreqAdj, 32'h037C_0001, "FREQ_ADJ top byte 03 over FC7C0001");
    strobe_write(RegFreqAdj, 32'h0400_0000, 4'b1000);
    expect_reg(RegFreqAdj, 32'h0384_0000, "FREQ_ADJ top byte 04 over 037C0001");
    write_reg(RegFreqAdj, 32'hFC7B_FFFF);
    expect_reg(RegFreqAdj, 32'hFC7C_0000, "FREQ_ADJ one below -900 ppm");
    write_reg(RegFreqAdj, 32'h0383_FFFF);
    expect_reg(RegFreqAdj, 32'h0383_FFFF, "FREQ_ADJ one below +900 ppm");
    check_addend(AddendNominal, 32'h0383_FFFF, 100, "FREQ_ADJ just under +900 ppm");
    check_time_read();

    // A word written while the rate unit works on the one before
    write_reg(RegFreqAdj, 32'(-300 * 65536));
    strobe_write(RegFreqAdj, 32'h0000_1200, 4'b0010);
    check_addend(AddendNominal, int'(regs.mirror_of(RegFreqAdj)), 200,
                 "FREQ_ADJ written while the rate unit was busy");

    // The addend base saturates as one 40-bit word
    write_reg(RegFreqAdj, 32'h0384_0000);
    write_reg(RegAddendFrac, 32'hFFFF_FFFF);
    write_reg(RegAddendInt, 32'h2);
    expect_reg(RegAddendInt, 32'h2, "ADDEND_INT after 02_FFFFFFFF");
    expect_reg(RegAddendFrac, 32'hFFFF_FFFF, "ADDEND_FRAC reads the value written");
    check_addend(ProbeAddendMax, 32'h0384_0000, 200, "base 02_FFFFFFFF at +900 ppm");
    write_reg(RegAddendFrac, 32'h0);
    strobe_write(RegAddendInt, 32'hFFFF_FF03, 4'b0001);
    expect_reg(RegAddendInt, 32'h2, "ADDEND_INT after 03_00000000");
    check_addend(ProbeAddendMax, 32'h0384_0000, 200, "base 03_00000000");
    write_reg(RegFreqAdj, 32'hFC7C_0000);
    write_reg(RegAddendFrac, 32'hFFFF_FFFF);
    strobe_write(RegAddendInt, 32'h0000_0101, 4'b0011);
    expect_reg(RegAddendInt, 32'h2, "ADDEND_INT after 01_FFFFFFFF");
    check_addend(ProbeAddendMin, 32'hFC7C_0000, 200, "base 01_FFFFFFFF at -900 ppm");
    write_reg(RegAddendFrac, 32'hC71A_9FBE);
    write_reg(RegAddendInt, 32'h2);
    check_addend(ProbeAddendMin, 32'hFC7C_0000, 200, "base one below its lower bound");
    write_reg(RegAddendFrac, 32'hC71E_43CF);
    write_reg(RegAddendInt, 32'h2);
    check_addend(ProbeAddendMax, 32'hFC7C_0000, 200, "base at its upper bound");

    // ADDEND_FRAC alone changes nothing in force
    write_reg(RegAddendFrac, 32'h1234_5678);
    check_addend(ProbeAddendMax, 32'hFC7C_0000, 200, "ADDEND_FRAC written alone");

    // ADDEND_INT with no strobe still applies the merged base
    write_reg(RegFreqAdj, 32'h0);
    write_reg(RegAddendFrac, 32'hC71C_A1B7);
    strobe_write(RegAddendInt, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(RegAddendInt, 32'h2, "ADDEND_INT written with no strobe");
    check_addend(64'h02_C71C_A1B7, 0, 200, "base applied by a write with no strobe");
    write_reg(RegAddendFrac, 32'hC71C_71C7);
    write_reg(RegAddendInt, 32'h2);
    check_addend(AddendNominal, 0, 200, "nominal base restored");
    check_time_read();

    // SLEW_RATE clamps the field the write leaves
    strobe_write(RegSlewRate, 32'h0, 4'b0001);
    expect_reg(RegSlewRate, 32'd1, "SLEW_RATE low byte 00 over 100");
    strobe_write(RegSlewRate, 32'h0000_FF00, 4'b0010);
    expect_reg(RegSlewRate, 32'd500, "SLEW_RATE byte 1 FF");
    write_reg(RegSlewRate, 32'h400);
    expect_reg(RegSlewRate, 32'd1, "SLEW_RATE 0x400, field 0");
    write_reg(RegSlewRate, 32'd501);
    expect_reg(RegSlewRate, 32'd500, "SLEW_RATE 501");

    // SLEW_OFFSET acts on the merged word: byte 0 of 05 over 0 is +5 ns,
    // where the bus word alone would be -251 ns
    write_reg(RegSlewOffset, 32'h0);
    strobe_write(RegSlewOffset, 32'hFFFF_FF05, 4'b0001);
    cycles(8);
    read_reg(RegPhcStatus, value);
    check(value[5], $sformatf("PHC_STATUS %08h without a slew after SLEW_OFFSET", value));
    wait_ns(12_000.0);
    read_reg(RegPhcStatus, value);
    check(!value[5], $sformatf(
          "PHC_STATUS %08h: a 5 ns slew at 500 ppm still active after 12 us", value));
    check_time_read();
    write_reg(RegSlewRate, 32'd100);

    // SERVO_CLAMP saturates at 900 ppm, and reads 0 without the servo
    strobe_write(ProbeServoClamp, 32'h0090_0000, 4'b0100);
    strobe_write(ProbeServoClamp, 32'hFF00_0000, 4'b1000);
    expect_reg(ProbeServoClamp, minimal_build ? 32'h0 : 32'h0384_0000, "SERVO_CLAMP byte 3 FF");
    write_reg(ProbeServoClamp, 32'h0383_FFFF);
    expect_reg(ProbeServoClamp, minimal_build ? 32'h0 : 32'h0383_FFFF, "SERVO_CLAMP under 900 ppm");
    write_reg(ProbeServoClamp, 32'hFFFF_FFFF);
    expect_reg(ProbeServoClamp, minimal_build ? 32'h0 : 32'h0384_0000, "SERVO_CLAMP all ones");
    write_reg(ProbeServoClamp, 32'h0);

    // RING_LOG2 through its low byte
    strobe_write(RegRingLog2, 32'hFFFF_FF1F, 4'b0001);
    expect_reg(RegRingLog2, 32'd30, "RING_LOG2 1F");
    strobe_write(RegRingLog2, 32'h0, 4'b0001);
    expect_reg(RegRingLog2, 32'd12, "RING_LOG2 0");
    strobe_write(RegRingLog2, 32'h0000_0010, 4'b0010);
    expect_reg(RegRingLog2, 32'd12, "RING_LOG2 byte 1 only");

    // Latencies ignore writes while the port is enabled, whatever the strobes
    write_reg(port_reg(1, PortEgress), 32'h1234);
    write_reg(port_reg(1, PortCtrl), 1);
    strobe_write(port_reg(1, PortEgress), 32'h0000_00FF, 4'b0001);
    expect_reg(port_reg(1, PortEgress), 32'h1234, "EGRESS_LAT written while enabled");
    write_reg(port_reg(1, PortCtrl), 0);
    strobe_write(port_reg(1, PortEgress), 32'h0000_00FF, 4'b0001);
    expect_reg(port_reg(1, PortEgress), 32'h12FF, "EGRESS_LAT low byte while disabled");
    write_reg(port_reg(1, PortEgress), 0);

    // SET_NS saturates, and the time write uses the saturated value
    strobe_write(RegSetNs, 32'h3B00_0000, 4'b1000);
    expect_reg(RegSetNs, 32'h3B00_0000, "SET_NS 3B000000");
    strobe_write(RegSetNs, 32'h00FF_0000, 4'b0100);
    expect_reg(RegSetNs, ProbeNsMax, "SET_NS 3BFF0000");
    write_reg(RegSetNs, 32'hFFFF_FFFF);
    expect_reg(RegSetNs, ProbeNsMax, "SET_NS all ones");
    write_reg(RegSetSecLo, 32'd6000);
    write_reg(RegSetSecHi, 32'h0);
    wait_step_done();
    calibrate_time();

    // STEP_NS saturates: seconds -1 and all ones in STEP_NS is a -1 ns step
    write_reg(RegStepNs, 32'h7FFF_FFFF);
    expect_reg(RegStepNs, ProbeNsMax, "STEP_NS 7FFFFFFF");
    write_reg(RegStepSecLo, 32'hFFFF_FFFF);
    strobe_write(RegStepSecHi, 32'h0000_FFFF, 4'b0011);
    step_done_timed("a -1 ns step");
    check_time_read();

    // A request written with no strobe acts on the merged word
    strobe_write(RegStepSecHi, 32'h0000_1234, 4'b0000);
    expect_reg(RegStepSecHi, 32'h0000_FFFF, "STEP_SEC_HI written with no strobe");
    step_done_timed("a step requested with no strobe");
    check_time_read();

    // STATUS W1C by byte: bits 1:0 stay under a byte 1 write
    step_request(0, 32'd100);
    step_request(0, 32'd100);
    cycles(1000);
    strobe_write(RegStatus, 32'hFFFF_FFFF, 4'b0010);
    read_reg(RegStatus, value);
    check(value[1:0] == 2'b11, $sformatf("STATUS %08h after a W1C of byte 1 only", value));
    strobe_write(RegStatus, 32'h0000_0001, 4'b0001);
    read_reg(RegStatus, value);
    check(value[1:0] == 2'b10, $sformatf("STATUS %08h after a W1C of bit 0", value));
    clear_status(32'h3);

    // The shadow holds across reads until the next TIME_NS read
    read_time(seen, expected, valid);
    frac_word = 32'(seen.nf % NfPerNs);
    cycles(600);
    expect_reg(RegTimeSecLo, 32'(seen.sec), "TIME_SEC_LO 600 cycles after TIME_NS");
    expect_reg(RegTimeFrac, frac_word, "TIME_FRAC 600 cycles after TIME_NS");
    read_reg(RegTimeSecHi, value);
    check(value[15:0] == 16'(seen.sec >> 32) && value[19:16] == 4'(phc.epoch), $sformatf(
          "TIME_SEC_HI %08h 600 cycles after TIME_NS", value));

    // Back-to-back time reads across the carry into second bit 32
    time_write(64'h0000_FFFF_FFFF, 32'd999_996_000);
    wait_step_done();
    calibrate_time();
    before_second = 0;
    after_second  = 0;
    for (int i = 0; i < 150; i++) begin
      tb_time_t shadow;
      tb_time_t model;
      bit       anchored;
      real      difference;
      read_time(shadow, model, anchored);
      difference = tb_diff_ns(shadow, model);
      check(anchored && difference > -0.5 && difference < 0.5, $sformatf(
            "time read near the second: %s, model %s", tb_str(shadow), tb_str(model)));
      if (shadow.sec == 64'h0_FFFF_FFFF) before_second++;
      if (shadow.sec == 64'h1_0000_0000) after_second++;
    end
    check(before_second > 0 && after_second > 0, $sformatf(
          "time reads did not span the second: %0d before, %0d after", before_second, after_second
          ));

    // Every setting written away from its reset value, then a core reset
    // alone, and every register read against its reset value
    foreach (regs.list[i]) begin
      elt_reg r = regs.list[i];
      if (r.skip_bash || r.rw_mask == 0 || r.volatile_mask == 32'hFFFF_FFFF) continue;
      write_reg(r.addr, $urandom | 32'h1);
    end
    write_reg(RegFreqAdj, 32'(-777 * 65536));
    write_reg(RegAddendFrac, 32'h0);
    write_reg(RegAddendInt, 32'h3);
    step_request(0, 32'd5000);
    cycles(150);
    @(posedge clk);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    @(posedge clk);
    begin
      logic [31:0] data;
      bit          err;
      u_apb.transfer(1'b0, ApbAddrWidth'(RegSlewRate), 32'h0, 4'h0, data, err, 1'b1);
    end
    foreach (regs.list[i]) begin
      if (regs.list[i].volatile_mask != 32'hFFFF_FFFF) read_reg(regs.list[i].addr, value);
    end
    expect_reg(RegPhcStatus, 32'h0, "PHC_STATUS after the core reset");
    expect_reg(RegStatus, 32'h0, "STATUS after the core reset");
    check_addend(AddendNominal, 0, 0, "addend after the core reset");
    read_reg(RegTimeNs, value);
    expect_reg(RegTimeSecLo, 32'h0, "TIME_SEC_LO after the core reset");
    expect_reg(RegTimeSecHi, 32'h0, "TIME_SEC_HI after the core reset");
    cycles(2000);
    expect_reg(RegPhcStatus, 32'h0, "PHC_STATUS 2000 cycles after the core reset");

    figure($sformatf("%s.worst_addend_error_lsb", tag), $sformatf("%.0f", probe_worst_addend_lsb));
    figure($sformatf("%s.reads_before_second", tag), $sformatf("%0d", before_second));
    figure($sformatf("%s.reads_after_second", tag), $sformatf("%0d", after_second));
    figure($sformatf("%s.step_done_after_apply_ns", tag), $sformatf("%.1f", probe_worst_done_ns));
    figure($sformatf("%s.register_mismatches", tag), $sformatf("%0d", regs.mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // A servo step meeting a host step or time write
  // ---------------------------------------------------------------------------

  // The host request's access phase ends `gap` core cycles after the one of
  // the SERVO_OFFSET write. A request that meets the servo's step in one
  // cycle wins, a step and a time write alike, so the servo may win only
  // from one and the same gap on for both kinds.
  localparam int ProbeGapMin = 2;
  localparam int ProbeGapMax = 17;
  localparam int ProbeServoStepNs = -3000;
  localparam int ProbeHostStepNs = 5000;

  task automatic met_request(bit time_kind, int gap, output bit servo_won);
    logic     [31:0] data;
    bit              err;
    bit       [31:0] value;
    tb_time_t        seen;
    tb_time_t        model;
    tb_time_t        unstepped;
    tb_time_t        servo_result;
    bit              anchored;
    real             host_error;
    real             servo_error;
    real             tolerance;
    int              epoch_before;
    string           what;
    realtime         limit;
    what =
        $sformatf("%s %0d cycles after the servo sample", time_kind ? "time write" : "step", gap);
    tolerance = time_kind ? 3.0 : 0.5;
    epoch_before = phc.epoch;
    clear_status(32'h3);
    if (time_kind) begin
      write_reg(RegSetNs, 32'd500_000_000);
      write_reg(RegSetSecLo, 32'(8000 + gap));
    end else begin
      write_reg(RegStepNs, 32'(ProbeHostStepNs));
      write_reg(RegStepSecLo, 32'h0);
    end

    @(posedge clk);
    u_apb.transfer(1'b1, ApbAddrWidth'(RegServoOffset), 32'(-ProbeServoStepNs * 256), 4'hF, data,
                   err, 1'b1);
    cycles(gap - 2);
    u_apb.transfer(1'b1, ApbAddrWidth'(time_kind ? RegSetSecHi : RegStepSecHi), 32'h0, 4'hF, data,
                   err, 1'b1);
    limit = $realtime + 20_000.0;

    do begin
      cycles(64);
      read_reg(RegPhcStatus, value);
    end while (value[4] && $realtime < limit);
    check(!value[4], $sformatf("%s: step still pending", what));
    read_reg(RegStatus, value);
    check(value[StatusStepDone], $sformatf("%s: STATUS %08h without STEP_DONE", what, value));
    read_time(seen, model, anchored);
    check(anchored && phc.epoch == epoch_before + 1, $sformatf(
          "%s: model epoch %0d from %0d", what, phc.epoch, epoch_before));

    // The model took the host's request, so the servo's alternative is the
    // model's time without its own step, plus the servo's step
    unstepped = tb_sub(model, phc.epoch_step[phc.epoch]);
    servo_result = tb_add(unstepped, tb_make(-1, 1_000_000_000 + ProbeServoStepNs, 0));
    host_error = tb_diff_ns(seen, model);
    servo_error = tb_diff_ns(seen, servo_result);
    servo_won = (servo_error > -tolerance && servo_error < tolerance);
    check((host_error > -tolerance && host_error < tolerance) || servo_won, $sformatf(
          "%s: PHC %s, host's request gives %s, servo's step gives %s",
          what,
          tb_str(
              seen
          ),
          tb_str(
              model
          ),
          tb_str(
              servo_result
          )
          ));
    if (minimal_build) begin
      check(!servo_won && !value[StatusStepRefused], $sformatf(
            "%s: STATUS %08h, servo won %0b in a build without the servo", what, value, servo_won));
    end else begin
      check(value[StatusStepRefused], $sformatf("%s: STATUS %08h without STEP_REFUSED", what, value
            ));
    end
    // A servo win moves the model onto the servo's step, which says nothing
    // about how the PHC takes a time write
    if (servo_won) begin
      phc.calibrate(tb_sub(seen, model));
      phc.write_offset = tb_sub(phc.write_offset, tb_sub(seen, model));
    end else if (time_kind) begin
      phc.calibrate(tb_sub(seen, model));
    end
    read_reg(ProbeServoLastOffset, value);
    check(value == (minimal_build ? 32'h0 : 32'(-ProbeServoStepNs * 256)), $sformatf(
          "%s: SERVO_LAST_OFFSET %08h", what, value));
    clear_status(32'h3);
    cycles(200);
  endtask

  task automatic test_probe_step_meet();
    string tag;
    int    first_servo_win[2];
    int    servo_wins[2];
    bit    servo_won;
    tag = minimal_build ? "probe_step_meet_minimal" : "probe_step_meet";
    reset_all();
    time_write(64'd7000, 32'd0);
    wait_step_done();
    calibrate_time();
    write_reg(ProbeServoStepTh, 32'd50);
    write_reg(RegServoCtrl, 32'h3);
    for (int kind = 0; kind < 2; kind++) begin
      first_servo_win[kind] = -1;
      servo_wins[kind] = 0;
      for (int gap = ProbeGapMin; gap <= ProbeGapMax; gap++) begin
        met_request(kind[0], gap, servo_won);
        if (servo_won) begin
          servo_wins[kind]++;
          if (first_servo_win[kind] < 0) first_servo_win[kind] = gap;
        end else begin
          check(first_servo_win[kind] < 0, $sformatf(
                "%s: host request %0d cycles after the sample won after the servo won at %0d",
                kind ? "time write" : "step",
                gap,
                first_servo_win[kind]
                ));
        end
      end
      figure($sformatf("%s.%s_first_servo_win_gap", tag, kind ? "time_write" : "step"), $sformatf(
             "%0d", first_servo_win[kind]));
    end
    if (minimal_build) begin
      check(servo_wins[0] == 0 && servo_wins[1] == 0, "a servo step applied without the servo");
    end else begin
      check(first_servo_win[0] >= 0, "the servo step never won, even 17 cycles after the sample");
      check(first_servo_win[0] == first_servo_win[1], $sformatf(
            "a step lost to the servo from gap %0d, a time write from gap %0d",
            first_servo_win[0],
            first_servo_win[1]
            ));
    end
    check_time_read();

    // FREQ_ADJ is stored but not applied while the servo runs, and is put in
    // force when the servo is disabled. The model applies every write, so no
    // time is read after this.
    write_reg(RegFreqAdj, 32'(500 * 65536));
    check_addend(AddendNominal, minimal_build ? 500 * 65536 : 0, 200,
                 "FREQ_ADJ written with the servo enabled");
    write_reg(RegServoCtrl, 32'h0);
    check_addend(AddendNominal, 500 * 65536, 200, "servo disabled after a FREQ_ADJ write");
    figure($sformatf("%s.steps_applied", tag), $sformatf("%0d", phc.steps_applied));
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
  endtask

  // ---------------------------------------------------------------------------
  // Completion FIFO contents, arming and the seconds rebuild
  // ---------------------------------------------------------------------------

  // Sends two-step frames on one port until the model holds count more
  // captures, then lets the merger pass them on
  task automatic make_captures(int p, int count);
    int      start;
    realtime limit;
    start = two_step_queue[p].size();
    two_step_port_pct[p] = 100;
    traffic_on[p] = 1;
    limit = $realtime + 20_000.0;
    while (two_step_queue[p].size() < start + count && $realtime < limit) @(posedge port_clk[p]);
    traffic_on[p] = 0;
    while (!engine_idle(p) && $realtime < limit) cycles(8);
    two_step_port_pct[p] = 0;
    check(two_step_queue[p].size() >= start + count, $sformatf(
          "port %0d made %0d of %0d captures", p, two_step_queue[p].size() - start, count));
    wait_ns(3000.0);
  endtask

  task automatic expect_fill(int p, int fill, bit overflow, string what);
    bit [31:0] value;
    read_reg(port_reg(p, PortTsStatus), value);
    check(value[4:0] == 5'(fill) && value[8] == overflow, $sformatf(
          "%s: port %0d TS_STATUS %08h, expected fill %0d and overflow %0b",
          what,
          p,
          value,
          fill,
          overflow
          ));
  endtask

  // Four words back to back; the capture must be the model's oldest
  task automatic read_capture(int p, string what);
    bit [31:0] frame_id;
    bit [31:0] ns_word;
    bit [31:0] sec_low;
    bit [31:0] sec_high;
    @(posedge clk);
    read_now(port_reg(p, PortTsFrameId), frame_id);
    read_now(port_reg(p, PortTsNs), ns_word);
    read_now(port_reg(p, PortTsSecLo), sec_low);
    read_now(port_reg(p, PortTsSecHi), sec_high);
    if (two_step_queue[p].size() == 0) begin
      check(0, $sformatf("%s: port %0d has no capture in the model", what, p));
      return;
    end
    check(
        frame_id == two_step_queue[p][0].frame_id, $sformatf(
        "%s: port %0d capture %08h, expected %08h", what, p, frame_id, two_step_queue[p][0].frame_id
        ));
    two_step_check(p, frame_id, ns_word, sec_low, sec_high);
  endtask

  task automatic read_empty(int p, string what);
    bit [31:0] words[4];
    @(posedge clk);
    read_now(port_reg(p, PortTsFrameId), words[0]);
    read_now(port_reg(p, PortTsNs), words[1]);
    read_now(port_reg(p, PortTsSecLo), words[2]);
    read_now(port_reg(p, PortTsSecHi), words[3]);
    check(words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0, $sformatf(
          "%s: empty port %0d read %08h %08h %08h %08h",
          what,
          p,
          words[0],
          words[1],
          words[2],
          words[3]
          ));
  endtask

  // An arming read whose setup phase ends `offset` core edges after the edge
  // at which the model applies the pending step. At a rising edge the model
  // has ticked every edge before it, so the step applies m - 1 edges on,
  // where m is the remaining lead in addend increments rounded up.
  task automatic read_capture_at_step(int p, int offset, output int seen_offset);
    longint         remaining;
    longint         edges_left;
    realtime        arming_edge;
    bit      [31:0] frame_id;
    bit      [31:0] ns_word;
    bit      [31:0] sec_low;
    bit      [31:0] sec_high;
    real            period;
    period = 1000.0 / CoreMhz;
    forever begin
      @(posedge clk);
      if (phc.step_pending) begin
        remaining  = StepLeadNf - phc.step_elapsed;
        edges_left = (remaining + phc.last_increment - 1) / phc.last_increment;
      end else begin
        edges_left = 1 - $rtoi(($realtime - phc.step_applied_at) / period + 0.5);
      end
      if (edges_left - 2 + offset <= 0) break;
    end
    check(edges_left - 2 + offset == 0, $sformatf(
          "arming read %0d edges from the step could not be placed", offset));
    arming_edge = $realtime + period;
    read_now(port_reg(p, PortTsFrameId), frame_id);
    read_now(port_reg(p, PortTsNs), ns_word);
    read_now(port_reg(p, PortTsSecLo), sec_low);
    read_now(port_reg(p, PortTsSecHi), sec_high);
    wait_step_done();
    seen_offset = $rtoi((arming_edge - phc.step_applied_at) / period + (arming_edge >=
                                                                        phc.step_applied_at ?
                                                                        0.5 : -0.5));
    check(frame_id == two_step_queue[p][0].frame_id, $sformatf(
          "arming read %0d edges from a step: capture %08h, expected %08h",
          seen_offset,
          frame_id,
          two_step_queue[p][0].frame_id
          ));
    two_step_check(p, frame_id, ns_word, sec_low, sec_high);
  endtask

  task automatic test_probe_ts_fifo();
    bit [31:0] value;
    bit [31:0] frame_id;
    int        dropped;
    int        before_wrap;
    int        after_wrap;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 2;
      gap_max[p] = 6;
    end
    bring_up();
    traffic(4'b0001, 1);
    wait_ns(2000.0);

    // Empty FIFO
    expect_fill(1, 0, 0, "before any capture");
    read_empty(1, "before any capture");
    read_reg(port_reg(1, PortTsSecHi), value);
    check(value == 0, $sformatf("TS_SEC_HI of an empty FIFO read %08h", value));

    // Six captures into a FIFO of four: the newest two are dropped
    make_captures(1, 6);
    expect_fill(1, 4, 1, "after six captures");
    read_reg(RegStatus, value);
    check(value[StatusTsOverflow] && value[StatusTsReady], $sformatf(
          "STATUS %08h after six captures", value));
    for (int i = 0; i < 4; i++) begin
      read_capture(1, $sformatf("overflowed FIFO, read %0d", i));
      expect_fill(1, 3 - i, 1, $sformatf("overflowed FIFO after read %0d", i));
    end
    dropped = two_step_queue[1].size();
    check(dropped >= 2, $sformatf("%0d captures beyond the four kept", dropped));
    two_step_dropped += dropped;
    two_step_queue[1].delete();
    read_empty(1, "after the four kept were read");
    strobe_write(port_reg(1, PortTsStatus), 32'h0000_0100, 4'b0001);
    expect_fill(1, 0, 1, "after a W1C of byte 0 only");
    write_reg(port_reg(1, PortTsStatus), 32'h0000_0100);
    expect_fill(1, 0, 0, "after the overflow W1C");
    clear_status(32'(1) << StatusTsOverflow | 32'(1) << StatusTsReady);

    // Arming moves between ports
    make_captures(1, 2);
    make_captures(2, 2);
    expect_fill(1, two_step_queue[1].size(), 0, "before the arming moves");
    expect_fill(2, two_step_queue[2].size(), 0, "before the arming moves");
    @(posedge clk);
    read_now(port_reg(1, PortTsFrameId), frame_id);
    check(frame_id == two_step_queue[1][0].frame_id, $sformatf(
          "port 1 TS_FRAME_ID %08h, expected %08h", frame_id, two_step_queue[1][0].frame_id));
    read_now(port_reg(2, PortTsFrameId), frame_id);
    check(frame_id == two_step_queue[2][0].frame_id, $sformatf(
          "port 2 TS_FRAME_ID %08h, expected %08h", frame_id, two_step_queue[2][0].frame_id));
    read_now(port_reg(1, PortTsNs), value);
    check(value == 0, $sformatf("port 1 TS_NS %08h after the arming moved to port 2", value));
    read_now(port_reg(1, PortTsSecLo), value);
    check(value == 0, $sformatf("port 1 TS_SEC_LO %08h after the arming moved to port 2", value));
    read_now(port_reg(1, PortTsSecHi), value);
    check(value == 0, $sformatf("port 1 TS_SEC_HI %08h after the arming moved to port 2", value));
    expect_fill(1, two_step_queue[1].size(), 0, "after a TS_SEC_HI read that was not armed");
    begin
      bit [31:0] ns_word;
      bit [31:0] sec_low;
      bit [31:0] sec_high;
      @(posedge clk);
      read_now(port_reg(2, PortTsNs), ns_word);
      read_now(port_reg(2, PortTsSecLo), sec_low);
      read_now(port_reg(2, PortTsSecHi), sec_high);
      two_step_check(2, frame_id, ns_word, sec_low, sec_high);
    end
    expect_fill(2, two_step_queue[2].size(), 0, "after the moved arming popped port 2");
    read_capture(1, "port 1 after the arming came back");

    // A TS_FRAME_ID read of an empty port clears the arming
    @(posedge clk);
    read_now(port_reg(1, PortTsFrameId), frame_id);
    read_now(port_reg(3, PortTsFrameId), value);
    check(value == 0, $sformatf("empty port 3 TS_FRAME_ID %08h", value));
    read_now(port_reg(1, PortTsSecHi), value);
    check(value == 0, $sformatf("port 1 TS_SEC_HI %08h after the arming was cleared", value));
    expect_fill(1, two_step_queue[1].size(), 0, "after the arming was cleared");
    read_capture(1, "port 1 after the arming was cleared");
    read_capture(2, "port 2 last capture");
    read_empty(1, "port 1 emptied");
    read_empty(2, "port 2 emptied");

    // Captures of the previous epoch, read after a time write 700 s on: the
    // seconds are the capture's own, not the nearest to the new time
    make_captures(1, 3);
    time_write(64'd1700, 32'd0);
    wait_step_done();
    calibrate_time();
    while (two_step_queue[1].size() > 0) read_capture(1, "capture from before a time write");
    read_empty(1, "after the time write");

    // And after a negative step of 3 s
    make_captures(1, 2);
    step_request(-64'sd3, 32'd0);
    wait_step_done();
    check_time_read();
    while (two_step_queue[1].size() > 0) read_capture(1, "capture from before a -3 s step");

    // Arming reads around the edge at which a step of 700 s either way
    // applies: the seconds are exact either side
    host_rdptr_hold = 1;
    for (int offset = -3; offset <= 3; offset++) begin
      int seen_offset;
      make_captures(1, 1);
      while (two_step_queue[1].size() > 1) read_capture(1, "capture ahead of the step read");
      clear_status(32'h3);
      if (offset % 2 == 0) step_request(64'd700, 32'd0);
      else step_request(-64'sd700, 32'd0);
      read_capture_at_step(1, offset, seen_offset);
      check(seen_offset == offset, $sformatf(
            "arming read planned %0d edges from the step, made %0d", offset, seen_offset));
      check_time_read();
    end
    host_rdptr_hold = 0;

    // A port reset leaves the queued captures in place
    make_captures(1, 3);
    expect_fill(1, two_step_queue[1].size(), 0, "before the port reset");
    port_rst_n[1] = 1'b0;
    wait_ns(80.0);
    port_rst_n[1]  = 1'b1;
    port_locked[1] = 0;
    wait_ns(1000.0);
    expect_fill(1, two_step_queue[1].size(), 0, "after the port reset");
    while (two_step_queue[1].size() > 0) read_capture(1, "capture queued across a port reset");
    read_empty(1, "after the port reset");
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    check(sb.excl_records[1] > 0 && sb.excl_reason[1][ReasonPortReset],
          "no exclusion record for the port 1 reset");

    // Captures again once the port is back
    make_captures(1, 2);
    while (two_step_queue[1].size() > 0) read_capture(1, "capture after the port returned");

    // Captures on both sides of the 1,024 s wrap of their 10-bit seconds,
    // which is also the carry into second bit 32, read by the host as they
    // come, one frame every 0.55 us or more
    gap_min[1] = 200;
    gap_max[1] = 240;
    time_write(64'h0_FFFF_FFFF, 32'd999_994_000);
    wait_step_done();
    calibrate_time();
    before_wrap = two_step_reads;
    dropped = two_step_dropped;
    two_step_port_pct[1] = 100;
    two_step_service = 1;
    traffic_on[1] = 1;
    while (phc.now.sec < 64'h1_0000_0000) @(posedge clk);
    before_wrap = two_step_reads + two_step_queue[1].size() - before_wrap;
    after_wrap  = two_step_reads + two_step_queue[1].size();
    wait_ns(8000.0);
    traffic_on[1] = 0;
    while (!engine_idle(1)) cycles(8);
    two_step_port_pct[1] = 0;
    wait_ns(3000.0);
    two_step_service = 0;
    for (int i = 0; i < 4; i++) two_step_poll(1);
    after_wrap = two_step_reads - after_wrap;
    check(two_step_queue[1].size() == 0, $sformatf(
          "%0d captures near the wrap never read", two_step_queue[1].size()));
    check(before_wrap >= 3 && after_wrap >= 3, $sformatf(
          "%0d captures before second 2^32 and %0d after it", before_wrap, after_wrap));
    check(two_step_dropped == dropped, $sformatf(
          "%0d captures near the wrap dropped", two_step_dropped - dropped));
    expect_fill(1, 0, 0, "after the captures near the wrap");
    read_reg(RegStatus, value);
    check(!value[StatusTsOverflow], $sformatf("STATUS %08h after the captures near the wrap", value
          ));
    figure("probe_ts_fifo.captures_before_wrap", $sformatf("%0d", before_wrap));
    figure("probe_ts_fifo.captures_after_wrap", $sformatf("%0d", after_wrap));
    drain();
    closing_checks(0, "probe_ts_fifo");
    report_figures("probe_ts_fifo");
    report_completion("probe_ts_fifo");
  endtask

  // ---------------------------------------------------------------------------
  // Steps at second edges, past an epoch wrap, with ports out
  // ---------------------------------------------------------------------------

  task automatic timed_step(longint sec, int unsigned ns, string what);
    bit [31:0] value;
    clear_status(32'h3);
    step_request(sec, ns);
    cycles(4);
    read_reg(RegPhcStatus, value);
    check(value[4], $sformatf("%s: PHC_STATUS %08h without a pending step", what, value));
    step_done_timed(what);
    check_time_read();
  endtask

  // Every port locked and included, with its filtered error a sign-extended
  // 24-bit word
  task automatic check_port_words(string what);
    bit [31:0] status;
    bit [31:0] error;
    bit [31:0] streams;
    read_reg(RegStreamIncl, streams);
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(port_reg(p, PortStatus), status);
      read_reg(port_reg(p, PortPhaseErr), error);
      check(status[5:0] == (has_rx ? 6'h3B : 6'h1B) && status[31:6] == 0, $sformatf(
            "%s: port %0d status %08h", what, p, status));
      check(streams[2*p+:2] == (has_rx ? 2'b11 : 2'b01), $sformatf(
            "%s: STREAM_INCL %08h for port %0d", what, streams, p));
      check(error[31:23] == '0 || error[31:23] == '1, $sformatf(
            "%s: port %0d PORT_PHASE_ERR %08h is not a sign-extended 24-bit word", what, p, error));
    end
  endtask

  task automatic test_probe_steps();
    bit       [31:0] value;
    tb_time_t        seen;
    tb_time_t        expected;
    bit              valid;
    int              steps;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 3;
    end
    ptp_tx_pct = 25;
    ptp_tx_mix = TxMixSyncs;
    sync_correction_garbage = 1;
    set_rx_ptp(4, 20, 0);
    u_mem.set_latency(300);
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);

    // T before the second, the stepped time after it
    time_write(64'd1001, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_model_ns(1001, 999_996_500, "request 3.5 us before the second");
    timed_step(0, 32'd2000, "+2 us step across the second");
    read_time(seen, expected, valid);
    check(seen.sec == 64'd1002, $sformatf("PHC at %s after the step across the second", tb_str(seen)
          ));

    // T after the second, the stepped time back before it
    time_write(64'd1003, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_model_ns(1003, 999_998_900, "request 1.1 us before the second");
    timed_step(-64'sd1, 32'd999_998_500, "-1.5 us step back across the second");
    wait_ns(3000.0);

    // A zero step and a step of exactly -1 s
    timed_step(0, 32'd0, "zero step");
    wait_ns(2000.0);
    timed_step(-64'sd1, 32'd0, "-1 s step");
    wait_ns(2000.0);

    // A time write while a step is pending is refused and changes nothing
    step_request(0, 32'd800);
    time_write(64'd4000, 32'd0);
    cycles(8);
    read_reg(RegStatus, value);
    check(value[StatusStepRefused], $sformatf("STATUS %08h after a time write during a step", value
          ));
    step_done_timed("step with a refused time write behind it");
    check_time_read();
    wait_ns(2000.0);

    // Port 3 disabled: the step completes without it, and it comes back
    set_enable_quiet(3, 0);
    port_locked[3] = 0;
    timed_step(0, 32'd700, "+700 ns step with port 3 disabled");
    wait_ns(2000.0);
    set_enable_quiet(3, 1);
    wait_locked(4'b1000, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);

    // Port 2 held in reset through a step
    port_rst_n[2]  = 1'b0;
    port_locked[2] = 0;
    wait_ns(200.0);
    timed_step(-64'sd1, 32'd999_999_100, "-900 ns step with port 2 in reset");
    port_rst_n[2] = 1'b1;
    wait_locked(4'b0100, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    read_reg(port_reg(2, PortStatus), value);
    check(value[1:0] == 2'b11, $sformatf("port 2 status %08h after its return", value));

    // Port 1 reset and port 0 disabled while a step is pending
    clear_status(32'h3);
    step_request(0, 32'd1500);
    wait_ns(500.0);
    port_rst_n[1]  = 1'b0;
    port_locked[1] = 0;
    wait_ns(100.0);
    port_rst_n[1] = 1'b1;
    wait_ns(500.0);
    write_reg(port_reg(0, PortCtrl), 0);
    port_locked[0] = 0;
    step_done_timed("step with port 1 reset and port 0 disabled after the request");
    check_time_read();
    wait_ns(1000.0);
    write_reg(port_reg(0, PortCtrl), 1);
    wait_locked(4'b0011, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);

    // Steps of hundreds of seconds with records, Syncs and RX events in
    // flight: every stamp keeps the seconds of its own epoch
    timed_step(64'd700, 32'd0, "+700 s step");
    wait_ns(3000.0);
    timed_step(-64'sd1000, 32'd500_000_000, "-999.5 s step");
    wait_ns(3000.0);
    check_port_words("after the long steps");

    // Time near zero seconds, stepped back
    time_write(64'd0, 32'd0);
    wait_step_done();
    calibrate_time();
    timed_step(-64'sd1, 32'd999_998_500, "-1.5 us step at second 0");
    read_time(seen, expected, valid);
    check(seen.sec == 0, $sformatf("PHC at %s after the step at second 0", tb_str(seen)));
    wait_ns(3000.0);

    // Seconds carrying into bit 32 and into bit 47 under traffic, and a step
    // back across bit 32
    time_write(64'h0000_FFFF_FFFF, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_ns(12_000.0);
    read_time(seen, expected, valid);
    check(seen.sec == 64'h1_0000_0000, $sformatf("PHC at %s after second 2^32 - 1", tb_str(seen)));
    timed_step(-64'sd1, 32'd0, "-1 s step back across second 2^32");
    wait_ns(3000.0);
    time_write(64'h7FFF_FFFF_FFFF, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    wait_ns(12_000.0);
    read_time(seen, expected, valid);
    check(seen.sec == 64'h8000_0000_0000, $sformatf("PHC at %s after second 2^47 - 1", tb_str(seen)
          ));

    // Steps back to back until the epoch has wrapped, under traffic, with a
    // slew at its ceiling running through them
    write_reg(RegSlewRate, 32'd500);
    write_reg(RegSlewOffset, 32'd25);
    steps = 0;
    while (phc.epoch < 26) begin
      if (steps % 2 == 0) timed_step(0, 32'd300, "+300 ns step of the run");
      else timed_step(-64'sd1, 32'd999_999_800, "-200 ns step of the run");
      steps++;
    end
    read_reg(RegPhcStatus, value);
    check(value[3:0] == 4'(phc.epoch), $sformatf(
          "PHC_STATUS epoch %0d after the wrap, model %0d", value[3:0], phc.epoch % 16));
    check(value[5] == (phc.slew_left != 0), $sformatf(
          "PHC_STATUS %08h with %.3f ns of slew left in the model",
          value,
          real'(phc.slew_left) / NfPerNsReal
          ));
    while (phc.slew_left != 0) cycles(100);
    check_time_read();
    wait_ns(5000.0);
    check_port_words("after the epoch wrap");
    drain();
    // One inclusion at bring-up, then one exclusion and one inclusion each
    for (int p = 0; p < NumPorts; p++) begin
      check(sb.excl_records[p] == 1 && sb.incl_records[p] == 2, $sformatf(
            "port %0d: %0d exclusion and %0d inclusion records, expected 1 and 2",
            p,
            sb.excl_records[p],
            sb.incl_records[p]
            ));
    end
    check(probe_early_done == 0, $sformatf("%0d STEP_DONE reads before T", probe_early_done));
    closing_checks(0, "probe_steps");
    ptp.check_pcap(pcap_path());
    check(ptp.rx_records > 0, "no RX PTP record reached the host");
    report_figures("probe_steps");
    report_one_step("probe_steps");
    report_rx("probe_steps");
    figure("probe_steps.steps_applied", $sformatf("%0d", phc.steps_applied));
    figure("probe_steps.step_done_after_apply_ns", $sformatf("%.1f", probe_worst_done_ns));
    figure("probe_steps.worst_time_read_ns", $sformatf("%.3f", worst_time_read_ns));
  endtask

  initial begin
    wait (test_started);
    if (test_name == "probe_regs") begin
      test_probe_regs();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_step_meet") begin
      test_probe_step_meet();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_ts_fifo") begin
      test_probe_ts_fifo();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_steps") begin
      test_probe_steps();
      test_finished = 1;
    end
  end
