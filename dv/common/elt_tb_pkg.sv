`timescale 1ns / 1fs
// Testbench reference model, register model and scoreboard
package elt_tb_pkg;
  import elt_pkg::*;
  import elt_servo_model_pkg::*;

  // Check accounting
  int checks_passed;
  int checks_failed;
  int errors_printed;
  int failure_kinds[string];
  string failure_first[string];
  bit trace_stamps;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      begin
        string kind_key;
        kind_key = what.substr(0, (what.len() > 24) ? 23 : what.len() - 1);
        if (!failure_kinds.exists(kind_key)) failure_first[kind_key] = what;
        failure_kinds[kind_key]++;
      end
      if (errors_printed < 40) begin
        $display("%t ERROR %s", $realtime, what);
        errors_printed++;
      end
    end
  endfunction

  function automatic void report_failure_kinds();
    foreach (failure_kinds[k])
    $display("  failures: %0d, first: %s", failure_kinds[k], failure_first[k]);
  endfunction

  function automatic void figure(string name, string value);
    $display("FIGURE %s %s", name, value);
  endfunction

  // Time as seconds plus nanoseconds scaled by 2^32
  typedef struct {
    longint sec;
    longint nf;
  } tb_time_t;

  localparam longint NfPerNs = 64'sh1_0000_0000;
  localparam longint NfPerSec = 64'sd1_000_000_000 * NfPerNs;
  localparam real NfPerNsReal = 4294967296.0;

  function automatic tb_time_t tb_norm(longint sec, longint nf);
    tb_time_t result;
    while (nf >= NfPerSec) begin
      nf -= NfPerSec;
      sec++;
    end
    while (nf < 0) begin
      nf += NfPerSec;
      sec--;
    end
    result.sec = sec;
    result.nf  = nf;
    return result;
  endfunction

  function automatic tb_time_t tb_make(longint sec, longint ns, longint frac);
    return tb_norm(sec, ns * NfPerNs + frac);
  endfunction

  function automatic tb_time_t tb_add(tb_time_t a, tb_time_t b);
    return tb_norm(a.sec + b.sec, a.nf + b.nf);
  endfunction

  function automatic tb_time_t tb_sub(tb_time_t a, tb_time_t b);
    return tb_norm(a.sec - b.sec, a.nf - b.nf);
  endfunction

  function automatic tb_time_t tb_add_nf(tb_time_t a, longint nf);
    return tb_norm(a.sec, a.nf + nf);
  endfunction

  // Seconds apart, modulo the PHC's 48-bit wrap
  function automatic longint tb_sec_diff(tb_time_t a, tb_time_t b);
    longint difference;
    difference = (a.sec - b.sec) & 64'h0000_FFFF_FFFF_FFFF;
    return (difference >= 64'sh0000_8000_0000_0000) ? difference - 64'sh0001_0000_0000_0000 :
        difference;
  endfunction

  function automatic real tb_diff_ns(tb_time_t a, tb_time_t b);
    return real'(tb_sec_diff(a, b)) * 1.0e9 + real'(a.nf - b.nf) / NfPerNsReal;
  endfunction

  function automatic bit tb_ge(tb_time_t a, tb_time_t b);
    return (tb_sec_diff(a, b) > 0) || ((tb_sec_diff(a, b) == 0) && (a.nf >= b.nf));
  endfunction

  function automatic string tb_str(tb_time_t t);
    return $sformatf("%0d.%09d", t.sec, t.nf / NfPerNs);
  endfunction

  // Build selection
  bit minimal_build;
  bit has_rx;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  typedef enum int {
    SpecNone,
    SpecStepNs,
    SpecRingLog2,
    SpecLatency,
    SpecW1sCtrl,
    SpecSlewRate,
    SpecServoClamp,
    SpecFreqAdj,
    SpecAddendInt
  } reg_special_e;

  // Rate words the register block keeps: FREQ_ADJ within 900 ppm and the
  // addend base within 10 ppm of nominal
  localparam longint AddendNominal = 64'h02_C71C_71C7;
  localparam int FreqAdjBound = 900 * 65536;

  function automatic int bound_freq_adj(int word);
    if (word > FreqAdjBound) return FreqAdjBound;
    if (word < -FreqAdjBound) return -FreqAdjBound;
    return word;
  endfunction

  function automatic longint bound_addend_base(longint base);
    longint span;
    span = longint'($floor(real'(AddendNominal) * 10.0e-6));
    if (base > AddendNominal + span) return AddendNominal + span;
    if (base < AddendNominal - span) return AddendNominal - span;
    return base;
  endfunction

  class elt_reg;
    string               name;
    int unsigned         addr;
    bit           [31:0] reset_value;
    bit           [31:0] rw_mask;
    bit           [31:0] w1c_mask;
    bit           [31:0] w1s_mask;
    bit           [31:0] volatile_mask;
    bit                  skip_bash;
    reg_special_e        special;
    int                  port;
    bit           [31:0] mirror;
  endclass

  // Register addresses
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegBuild = 'h004;
  localparam int unsigned RegStatus = 'h010;
  localparam int unsigned RegIntEn = 'h014;
  localparam int unsigned RegTimeNs = 'h040;
  localparam int unsigned RegTimeSecLo = 'h044;
  localparam int unsigned RegTimeSecHi = 'h048;
  localparam int unsigned RegTimeFrac = 'h04C;
  localparam int unsigned RegSetNs = 'h050;
  localparam int unsigned RegSetSecLo = 'h054;
  localparam int unsigned RegSetSecHi = 'h058;
  localparam int unsigned RegStepNs = 'h060;
  localparam int unsigned RegStepSecLo = 'h064;
  localparam int unsigned RegStepSecHi = 'h068;
  localparam int unsigned RegAddendFrac = 'h070;
  localparam int unsigned RegAddendInt = 'h074;
  localparam int unsigned RegFreqAdj = 'h078;
  localparam int unsigned RegAddendCurFrac = 'h07C;
  localparam int unsigned RegAddendCurInt = 'h080;
  localparam int unsigned RegSlewOffset = 'h084;
  localparam int unsigned RegSlewRate = 'h088;
  localparam int unsigned RegPhcStatus = 'h08C;
  localparam int unsigned RegPortBase = 'h100;
  localparam int unsigned RegPortStride = 'h040;
  localparam int unsigned PortCtrl = 'h00;
  localparam int unsigned PortEgress = 'h04;
  localparam int unsigned PortIngress = 'h08;
  localparam int unsigned PortStatus = 'h0C;
  localparam int unsigned PortPhaseErr = 'h10;
  localparam int unsigned PortTsStatus = 'h14;
  localparam int unsigned PortTsFrameId = 'h18;
  localparam int unsigned PortTsNs = 'h1C;
  localparam int unsigned PortTsSecLo = 'h20;
  localparam int unsigned PortTsSecHi = 'h24;
  localparam int unsigned RegTimeoutBound = 'h200;
  localparam int unsigned RegLostCount = 'h204;
  localparam int unsigned RegStreamIncl = 'h208;
  localparam int unsigned RegDmaCtrl = 'h300;
  localparam int unsigned RegDmaStatus = 'h304;
  localparam int unsigned RegRingBaseLo = 'h308;
  localparam int unsigned RegRingBaseHi = 'h30C;
  localparam int unsigned RegRingLog2 = 'h310;
  localparam int unsigned RegRingRdptr = 'h314;
  localparam int unsigned RegRingWrptr = 'h318;
  localparam int unsigned RegWbAddrLo = 'h31C;
  localparam int unsigned RegWbAddrHi = 'h320;
  localparam int unsigned RegModCount = 'h324;
  localparam int unsigned RegModTimer = 'h328;
  localparam int unsigned RegFailAddrLo = 'h32C;
  localparam int unsigned RegFailAddrHi = 'h330;
  localparam int unsigned RegServoCtrl = 'h400;
  localparam int unsigned RegServoOffset = 'h414;
  localparam int unsigned RegRefCtrl = 'h500;

  // STATUS bits
  localparam int StatusStepRefused = 0;
  localparam int StatusStepDone = 1;
  localparam int StatusGap = 2;
  localparam int StatusDmaIrq = 3;
  localparam int StatusDmaError = 4;
  localparam int StatusTsOverflow = 5;
  localparam int StatusTsReady = 6;
  localparam int StatusBits = 13;

  function automatic int unsigned port_reg(int port, int unsigned offset);
    return RegPortBase + RegPortStride * port + offset;
  endfunction

  class elt_reg_model;
    elt_reg by_addr[int unsigned];
    elt_reg list                  [$];
    int     reads;
    int     writes;
    int     mismatches;
    int     status_reads;
    longint addend_base = AddendNominal;

    function void add(string name, int unsigned addr, bit [31:0] reset_value, bit [31:0] rw_mask,
                      bit [31:0] volatile_mask = 0, bit skip_bash = 0,
                      reg_special_e special = SpecNone, int port = -1, bit [31:0] w1c_mask = 0,
                      bit [31:0] w1s_mask = 0);
      elt_reg r = new();
      r.name          = name;
      r.addr          = addr;
      r.reset_value   = reset_value;
      r.rw_mask       = rw_mask;
      r.volatile_mask = volatile_mask;
      r.skip_bash     = skip_bash;
      r.special       = special;
      r.port          = port;
      r.w1c_mask      = w1c_mask;
      r.w1s_mask      = w1s_mask;
      r.mirror        = reset_value;
      by_addr[addr]   = r;
      list.push_back(r);
    endfunction

    function new(bit minimal);
      bit [31:0] servo_rw;
      add("ID", RegId, 32'h454C_5401, 0);
      add("BUILD", RegBuild, minimal ? 32'h004 : 32'h704, 0);
      add("STATUS", RegStatus, 0, 0, 32'h1FFF, 1, SpecNone, -1, 32'h1FFF);
      add("INT_EN", RegIntEn, 0, 32'h1FFF);
      add("TIME_NS", RegTimeNs, 0, 0, '1, 1);
      add("TIME_SEC_LO", RegTimeSecLo, 0, 0, '1, 1);
      add("TIME_SEC_HI", RegTimeSecHi, 0, 0, '1, 1);
      add("TIME_FRAC", RegTimeFrac, 0, 0, '1, 1);
      add("SET_NS", RegSetNs, 0, 32'h3FFF_FFFF, 0, 0, SpecStepNs);
      add("SET_SEC_LO", RegSetSecLo, 0, '1);
      add("SET_SEC_HI", RegSetSecHi, 0, 32'hFFFF, 0, 1);
      add("STEP_NS", RegStepNs, 0, 32'h3FFF_FFFF, 0, 0, SpecStepNs);
      add("STEP_SEC_LO", RegStepSecLo, 0, '1);
      add("STEP_SEC_HI", RegStepSecHi, 0, 32'hFFFF, 0, 1);
      add("ADDEND_FRAC", RegAddendFrac, 32'hC71C_71C7, '1);
      add("ADDEND_INT", RegAddendInt, 32'h2, 32'hFF, 0, 1, SpecAddendInt);
      add("FREQ_ADJ", RegFreqAdj, 0, '1, 0, 1, SpecFreqAdj);
      add("ADDEND_CUR_FRAC", RegAddendCurFrac, 32'hC71C_71C7, 0, '1);
      add("ADDEND_CUR_INT", RegAddendCurInt, 32'h2, 0, '1);
      add("SLEW_OFFSET", RegSlewOffset, 0, '1, 0, 1);
      add("SLEW_RATE", RegSlewRate, 100, 32'h3FF, 0, 0, SpecSlewRate);
      add("PHC_STATUS", RegPhcStatus, 0, 0, '1);
      for (int p = 0; p < MaxPorts; p++) begin
        add($sformatf("PORT%0d_CTRL", p), port_reg(p, PortCtrl), 0, 32'h1, 0, 1, SpecNone, p);
        add($sformatf("PORT%0d_EGRESS_LAT", p), port_reg(p, PortEgress), 0, 32'h7FFF, 0, 0,
            SpecLatency, p);
        add($sformatf("PORT%0d_INGRESS_LAT", p), port_reg(p, PortIngress), 0,
            minimal ? 32'h0 : 32'h7FFF, 0, 0, SpecLatency, p);
        add($sformatf("PORT%0d_STATUS", p), port_reg(p, PortStatus), 0, 0, '1, 1, SpecNone, p);
        add($sformatf("PORT%0d_PHASE_ERR", p), port_reg(p, PortPhaseErr), 0, 0, '1, 1, SpecNone, p);
        add($sformatf("PORT%0d_TS_STATUS", p), port_reg(p, PortTsStatus), 0, 0, 32'h11F, 0,
            SpecNone, p, 32'h100);
        add($sformatf("PORT%0d_TS_FRAME_ID", p), port_reg(p, PortTsFrameId), 0, 0, '1, 1, SpecNone,
            p);
        add($sformatf("PORT%0d_TS_NS", p), port_reg(p, PortTsNs), 0, 0, '1, 1, SpecNone, p);
        add($sformatf("PORT%0d_TS_SEC_LO", p), port_reg(p, PortTsSecLo), 0, 0, '1, 1, SpecNone, p);
        add($sformatf("PORT%0d_TS_SEC_HI", p), port_reg(p, PortTsSecHi), 0, 0, '1, 1, SpecNone, p);
      end
      add("TIMEOUT_BOUND", RegTimeoutBound, 24, '1);
      add("LOST_COUNT", RegLostCount, 0, 0, '1);
      add("STREAM_INCL", RegStreamIncl, 0, 0, '1);
      add("DMA_CTRL", RegDmaCtrl, 0, 32'h1, 0, 1, SpecW1sCtrl, -1, 0, 32'h2);
      add("DMA_STATUS", RegDmaStatus, 0, 0, '1);
      add("RING_BASE_LO", RegRingBaseLo, 0, 32'hFFFF_F000);
      add("RING_BASE_HI", RegRingBaseHi, 0, '1);
      add("RING_LOG2", RegRingLog2, 12, 32'h1F, 0, 0, SpecRingLog2);
      add("RING_RDPTR", RegRingRdptr, 0, 32'hFFFF_FFF8);
      add("RING_WRPTR", RegRingWrptr, 0, 0, '1);
      add("WB_ADDR_LO", RegWbAddrLo, 0, 32'hFFFF_FFFC);
      add("WB_ADDR_HI", RegWbAddrHi, 0, '1);
      add("MOD_COUNT", RegModCount, 0, 32'hFFFF);
      add("MOD_TIMER", RegModTimer, 0, '1);
      add("FAIL_ADDR_LO", RegFailAddrLo, 0, 0, '1);
      add("FAIL_ADDR_HI", RegFailAddrHi, 0, 0, '1);
      servo_rw = minimal ? 32'h0 : 32'hFFFF_FFFF;
      add("SERVO_CTRL", RegServoCtrl, 0, servo_rw & 32'h3, 0, 1);
      add("SERVO_KP", 'h404, 0, servo_rw & 32'hFF_FFFF);
      add("SERVO_KI", 'h408, 0, servo_rw & 32'hFF_FFFF);
      add("SERVO_STEP_TH", 'h40C, 0, servo_rw & 32'h3FFF_FFFF);
      add("SERVO_CLAMP", 'h410, 0, servo_rw & 32'h3FF_FFFF, 0, 0, SpecServoClamp);
      add("SERVO_OFFSET", RegServoOffset, 0, servo_rw, 0, 1);
      add("SERVO_STATE", 'h418, 0, 0, '1);
      add("SERVO_FREQ", 'h41C, 0, 0, '1);
      add("SERVO_LOCK_TH", 'h420, 0, servo_rw & 32'hFFFF);
      add("SERVO_LOCK_COUNT", 'h424, 0, servo_rw & 32'hFF);
      add("SERVO_LAST_OFFSET", 'h428, 0, 0, '1);
      add("REF_CTRL", RegRefCtrl, 0, 32'h3, 0, 1);
      add("REF_PERIOD", 'h504, 0, 32'h3FFF_FFFF);
      add("REF_WINDOW", 'h508, 0, 32'hFF_FFFF);
      add("REF_MIN_WIDTH", 'h50C, 0, 32'hFF_FFFF);
      add("REF_OFFSET", 'h510, 0, 0, '1);
      add("REF_DISCARD_LIMIT", 'h514, 0, 32'hF);
      add("OUT_START_NS", 'h520, 0, 32'h3FFF_FFFF);
      add("OUT_PERIOD", 'h524, 0, 32'h3FFF_FFFF);
      add("OUT_WIDTH", 'h528, 0, 32'h3FFF_FFFF);
    endfunction

    function bit mapped(int unsigned addr);
      return by_addr.exists(addr);
    endfunction

    function bit [31:0] mirror_of(int unsigned addr);
      return by_addr.exists(addr) ? by_addr[addr].mirror : 0;
    endfunction

    function void reset_mirror();
      foreach (list[i]) list[i].mirror = list[i].reset_value;
      addend_base = AddendNominal;
    endfunction

    // Value a write leaves in the register, by field policy
    function bit [31:0] predict_value(elt_reg r, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] byte_mask;
      bit [31:0] merged;
      bit [31:0] value;
      for (int b = 0; b < 4; b++) byte_mask[b*8+:8] = {8{strb[b]}};
      merged = (r.mirror & ~byte_mask) | (wdata & byte_mask);
      value  = (r.mirror & ~r.rw_mask) | (merged & r.rw_mask);
      value  = value & ~(wdata & byte_mask & r.w1c_mask);
      case (r.special)
        SpecStepNs: if (value[29:0] > 30'd999_999_999) value[29:0] = 30'd999_999_999;
        SpecRingLog2: begin
          if (value[4:0] < 12) value[4:0] = 12;
          if (value[4:0] > 30) value[4:0] = 30;
        end
        SpecLatency: if (by_addr[port_reg(r.port, PortCtrl)].mirror[0]) value = r.mirror;
        SpecSlewRate: begin
          if (value[9:0] < 1) value[9:0] = 1;
          if (value[9:0] > 500) value[9:0] = 500;
        end
        SpecServoClamp: if (value[25:0] > 26'd58_982_400) value[25:0] = 26'd58_982_400;
        SpecFreqAdj: value = 32'(bound_freq_adj(int'(value)));
        default: ;
      endcase
      return value;
    endfunction

    // The base takes the staged fraction with the integer, bounded as one
    // 40-bit word, so the integer reads back from the bounded base
    function void predict_addend(bit [31:0] value);
      longint requested;
      requested = longint'({value[7:0], by_addr[RegAddendFrac].mirror});
      addend_base = bound_addend_base(requested);
      by_addr[RegAddendInt].mirror = 32'(addend_base >> 32);
    endfunction

    function void predict_write(int unsigned addr, bit [31:0] wdata, bit [3:0] strb);
      elt_reg r;
      if (!by_addr.exists(addr)) return;
      r = by_addr[addr];
      writes++;
      r.mirror = predict_value(r, wdata, strb);
      if (r.special == SpecAddendInt) predict_addend(r.mirror);
    endfunction

    function void predict_read(int unsigned addr, bit [31:0] rdata);
      elt_reg r;
      if (!by_addr.exists(addr)) return;
      r = by_addr[addr];
      reads++;
      if (((rdata ^ r.mirror) & ~r.volatile_mask) != 0) begin
        mismatches++;
        check(0, $sformatf(
              "register %s read %08h, model holds %08h outside volatile bits %08h",
              r.name,
              rdata,
              r.mirror,
              r.volatile_mask
              ));
      end else begin
        check(1, "");
      end
      r.mirror = rdata;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PHC reference model
  // ---------------------------------------------------------------------------

  localparam longint StepLeadNf = 64'sd2000 * NfPerNs;

  // One-step rewrites and RX sidebands this soon after PORT_CTRL is written may
  // follow either value of the enable
  localparam real EnableSettleNs = 200.0;

  // The port's stamping logic takes a PORT_CTRL write at the third or fourth
  // port edge after the core edge that starts its load, which comes 1 to 8
  // core cycles after the write. An event is sampled a port cycle after the
  // edge that decides it, so only events between these bounds after the write
  // may follow either value. The margin covers the port's ppm offset.
  localparam real EnableCoreNs = 1000.0 / 360.0;
  localparam real EnablePortNs = 2.56;
  localparam real EnableEarliestNs = EnableCoreNs + 3 * EnablePortNs - 0.1;
  localparam real EnableLatestNs = 8 * EnableCoreNs + 5 * EnablePortNs + 0.1;

  typedef enum int {
    CaptureOff,
    CaptureOn,
    CaptureEither
  } tb_capture_e;

  // Time takes the ports' slew extras this many cycles after them
  localparam int SlewLeadCycles = 256;

  typedef struct {
    longint left;
    longint step;
    int     in_lead;
    longint last_cycle;
    bit     natural_end;
    longint tail_from;
  } tb_slew_t;

  class elt_phc_model;
    bit           anchored;
    tb_time_t     now;
    realtime      edge_time;
    realtime      prev_edge_time;
    longint       last_increment;
    longint       addend_base;
    longint       addend;
    int           addend_wait;
    int           freq_adj;
    int           word;
    longint       slew_left;
    longint       slew_rate;
    tb_slew_t     slews[int];
    int           slew_count;
    int           slew_newest;
    int           slew_computing;
    int           slew_compute_wait;
    int           slew_in_ports_id;
    int           slew_lead[SlewLeadCycles];
    longint       slew_cycle;
    int           epoch;
    bit           step_pending;
    bit           step_is_write;
    tb_time_t     step_value;
    tb_time_t     write_value;
    tb_time_t     write_offset;
    longint       step_elapsed;
    tb_time_t     epoch_step[int];
    bit           epoch_known[int];
    realtime      step_applied_at;
    int           steps_refused;
    int           steps_applied;
    elt_reg_model regs;

    function new(elt_reg_model regs);
      this.regs = regs;
      write_offset = tb_make(0, 0, 0);
      reset();
    endfunction

    function void reset();
      anchored = 0;
      now = tb_make(0, 0, 0);
      addend_base = 64'h02_C71C_71C7;
      addend = addend_base;
      addend_wait = 0;
      freq_adj = 0;
      word = 0;
      slew_left = 0;
      slew_rate = 100;
      slews.delete();
      slew_count = 0;
      slew_newest = -1;
      slew_computing = -1;
      slew_compute_wait = 0;
      slew_in_ports_id = -1;
      foreach (slew_lead[i]) slew_lead[i] = -1;
      slew_cycle = 0;
      epoch = 0;
      step_pending = 0;
      epoch_step.delete();
      epoch_known.delete();
      last_increment = addend;
      step_applied_at = -1.0e9;
      edge_time = 0;
      prev_edge_time = -2.7778;
    endfunction

    function longint rate_addend(longint base, int adj);
      real exact;
      exact = real'(base) * real'(adj) * (1.0 / 65536.0) * 1.0e-6;
      return base + longint'($rtoi(exact + (exact >= 0 ? 0.5 : -0.5)));
    endfunction

    // Frequency ramp: the word in force has the low 21 bits of FREQ_ADJ, and
    // its bits from 21 up move by one towards those of FREQ_ADJ every 79
    // cycles. A slew started during a ramp holds the remaining steps back by
    // 79 cycles. The first step may come up to 100 cycles after the write,
    // and we take 83.
    localparam int RampShift = 21;
    localparam int RampCycles = 79;
    localparam int SlewJobCycles = 79;
    localparam int LoadCycles = 83;

    function int ramp_next(int from, int to);
      int high;
      high = from >>> RampShift;
      if (high < (to >>> RampShift)) high++;
      else if (high > (to >>> RampShift)) high--;
      return (high <<< RampShift) | (to & ((1 << RampShift) - 1));
    endfunction

    function bit ramping();
      return addend_wait > 0;
    endfunction

    // A new word or base, from the host or the servo
    function void load_word(int value);
      freq_adj = value;
      addend_wait = LoadCycles;
    endfunction

    // The ports have a new extra 85 cycles after its write, the least the
    // specification allows and what a rate unit that is idle at the write
    // gives, and time takes it 256 cycles after them. The write is seen at
    // the edge that ends its access phase and takes effect in the cycle that
    // edge starts, so the count is one less. It also sets how long the ports
    // had a slew ended by a write, so behind a busy rate unit the model takes
    // a few cycles of the extra more than the design for each slew ended.
    localparam int SlewReadyCycles = 84;

    function longint slew_part(longint left, longint step);
      if (left > 0) return (left < step) ? left : step;
      return (-left < step) ? left : -step;
    endfunction

    // Every write ends the slew the ports have and any computation, and
    // starts its own at the rate and base of the write
    function void write_slew(longint offset);
      slew_in_ports_id = -1;
      slew_computing = -1;
      slew_newest = -1;
      if (offset != 0) begin
        tb_slew_t slew;
        slew.left = offset;
        slew.step = longint'($rtoi(real'(addend_base) * real'(slew_rate) * 1.0e-6));
        slew.in_lead = 0;
        slew.last_cycle = -1;
        slew.natural_end = 0;
        slew.tail_from = 0;
        slews[slew_count] = slew;
        slew_computing = slew_count;
        slew_compute_wait = SlewReadyCycles;
        slew_newest = slew_count;
        slew_count++;
      end
      slew_left = offset;
      if (ramping()) addend_wait += SlewJobCycles;
    endfunction

    function bit slew_in_ports();
      return slew_in_ports_id >= 0;
    endfunction

    function bit slew_active();
      return slews.size() > 0;
    endfunction

    // Cycles until time has taken the extras of every slew the ports no
    // longer have
    function int ending_cycles();
      longint last;
      last = -1;
      foreach (slews[id]) begin
        if (id == slew_in_ports_id || id == slew_computing) continue;
        if (slews[id].last_cycle > last) last = slews[id].last_cycle;
        if (slews[id].natural_end && slews[id].tail_from > last) last = slews[id].tail_from;
      end
      return (last < 0) ? 0 : int'(last + SlewLeadCycles + 1 - slew_cycle);
    endfunction

    // The ports lose the extra in the first cycle that starts with
    // floor(R / 256) at most the extra, R being the remainder in time
    function bit slew_run_ends(tb_slew_t slew);
      longint remainder;
      remainder = (slew.left < 0) ? -slew.left : slew.left;
      if (slew.step >= (64'sd1 << 24)) return remainder < NfPerNs;
      return (remainder / SlewLeadCycles) <= slew.step;
    endfunction

    // Time takes the ports' extra of 256 cycles before, up to its slew's
    // remainder. After the natural end it goes on until the offset is used up.
    function longint slew_extra();
      longint extra;
      longint part;
      int     slot;
      int     id;
      int     finished[$];
      extra = 0;
      slot  = int'(slew_cycle % SlewLeadCycles);

      // Ports
      if (slew_computing >= 0) begin
        if (slew_compute_wait == 0) begin
          slew_in_ports_id = slew_computing;
          slew_computing   = -1;
        end else begin
          slew_compute_wait--;
        end
      end
      if (slew_in_ports_id >= 0 && slew_run_ends(slews[slew_in_ports_id])) begin
        slews[slew_in_ports_id].natural_end = 1;
        slews[slew_in_ports_id].tail_from = slew_cycle;
        slew_in_ports_id = -1;
      end

      // Time
      id = slew_lead[slot];
      if (id >= 0) begin
        part = slew_part(slews[id].left, slews[id].step);
        slews[id].left -= part;
        slews[id].in_lead--;
        extra = part;
      end else begin
        foreach (slews[k]) begin
          if (slews[k].natural_end && slews[k].in_lead == 0 && slews[k].left != 0 &&
              slew_cycle >= slews[k].tail_from + SlewLeadCycles) begin
            part = slew_part(slews[k].left, slews[k].step);
            slews[k].left -= part;
            extra = part;
            break;
          end
        end
      end

      // This cycle's extra into the lead
      slew_lead[slot] = slew_in_ports_id;
      if (slew_in_ports_id >= 0) begin
        slews[slew_in_ports_id].in_lead++;
        slews[slew_in_ports_id].last_cycle = slew_cycle;
      end
      slew_cycle++;

      // Slews time has finished with
      foreach (slews[k]) begin
        if (k == slew_in_ports_id || k == slew_computing || slews[k].in_lead > 0) continue;
        if (slews[k].natural_end && slews[k].left != 0) continue;
        finished.push_back(k);
      end
      foreach (finished[i]) slews.delete(finished[i]);
      slew_left = slews.exists(slew_newest) ? slews[slew_newest].left : 0;
      return extra;
    endfunction

    // One core edge: called after the edge at t with the PHC register updated
    function void tick(realtime t);
      longint increment;
      prev_edge_time = edge_time;
      edge_time = t;
      increment = addend + slew_extra();
      last_increment = increment;
      now = tb_add_nf(now, increment);
      if (addend_wait > 0) begin
        addend_wait--;
        if (addend_wait == 0) begin
          word = ramp_next(word, freq_adj);
          addend = rate_addend(addend_base, word);
          if (word != freq_adj) addend_wait = RampCycles;
        end
      end
      if (step_pending) begin
        step_elapsed += increment;
        if (step_elapsed >= StepLeadNf) begin
          epoch++;
          if (step_is_write) begin
            epoch_known[epoch] = anchored;
            epoch_step[epoch] =
                tb_add(tb_sub(write_value, tb_sub(now, tb_norm(0, step_elapsed))), write_offset);
            now = tb_add(tb_add_nf(write_value, step_elapsed), write_offset);
            anchored = 1;
          end else begin
            epoch_known[epoch] = anchored;
            epoch_step[epoch] = step_value;
            now = tb_add(now, step_value);
          end
          step_pending = 0;
          step_applied_at = t;
          steps_applied++;
        end
      end
    endfunction

    // The PHC takes a step or time write two core cycles after the access
    // phase that requests it, and T and the time-write reference count from there
    localparam int unsigned RequestCycles = 2;

    // APB writes that act on the PHC, in the cycle the access completes
    function void apb_write(int unsigned addr);
      case (addr)
        RegSetSecHi: begin
          if (step_pending) begin
            steps_refused++;
          end else begin
            step_pending = 1;
            step_is_write = 1;
            write_value = tb_make(
                {
                  16'(regs.mirror_of(RegSetSecHi)), regs.mirror_of(RegSetSecLo)
                },
                regs.mirror_of(
                    RegSetNs
                ) & 32'h3FFF_FFFF,
                0
            );
            step_elapsed = -longint'(RequestCycles) * last_increment;
          end
        end
        RegStepSecHi: begin
          if (step_pending) begin
            steps_refused++;
          end else begin
            longint sec;
            bit [31:0] high;
            high = regs.mirror_of(RegStepSecHi);
            sec = longint'({{16{high[15]}}, high[15:0], regs.mirror_of(RegStepSecLo)});
            step_pending = 1;
            step_is_write = 0;
            step_value = tb_make(sec, regs.mirror_of(RegStepNs) & 32'h3FFF_FFFF, 0);
            step_elapsed = -longint'(RequestCycles) * last_increment;
          end
        end
        RegAddendInt: begin
          addend_base = regs.addend_base;
          load_word(freq_adj);
        end
        RegFreqAdj: begin
          load_word(int'(regs.mirror_of(RegFreqAdj)));
        end
        RegSlewOffset: write_slew(longint'(int'(regs.mirror_of(RegSlewOffset))) * NfPerNs);
        RegSlewRate: slew_rate = regs.mirror_of(RegSlewRate) & 32'h3FF;
        default: ;
      endcase
    endfunction

    // PHC time of the current epoch at real time t, interpolated
    function bit ideal_at(realtime t, output tb_time_t result);
      real period;
      real fraction;
      period = edge_time - prev_edge_time;
      if (period <= 0.0) period = 2.7778;
      fraction = (t - edge_time) / period;
      result   = tb_add_nf(now, longint'(real'(last_increment) * fraction));
      return anchored;
    endfunction

    // Offset to take a time of epoch from into epoch to (absolute epochs)
    function bit epoch_offset(int from, int to, output tb_time_t offset);
      offset = tb_make(0, 0, 0);
      if (to > from) begin
        for (int e = from + 1; e <= to; e++) begin
          if (e == epoch + 1 && step_pending && !step_is_write) begin
            offset = tb_add(offset, step_value);
          end else if (epoch_step.exists(e) && epoch_known[e]) begin
            offset = tb_add(offset, epoch_step[e]);
          end else begin
            return 0;
          end
        end
      end else begin
        for (int e = from; e > to; e--) begin
          if (epoch_step.exists(e) && epoch_known[e]) offset = tb_sub(offset, epoch_step[e]);
          else return 0;
        end
      end
      return 1;
    endfunction

    // Move the model onto the design's PHC after a time write; the offset
    // is reported, because the write convention is only fixed to a cycle
    function void calibrate(tb_time_t offset);
      now = tb_add(now, offset);
      write_offset = tb_add(write_offset, offset);
      if (epoch_step.exists(epoch)) epoch_step[epoch] = tb_add(epoch_step[epoch], offset);
    endfunction

    function bit near_step(realtime t);
      real to_apply_ns;
      if (t - step_applied_at < 20.0) return 1;
      if (step_pending) begin
        to_apply_ns = real'(StepLeadNf - step_elapsed) / NfPerNsReal;
        if (to_apply_ns < 20.0) return 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Log model and scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    int          port;
    elt_kind_e   kind;
    int unsigned frame_id;
    bit          speculative;
    realtime     t;
    bit          time_valid;
    int          epoch;
    tb_time_t    true_time;
    bit          near_step;
    int          pair;
    bit          matched;
    bit          uncertain;
  } tb_event_t;

  typedef struct {
    elt_kind_e   kind;
    bit          long_rec;
    int          port;
    bit          speculative;
    bit          unlocked;
    int          epoch4;
    tb_time_t    time_value;
    longint      delta;
    int unsigned payload;
  } tb_record_t;

  // A record as the host took it, with the one before it
  typedef struct {
    tb_record_t rec;
    int         abs_epoch;
    bit         have_prev;
    tb_time_t   prev_time;
    int         prev_epoch;
  } tb_logged_t;
  typedef class elt_ptp_model;
  elt_ptp_model ptp;

  class elt_scoreboard;
    elt_phc_model phc;
    elt_reg_model regs;
    tb_event_t    events            [       $];
    int           index_of[longint];
    bit           sof_logged_first[int];
    int           last_decision     [MaxPorts];
    int           last_sof          [MaxPorts];
    realtime      last_decision_t   [MaxPorts];
    realtime      last_sof_t        [MaxPorts];
    bit           capture_on        [MaxPorts];
    realtime      enabled_at        [MaxPorts];
    bit           enabled_before    [MaxPorts];
    real          enable_earliest   [MaxPorts];
    real          enable_latest     [MaxPorts];

    // Stamps taken while a port's clock misbehaves, before the design can
    // have seen it, are not held to the accuracy target
    realtime      blind_from        [MaxPorts];
    realtime      blind_to          [MaxPorts];
    int           blind_skipped;
    int           port_checked      [MaxPorts];

    // record stream state
    bit           have_prev;
    tb_time_t     prev_time;
    int           prev_epoch;
    int           records;
    int           short_records;
    int           gap_records;
    longint       gap_total;
    int           excl_records      [MaxPorts];
    int           incl_records      [MaxPorts];
    int           excl_reason       [MaxPorts];
    int           incl_reason       [MaxPorts];
    int           order_violations;
    real          worst_order_ns;
    real          worst_error_ns;
    real          sum_error_ns;
    int           accuracy_checked;
    int           unlocked_records;
    int           duplicates;
    int           unknown_records;
    tb_logged_t   logged            [       $];

    function new(elt_phc_model phc, elt_reg_model regs);
      this.phc  = phc;
      this.regs = regs;
      clear();
    endfunction

    function void clear();
      if (ptp != null) ptp.clear();
      events.delete();
      index_of.delete();
      sof_logged_first.delete();
      for (int p = 0; p < MaxPorts; p++) begin
        last_decision[p] = -1;
        last_sof[p] = -1;
        last_decision_t[p] = -1;
        last_sof_t[p] = -1;
        capture_on[p] = 1;
        enabled_at[p] = -1.0e9;
        enabled_before[p] = 0;
        enable_earliest[p] = EnableEarliestNs;
        enable_latest[p] = EnableLatestNs;
        blind_from[p] = -1.0;
        blind_to[p] = -1.0;
        port_checked[p] = 0;
        excl_records[p] = 0;
        incl_records[p] = 0;
        excl_reason[p] = 0;
        incl_reason[p] = 0;
      end
      have_prev = 0;
      records = 0;
      short_records = 0;
      gap_records = 0;
      gap_total = 0;
      order_violations = 0;
      worst_order_ns = 0;
      worst_error_ns = 0;
      sum_error_ns = 0;
      accuracy_checked = 0;
      unlocked_records = 0;
      duplicates = 0;
      unknown_records = 0;
      blind_skipped = 0;
      logged.delete();
    endfunction

    function longint key(int port, elt_kind_e kind, int unsigned frame_id);
      return (longint'(port) << 40) | (longint'(kind) << 32) | longint'(frame_id);
    endfunction

    function bit port_enabled(int port);
      bit [31:0] ctrl;
      ctrl = regs.mirror_of(port_reg(port, PortCtrl));
      return ctrl[0];
    endfunction

    function real egress_ns(int port);
      return real'(regs.mirror_of(port_reg(port, PortEgress)) & 32'h7FFF) / 256.0;
    endfunction

    // Whether the port's stamping logic had its enable set at t, by the last
    // PORT_CTRL write and the enable in force before it
    function tb_capture_e capture_state(int port, realtime t);
      bit enabled;
      enabled = port_enabled(port);
      if (enabled == enabled_before[port] || t - enabled_at[port] >= enable_latest[port])
        return enabled ? CaptureOn : CaptureOff;
      if (t - enabled_at[port] < enable_earliest[port])
        return enabled_before[port] ? CaptureOn : CaptureOff;
      return CaptureEither;
    endfunction

    // An event seen at the MAC-client boundary of an enabled port
    function void add_event(int port, elt_kind_e kind, int unsigned frame_id, bit speculative,
                            realtime t);
      tb_event_t ev;
      tb_time_t  ideal;
      longint    k;
      tb_capture_e state;
      if (!capture_on[port]) return;
      state = capture_state(port, t);
      if (state == CaptureOff) return;
      ev.port        = port;
      ev.kind        = kind;
      ev.frame_id    = frame_id;
      ev.speculative = speculative;
      ev.t           = t;
      ev.time_valid  = phc.ideal_at(t, ideal);
      ev.true_time   = tb_add_nf(ideal, longint'(egress_ns(port) * NfPerNsReal));
      ev.epoch       = phc.epoch;
      ev.near_step   = phc.near_step(t);
      ev.pair        = -1;
      ev.matched     = 0;
      ev.uncertain   = state == CaptureEither;
      k              = key(port, kind, frame_id);
      check(!index_of.exists(k), $sformatf("bench reused frame ID %08h on port %0d", frame_id, port
            ));
      if (kind == KindTxSof) begin
        if (last_decision_t[port] == t) ev.pair = last_decision[port];
        last_sof[port]   = events.size();
        last_sof_t[port] = t;
      end else begin
        if (last_sof_t[port] == t) events[last_sof[port]].pair = events.size();
        last_decision[port]   = events.size();
        last_decision_t[port] = t;
      end
      index_of[k] = events.size();
      events.push_back(ev);
    endfunction

    function int same_cycle_pairs();
      int n = 0;
      foreach (events[i]) if (events[i].kind == KindTxSof && events[i].pair >= 0) n++;
      return n;
    endfunction

    function int epoch_nearest(int anchor, int epoch4);
      int candidate;
      candidate = anchor - (anchor % 16) + epoch4;
      if (candidate - anchor > 8) candidate -= 16;
      if (anchor - candidate > 8) candidate += 16;
      return candidate;
    endfunction

    // Decode 8 or 16 bytes taken from the ring
    function void decode(bit [127:0] raw, output tb_record_t rec);
      rec.kind        = elt_kind_e'(raw[2:0]);
      rec.long_rec    = raw[3];
      rec.port        = raw[5:4];
      rec.speculative = raw[6];
      rec.unlocked    = raw[7];
      if (rec.long_rec) begin
        rec.epoch4     = raw[11:8];
        rec.time_value = tb_make({raw[31:16], raw[63:32]}, raw[93:64], longint'(raw[15:12]) << 28);
        rec.payload    = raw[127:96];
        rec.delta      = 0;
        check(raw[95:94] == 0, $sformatf("record reserved bits 95:94 set: %032h", raw));
      end else begin
        rec.delta   = raw[31:8];
        rec.payload = raw[63:32];
        rec.epoch4  = 0;
      end
    endfunction

    function void record(bit [127:0] raw);
      tb_record_t rec;
      int         abs_epoch;
      decode(raw, rec);
      records++;
      if (!rec.long_rec) begin
        short_records++;
        if (!have_prev) begin
          check(0, "8-byte record with no previous record");
          return;
        end
        check(rec.kind inside {KindTxSof, KindCommit, KindAbort, KindRxPtp}, $sformatf(
              "kind %0d record in 8-byte form", rec.kind));
        rec.time_value = tb_add_nf(prev_time, rec.delta << 28);
        abs_epoch = prev_epoch;
      end else begin
        abs_epoch = epoch_nearest(have_prev ? prev_epoch : phc.epoch, rec.epoch4);
        // Whether the 8-byte delta is taken modulo the 48-bit wrap is left open,
        // so a record across the wrap may take either form
        if (have_prev && rec.kind inside {KindTxSof, KindCommit, KindAbort, KindRxPtp} &&
            abs_epoch == prev_epoch && tb_ge(
                rec.time_value, prev_time
            ) && rec.time_value.sec >= prev_time.sec) begin
          longint delta16;
          delta16 = tb_sec_diff(rec.time_value, prev_time) * 64'sd16_000_000_000 +
              ((rec.time_value.nf - prev_time.nf) >>> 28);
          check(delta16 >= (64'sd1 << 24), $sformatf(
                "16-byte record that fits in 8 bytes (delta %0d sixteenths)", delta16));
        end
      end

      // Order
      if (have_prev) begin
        if (abs_epoch < prev_epoch) begin
          order_violations++;
          check(0, $sformatf("log epoch went back from %0d to %0d", prev_epoch, abs_epoch));
        end else if (abs_epoch == prev_epoch && !tb_ge(rec.time_value, prev_time)) begin
          real back_ns = tb_diff_ns(prev_time, rec.time_value);
          order_violations++;
          if (back_ns > worst_order_ns) worst_order_ns = back_ns;
          check(0, $sformatf(
                "log time went back by %.3f ns (%s to %s)",
                back_ns,
                tb_str(
                    prev_time
                ),
                tb_str(
                    rec.time_value
                )
                ));
        end else begin
          check(1, "");
        end
      end

      case (rec.kind)
        KindTxSof, KindCommit, KindAbort: match_tx(rec, abs_epoch);
        KindRxPtp: ptp.match_rx(rec, abs_epoch);
        KindGap: begin
          if (trace_stamps) $display("GAP %0d at %s", rec.payload, tb_str(rec.time_value));
          gap_records++;
          gap_total += rec.payload;
          check(rec.payload != 0, "gap record with a zero count");
          check(rec.port == 0, "gap record with a nonzero port field");
          if (have_prev) begin
            check(abs_epoch == prev_epoch && tb_diff_ns(rec.time_value, prev_time) == 0.0,
                  $sformatf(
                  "gap record time %s is not the last record time %s",
                  tb_str(
                      rec.time_value
                  ),
                  tb_str(
                      prev_time
                  )
                  ));
          end
        end
        KindExcl: begin
          if (trace_stamps) $display("EXCL port %0d payload %h", rec.port, rec.payload);
          excl_records[rec.port]++;
          excl_reason[rec.port] |= 1 << rec.payload[3:1];
          check(rec.payload[3:1] inside {ReasonTimeout, ReasonPortReset, ReasonAcquired}, $sformatf(
                "exclusion record with reason %0d", rec.payload[3:1]));
          check(rec.payload[0] == 0 || has_rx, "exclusion of an RX stream in a build without RX");
        end
        KindIncl: begin
          if (trace_stamps) $display("INCL port %0d payload %h", rec.port, rec.payload);
          incl_records[rec.port]++;
          incl_reason[rec.port] |= 1 << rec.payload[3:1];
          check(rec.payload[3:1] == ReasonAcquired, $sformatf(
                "inclusion record with reason %0d", rec.payload[3:1]));
        end
        default: begin
          unknown_records++;
          check(0, $sformatf("unexpected record kind %0d: %032h", rec.kind, raw));
        end
      endcase

      begin
        tb_logged_t entry;
        entry.rec        = rec;
        entry.abs_epoch  = abs_epoch;
        entry.have_prev  = have_prev;
        entry.prev_time  = prev_time;
        entry.prev_epoch = prev_epoch;
        logged.push_back(entry);
      end

      have_prev  = 1;
      prev_time  = rec.time_value;
      prev_epoch = abs_epoch;
    endfunction

    function void match_tx(tb_record_t rec, int abs_epoch);
      longint   k;
      int       i;
      tb_time_t offset;
      tb_time_t expected;
      real      error_ns;
      k = key(rec.port, rec.kind, rec.payload);
      if (!index_of.exists(k)) begin
        unknown_records++;
        check(0, $sformatf(
              "record kind %0d port %0d frame %08h is not in the model",
              rec.kind,
              rec.port,
              rec.payload
              ));
        return;
      end
      i = index_of[k];
      if (events[i].matched) begin
        duplicates++;
        check(0, $sformatf(
              "record kind %0d port %0d frame %08h appears twice", rec.kind, rec.port, rec.payload
              ));
        return;
      end
      events[i].matched = 1;
      check(1, "");
      if (rec.kind == KindTxSof)
        ptp.sof_logged(rec.port, rec.payload, rec.time_value, abs_epoch, rec.unlocked);
      if (rec.kind == KindTxSof) begin
        check(rec.speculative == events[i].speculative, $sformatf(
              "SOF frame %08h speculative flag %0b, expected %0b",
              rec.payload,
              rec.speculative,
              events[i].speculative
              ));
        // A decision lost to a full log is not an order fault, so the
        // order is judged when the decision itself is logged
        if (events[i].pair >= 0 && !events[events[i].pair].matched) begin
          sof_logged_first[events[i].pair] = 1;
        end
      end else if (sof_logged_first.exists(i)) begin
        check(0, $sformatf(
              "decision for frame %08h logged after the SOF taken in the same cycle", rec.payload));
      end

      // Epoch
      if (abs_epoch != events[i].epoch) begin
        check(events[i].near_step && (abs_epoch - events[i].epoch) inside {-1, 1}, $sformatf(
              "port %0d frame %08h kind %0d at %.1f ns has epoch %0d, the model had %0d%s",
              rec.port,
              rec.payload,
              rec.kind,
              events[i].t,
              abs_epoch,
              events[i].epoch,
              rec.unlocked ? " (flagged unlocked)" : ""
              ));
      end

      // Accuracy
      if (rec.unlocked) begin
        unlocked_records++;
        return;
      end
      if (!events[i].time_valid) return;
      if (!phc.epoch_offset(events[i].epoch, abs_epoch, offset)) return;
      if (events[i].t >= blind_from[rec.port] && events[i].t <= blind_to[rec.port]) begin
        blind_skipped++;
        return;
      end
      port_checked[rec.port]++;
      expected = tb_add(events[i].true_time, offset);
      error_ns = tb_diff_ns(rec.time_value, expected);
      accuracy_checked++;
      sum_error_ns += error_ns;
      if (trace_stamps)
        $display(
            "STAMP %0d %0d %08h %.4f %.4f %s %0d",
            rec.port,
            rec.kind,
            rec.payload,
            events[i].t,
            error_ns,
            tb_str(
                rec.time_value
            ),
            (rec.time_value.nf >> 28) & 15
        );
      if ((error_ns < 0 ? -error_ns : error_ns) > (worst_error_ns < 0 ? -worst_error_ns :
                                                    worst_error_ns))
        worst_error_ns = error_ns;
      check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
            "port %0d kind %0d frame %08h stamp %s is %.3f ns from the line time %s",
            rec.port,
            rec.kind,
            rec.payload,
            tb_str(
                rec.time_value
            ),
            error_ns,
            tb_str(
                expected
            )
            ));
    endfunction

    function int unmatched();
      int n = 0;
      foreach (events[i]) if (!events[i].matched) n++;
      return n + ptp.rx_unmatched();
    endfunction

    function int unmatched_uncertain();
      int n = 0;
      foreach (events[i]) if (!events[i].matched && events[i].uncertain) n++;
      return n + ptp.rx_unmatched_uncertain();
    endfunction

    function void report_unmatched(int limit);
      int n = 0;
      foreach (events[i]) begin
        if (!events[i].matched && n < limit) begin
          $display("  missing: port %0d kind %0d frame %08h at %t", events[i].port, events[i].kind,
                   events[i].frame_id, events[i].t);
          n++;
        end
      end
      ptp.report_rx_unmatched(limit);
    endfunction
  endclass

  // Shared model instances
  elt_reg_model regs;
  elt_phc_model phc;
  elt_scoreboard sb;
  elt_servo_model servo_model;

  // Per-port stimulus settings
  bit traffic_on[MaxPorts];
  bit rx_on[MaxPorts];
  int ready_low_pct[MaxPorts];
  bit ifg_mode[MaxPorts];
  int gap_min[MaxPorts];
  int gap_max[MaxPorts];
  int beats_min;
  int beats_max;
  int speculative_pct;
  int two_step_pct;
  int two_step_port_pct[MaxPorts] = '{default: -1};
  int decision_delay_max;
  int sof_decision_pct;
  int abort_pct;

  // Two-step captures expected in the completion FIFOs
  typedef struct {
    int unsigned frame_id;
    realtime     t;
    bit          time_valid;
    int          epoch;
    tb_time_t    true_time;
    bit          locked;
  } tb_two_step_t;
  tb_two_step_t two_step_queue[MaxPorts][$];
  bit port_locked[MaxPorts];

  function automatic void two_step_sof(int port, int unsigned frame_id, realtime t);
    tb_two_step_t entry;
    tb_time_t     ideal;
    if (!sb.capture_on[port] || !sb.port_enabled(port)) return;
    entry.frame_id = frame_id;
    entry.t = t;
    entry.time_valid = phc.ideal_at(t, ideal);
    entry.epoch = phc.epoch;
    entry.true_time = tb_add_nf(ideal, longint'(sb.egress_ns(port) * NfPerNsReal));
    entry.locked = port_locked[port];
    two_step_queue[port].push_back(entry);
  endfunction

  // Beats on both sides of the pass-through paths, compared in order
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [33:0] user;
  } tb_beat_t;

  tb_beat_t tx_client_beats[MaxPorts][$];
  tb_beat_t tx_mac_beats[MaxPorts][$];
  tb_beat_t rx_mac_beats[MaxPorts][$];
  tb_beat_t rx_client_beats[MaxPorts][$];
  int tx_beats_compared[MaxPorts];
  int rx_beats_compared[MaxPorts];

  function automatic void compare_beat(string path, int port, int index, tb_beat_t a, tb_beat_t b);
    check(a.data == b.data && a.keep == b.keep && a.last == b.last && a.user == b.user, $sformatf(
          "%s port %0d beat %0d: sent %016h/%02h/%0b/%09h, seen %016h/%02h/%0b/%09h",
          path,
          port,
          index,
          a.data,
          a.keep,
          a.last,
          a.user,
          b.data,
          b.keep,
          b.last,
          b.user
          ));
  endfunction

  function automatic void tx_beat(int port, bit mac_side, tb_beat_t beat);
    if (mac_side) tx_mac_beats[port].push_back(beat);
    else tx_client_beats[port].push_back(beat);
    while (tx_client_beats[port].size() > 0 && tx_mac_beats[port].size() > 0) begin
      tx_beats_compared[port]++;
      ptp.tx_pair(port, tx_client_beats[port].pop_front(), tx_mac_beats[port].pop_front(),
                  tx_beats_compared[port]);
    end
  endfunction

  function automatic void rx_beat(int port, bit client_side, tb_beat_t beat);
    if (client_side) rx_client_beats[port].push_back(beat);
    else rx_mac_beats[port].push_back(beat);
    while (rx_mac_beats[port].size() > 0 && rx_client_beats[port].size() > 0) begin
      rx_beats_compared[port]++;
      compare_beat("RX", port, rx_beats_compared[port], rx_mac_beats[port].pop_front(),
                   rx_client_beats[port].pop_front());
    end
  endfunction

  function automatic void flush_port_beats(int port);
    tx_client_beats[port].delete();
    tx_mac_beats[port].delete();
    rx_mac_beats[port].delete();
    rx_client_beats[port].delete();
    if (ptp != null) ptp.flush_port(port);
  endfunction

  // Transmitted frames as a pcap file (link type Ethernet), for tshark
  int pcap_fd;

  function automatic void pcap_word(int unsigned value);
    for (int i = 0; i < 4; i++) $fwrite(pcap_fd, "%c", 8'(value >> (8 * i)));
  endfunction

  function automatic void pcap_open(string path);
    pcap_fd = $fopen(path, "wb");
    check(pcap_fd != 0, $sformatf("cannot open %s", path));
    if (pcap_fd == 0) return;
    pcap_word(32'hA1B2_3C4D);
    $fwrite(pcap_fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
    pcap_word(0);
    pcap_word(0);
    pcap_word(65535);
    pcap_word(1);
  endfunction

  function automatic void init_models(bit minimal);
    minimal_build = minimal;
    has_rx = !minimal;
    regs = new(minimal);
    phc = new(regs);
    ptp = new(minimal);
    sb = new(phc, regs);
    servo_model = new();
    for (int p = 0; p < MaxPorts; p++) begin
      traffic_on[p]  = 0;
      port_locked[p] = 0;
      two_step_queue[p].delete();
      flush_port_beats(p);
      rx_on[p] = 0;
      ready_low_pct[p] = 0;
      ifg_mode[p] = 0;
      gap_min[p] = 2;
      gap_max[p] = 3;
    end
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    two_step_pct = 0;
    decision_delay_max = 40;
    sof_decision_pct = 20;
    abort_pct = 30;
  endfunction

  // Every completed APB transfer passes through here
  function automatic void apb_observed(bit write, int unsigned addr, bit [31:0] wdata,
                                       bit [3:0] strb, bit [31:0] rdata, bit err);
    bit expect_err;
    expect_err = !regs.mapped(addr);
    check(
        err == expect_err, $sformatf(
        "APB %s of %03h: pslverr %0b, expected %0b", write ? "write" : "read", addr, err, expect_err
        ));
    if (err) begin
      if (!write)
        check(rdata == 0, $sformatf("APB read of %03h with pslverr returned %08h", addr, rdata));
      return;
    end
    if (write) begin
      for (int p = 0; p < MaxPorts; p++) begin
        if (addr == port_reg(p, PortCtrl)) begin
          sb.enabled_before[p] = sb.port_enabled(p);
          sb.enabled_at[p] = $realtime;
          sb.enable_earliest[p] = EnableEarliestNs;
          sb.enable_latest[p] = EnableLatestNs;
        end
      end
      regs.predict_write(addr, wdata, strb);
      phc.apb_write(addr);
    end else begin
      regs.predict_read(addr, rdata);
    end
  endfunction

  `include "elt_ptp_model.sv"
  `include "elt_hist_model.sv"

endpackage
