// Register model of the APB map, written from the interface specification
//
// Fields carry their access policy, volatility and reset value, and the
// mirror is kept by a predictor that sees every APB transfer, after the
// method of "Lab 06: The register block" (Parts 2 and 3).
package elt_reg_model_pkg;

  typedef enum {
    AccRW,
    AccRO,
    AccW1C,
    AccW1S,
    AccRC,
    AccSH
  } access_e;

  class elt_reg_field;
    string              name;
    int unsigned        lsb;
    int unsigned        width;
    access_e            access;
    bit                 is_volatile;
    bit          [31:0] reset;

    function new(string name, int unsigned lsb, int unsigned width, access_e access,
                 bit is_volatile, bit [31:0] reset);
      this.name = name;
      this.lsb = lsb;
      this.width = width;
      this.access = access;
      this.is_volatile = is_volatile;
      this.reset = reset;
    endfunction

    function bit [31:0] mask();
      bit [63:0] ones;
      ones = (64'd1 << width) - 64'd1;
      return 32'(ones << lsb);
    endfunction
  endclass

  class elt_reg;
    string               name;
    bit           [11:0] addr;
    elt_reg_field        fields      [$];
    bit           [31:0] mirror;
    // A write also starts something (a command or a load pulse)
    bit                  side_effect;
    // A read changes state (pop or shadow latch)
    bit                  read_effect;

    function new(string name, bit [11:0] addr);
      this.name = name;
      this.addr = addr;
    endfunction

    function void add(string name, int unsigned lsb, int unsigned width, access_e access,
                      bit is_volatile, bit [31:0] reset);
      elt_reg_field field;
      field = new(name, lsb, width, access, is_volatile, reset);
      fields.push_back(field);
      if (access == AccRC) begin
        read_effect = 1'b1;
      end
    endfunction

    function bit [31:0] reset_value();
      bit [31:0] value;
      value = '0;
      foreach (fields[i]) begin
        value |= (fields[i].reset << fields[i].lsb) & fields[i].mask();
      end
      return value;
    endfunction

    function bit [31:0] volatile_mask();
      bit [31:0] value;
      value = '0;
      foreach (fields[i]) begin
        if (fields[i].is_volatile) begin
          value |= fields[i].mask();
        end
      end
      return value;
    endfunction

    function bit has_static_bits();
      return volatile_mask() != 32'hFFFF_FFFF;
    endfunction
  endclass

  // Rate bounds: +/-900 ppm in 2^-16 ppm, and the nominal 2.7778 ns addend
  localparam int FreqAdjBound = 900 * 65536;
  localparam bit [39:0] AddendNominal = 40'h02_C71C_71C7;

  function automatic bit [39:0] bound_addend(bit [39:0] base);
    bit [39:0] span;
    span = 40'($floor(real'(AddendNominal) * 10.0e-6));
    if (base > AddendNominal + span) return AddendNominal + span;
    if (base < AddendNominal - span) return AddendNominal - span;
    return base;
  endfunction

  class elt_reg_model;
    elt_reg      regs             [$];
    elt_reg      by_addr[int];
    bit          has_servo;
    bit          has_one_step;
    bit          has_rx;
    bit          has_hist;
    int unsigned num_ports;

    // Addend base in force. ADDEND_INT applies it with the staged fraction,
    // bounded as one word to 10 ppm either side of nominal.
    bit          [39:0] addend_base;

    // Counters for the summary line
    int unsigned reads_checked;
    int unsigned writes_predicted;
    int unsigned mismatches;

    function new(bit has_servo, bit has_one_step, bit has_rx, int unsigned num_ports,
                 bit has_hist = 1'b0);
      this.has_servo = has_servo;
      this.has_one_step = has_one_step;
      this.has_rx = has_rx;
      this.has_hist = has_hist;
      this.num_ports = num_ports;
      build();
      reset();
    endfunction

    local function elt_reg make(string name, bit [11:0] addr);
      elt_reg r;
      r = new(name, addr);
      regs.push_back(r);
      by_addr[int'(addr)] = r;
      return r;
    endfunction

    // RW field of a unit the build may leave out: then RO and 0
    local function void add_optional(elt_reg r, bit present, string name, int unsigned lsb,
                                     int unsigned width, bit [31:0] reset);
      if (present) begin
        r.add(name, lsb, width, AccRW, 1'b0, reset);
      end else begin
        r.add(name, lsb, width, AccRO, 1'b0, '0);
      end
    endfunction

    local function void build();
      elt_reg r;
      bit [31:0] build_word;

      // Global
      build_word = {20'b0, has_hist, has_rx, has_one_step, has_servo, 4'b0, 4'(num_ports)};
      r = make("ID", 12'h000);
      r.add("ID", 0, 32, AccRO, 1'b0, 32'h454C_5401);
      r = make("BUILD", 12'h004);
      r.add("PORTS", 0, 4, AccRO, 1'b0, build_word[3:0]);
      r.add("SERVO", 8, 1, AccRO, 1'b0, 32'(has_servo));
      r.add("ONE_STEP", 9, 1, AccRO, 1'b0, 32'(has_one_step));
      r.add("RX", 10, 1, AccRO, 1'b0, 32'(has_rx));
      r.add("HIST", 11, 1, AccRO, 1'b0, 32'(has_hist));
      r = make("STATUS", 12'h010);
      r.add("STATUS", 0, 13, AccW1C, 1'b1, 0);
      r = make("INT_EN", 12'h014);
      r.add("INT_EN", 0, 13, AccRW, 1'b0, 0);

      // PHC
      r = make("TIME_NS", 12'h040);
      r.add("NS", 0, 30, AccRC, 1'b1, 0);
      r = make("TIME_SEC_LO", 12'h044);
      r.add("SEC", 0, 32, AccSH, 1'b1, 0);
      r = make("TIME_SEC_HI", 12'h048);
      r.add("SEC", 0, 16, AccSH, 1'b1, 0);
      r.add("EPOCH", 16, 4, AccSH, 1'b1, 0);
      r = make("TIME_FRAC", 12'h04C);
      r.add("FRAC", 0, 32, AccSH, 1'b1, 0);
      r = make("SET_NS", 12'h050);
      r.add("NS", 0, 30, AccRW, 1'b0, 0);
      r = make("SET_SEC_LO", 12'h054);
      r.add("SEC", 0, 32, AccRW, 1'b0, 0);
      r = make("SET_SEC_HI", 12'h058);
      r.add("SEC", 0, 16, AccRW, 1'b0, 0);
      r.side_effect = 1'b1;
      r = make("STEP_NS", 12'h060);
      r.add("NS", 0, 30, AccRW, 1'b0, 0);
      r = make("STEP_SEC_LO", 12'h064);
      r.add("SEC", 0, 32, AccRW, 1'b0, 0);
      r = make("STEP_SEC_HI", 12'h068);
      r.add("SEC", 0, 16, AccRW, 1'b0, 0);
      r.side_effect = 1'b1;
      r = make("ADDEND_FRAC", 12'h070);
      r.add("FRAC", 0, 32, AccRW, 1'b0, 32'hC71C_71C7);
      r = make("ADDEND_INT", 12'h074);
      r.add("INT", 0, 8, AccRW, 1'b0, 32'h2);
      r.side_effect = 1'b1;
      r = make("FREQ_ADJ", 12'h078);
      r.add("ADJ", 0, 32, AccRW, 1'b0, 0);
      r.side_effect = 1'b1;
      r = make("ADDEND_CUR_FRAC", 12'h07C);
      r.add("FRAC", 0, 32, AccRO, 1'b1, 32'hC71C_71C7);
      r = make("ADDEND_CUR_INT", 12'h080);
      r.add("INT", 0, 8, AccRO, 1'b1, 32'h2);
      r = make("SLEW_OFFSET", 12'h084);
      r.add("OFFSET", 0, 32, AccRW, 1'b0, 0);
      r.side_effect = 1'b1;
      r = make("SLEW_RATE", 12'h088);
      r.add("RATE", 0, 10, AccRW, 1'b0, 100);
      r = make("PHC_STATUS", 12'h08C);
      r.add("EPOCH", 0, 4, AccRO, 1'b1, 0);
      r.add("STEP_PENDING", 4, 1, AccRO, 1'b1, 0);
      r.add("SLEW_ACTIVE", 5, 1, AccRO, 1'b1, 0);
      r.add("RATE_BUSY", 6, 1, AccRO, 1'b1, 0);

      // Ports
      for (int p = 0; p < 4; p++) begin
        bit [11:0] base;
        string prefix;
        base = 12'(12'h100 + 12'h040 * p);
        prefix = $sformatf("P%0d_", p);
        r = make({prefix, "PORT_CTRL"}, base + 12'h00);
        add_optional(r, p < num_ports, "ENABLE", 0, 1, 0);
        r = make({prefix, "EGRESS_LAT"}, base + 12'h04);
        add_optional(r, p < num_ports, "LAT", 0, 15, 0);
        r = make({prefix, "INGRESS_LAT"}, base + 12'h08);
        add_optional(r, p < num_ports && has_rx, "LAT", 0, 15, 0);
        r = make({prefix, "PORT_STATUS"}, base + 12'h0C);
        r.add("STATE", 0, 6, AccRO, 1'b1, 0);
        r = make({prefix, "PORT_PHASE_ERR"}, base + 12'h10);
        r.add("ERR", 0, 32, AccRO, 1'b1, 0);
        r = make({prefix, "TS_STATUS"}, base + 12'h14);
        r.add("LEVEL", 0, 5, AccRO, 1'b1, 0);
        r.add("OVERFLOW", 8, 1, AccW1C, 1'b1, 0);
        r = make({prefix, "TS_FRAME_ID"}, base + 12'h18);
        r.add("FRAME_ID", 0, 32, AccRC, 1'b1, 0);
        r = make({prefix, "TS_NS"}, base + 12'h1C);
        r.add("NS", 0, 30, AccRO, 1'b1, 0);
        r = make({prefix, "TS_SEC_LO"}, base + 12'h20);
        r.add("SEC", 0, 32, AccRO, 1'b1, 0);
        r = make({prefix, "TS_SEC_HI"}, base + 12'h24);
        r.add("SEC", 0, 16, AccRC, 1'b1, 0);
        r.add("EPOCH", 16, 4, AccRC, 1'b1, 0);
        r.add("SUBNS", 20, 4, AccRC, 1'b1, 0);
        r.add("VALID", 31, 1, AccRC, 1'b1, 0);
      end

      // Merger
      r = make("TIMEOUT_BOUND", 12'h200);
      r.add("BOUND", 0, 32, AccRW, 1'b0, 24);
      r = make("LOST_COUNT", 12'h204);
      r.add("COUNT", 0, 32, AccRO, 1'b1, 0);
      r = make("STREAM_INCL", 12'h208);
      r.add("STREAMS", 0, 8, AccRO, 1'b1, 0);

      // DMA
      r = make("DMA_CTRL", 12'h300);
      r.add("ENABLE", 0, 1, AccRW, 1'b0, 0);
      r.add("RESTART", 1, 1, AccW1S, 1'b0, 0);
      r.side_effect = 1'b1;
      r = make("DMA_STATUS", 12'h304);
      r.add("RUNNING", 0, 1, AccRO, 1'b1, 0);
      r.add("HALTED", 1, 1, AccRO, 1'b1, 0);
      r.add("RESP", 2, 2, AccRO, 1'b1, 0);
      r = make("RING_BASE_LO", 12'h308);
      r.add("BASE", 12, 20, AccRW, 1'b0, 0);
      r = make("RING_BASE_HI", 12'h30C);
      r.add("BASE", 0, 32, AccRW, 1'b0, 0);
      r = make("RING_LOG2", 12'h310);
      r.add("LOG2", 0, 5, AccRW, 1'b0, 12);
      r = make("RING_RDPTR", 12'h314);
      r.add("PTR", 3, 29, AccRW, 1'b0, 0);
      r = make("RING_WRPTR", 12'h318);
      r.add("PTR", 0, 32, AccRO, 1'b1, 0);
      r = make("WB_ADDR_LO", 12'h31C);
      r.add("ADDR", 2, 30, AccRW, 1'b0, 0);
      r = make("WB_ADDR_HI", 12'h320);
      r.add("ADDR", 0, 32, AccRW, 1'b0, 0);
      r = make("MOD_COUNT", 12'h324);
      r.add("COUNT", 0, 16, AccRW, 1'b0, 0);
      r = make("MOD_TIMER", 12'h328);
      r.add("TIMER", 0, 32, AccRW, 1'b0, 0);
      r = make("FAIL_ADDR_LO", 12'h32C);
      r.add("ADDR", 0, 32, AccRO, 1'b1, 0);
      r = make("FAIL_ADDR_HI", 12'h330);
      r.add("ADDR", 0, 32, AccRO, 1'b1, 0);

      // Servo
      r = make("SERVO_CTRL", 12'h400);
      add_optional(r, has_servo, "CTRL", 0, 2, 0);
      r = make("SERVO_KP", 12'h404);
      add_optional(r, has_servo, "KP", 0, 24, 0);
      r = make("SERVO_KI", 12'h408);
      add_optional(r, has_servo, "KI", 0, 24, 0);
      r = make("SERVO_STEP_TH", 12'h40C);
      add_optional(r, has_servo, "TH", 0, 30, 0);
      r = make("SERVO_CLAMP", 12'h410);
      add_optional(r, has_servo, "CLAMP", 0, 26, 0);
      r = make("SERVO_OFFSET", 12'h414);
      add_optional(r, has_servo, "OFFSET", 0, 32, 0);
      r.side_effect = 1'b1;
      r = make("SERVO_STATE", 12'h418);
      r.add("STATE", 0, 2, AccRO, 1'b1, 0);
      r = make("SERVO_FREQ", 12'h41C);
      r.add("FREQ", 0, 32, AccRO, 1'b1, 0);
      r = make("SERVO_LOCK_TH", 12'h420);
      add_optional(r, has_servo, "TH", 0, 16, 0);
      r = make("SERVO_LOCK_COUNT", 12'h424);
      add_optional(r, has_servo, "COUNT", 0, 8, 0);
      r = make("SERVO_LAST_OFFSET", 12'h428);
      r.add("OFFSET", 0, 32, AccRO, 1'b1, 0);

      // Reference I/O
      r = make("REF_CTRL", 12'h500);
      r.add("CTRL", 0, 2, AccRW, 1'b0, 0);
      r = make("REF_PERIOD", 12'h504);
      r.add("PERIOD", 0, 30, AccRW, 1'b0, 0);
      r = make("REF_WINDOW", 12'h508);
      r.add("WINDOW", 0, 24, AccRW, 1'b0, 0);
      r = make("REF_MIN_WIDTH", 12'h50C);
      r.add("WIDTH", 0, 24, AccRW, 1'b0, 0);
      r = make("REF_OFFSET", 12'h510);
      r.add("OFFSET", 0, 32, AccRO, 1'b1, 0);
      r = make("REF_DISCARD_LIMIT", 12'h514);
      r.add("LIMIT", 0, 4, AccRW, 1'b0, 0);
      r = make("OUT_START_NS", 12'h520);
      r.add("START", 0, 30, AccRW, 1'b0, 0);
      r = make("OUT_PERIOD", 12'h524);
      r.add("PERIOD", 0, 30, AccRW, 1'b0, 0);
      r = make("OUT_WIDTH", 12'h528);
      r.add("WIDTH", 0, 30, AccRW, 1'b0, 0);

      // Latency histograms, mapped only in builds that have them. HIST_ADDR
      // moves on every HIST_DATA read, which the predictor follows.
      if (has_hist) begin
        r = make("HIST_CTRL", 12'h600);
        r.add("ENABLE", 0, 1, AccRW, 1'b0, 0);
        r = make("HIST_CMD", 12'h604);
        r.add("SWAP", 0, 1, AccW1S, 1'b0, 0);
        r.add("CLEAR", 1, 1, AccW1S, 1'b0, 0);
        r.side_effect = 1'b1;
        r = make("HIST_STATUS", 12'h608);
        r.add("EVENTS", 0, 3, AccW1C, 1'b1, 0);
        r.add("ACTIVE", 8, 1, AccRO, 1'b1, 0);
        r.add("CLEARING", 9, 1, AccRO, 1'b1, 1);
        r.add("READY", 10, 1, AccRO, 1'b1, 0);
        r.add("INIT", 11, 1, AccRO, 1'b1, 1);
        r.add("INIT_DROPPED", 16, 8, AccRO, 1'b1, 0);
        r = make("HIST_INT_EN", 12'h60C);
        r.add("INT_EN", 0, 3, AccRW, 1'b0, 0);
        r = make("HIST_ADDR", 12'h610);
        r.add("INDEX", 0, 7, AccRW, 1'b0, 0);
        r.add("PORT", 7, 2, AccRW, 1'b0, 0);
        r.add("BANK", 12, 1, AccRW, 1'b0, 0);
        r = make("HIST_DATA", 12'h614);
        r.add("DATA", 0, 32, AccRC, 1'b1, 0);
        for (int p = 0; p < num_ports; p++) begin
          r = make($sformatf("HIST_BASE%0d", p), 12'(12'h620 + 8 * p));
          r.add("BASE", 0, 28, AccRW, 1'b0, 0);
          r = make($sformatf("HIST_SHIFT%0d", p), 12'(12'h624 + 8 * p));
          r.add("SHIFT", 0, 5, AccRW, 1'b0, 0);
        end
      end
    endfunction

    function void reset();
      foreach (regs[i]) begin
        regs[i].mirror = regs[i].reset_value();
      end
      addend_base = AddendNominal;
    endfunction

    // Mapped and aligned, or null
    function elt_reg find(bit [11:0] addr);
      if (addr[1:0] != 2'b00 || !by_addr.exists(int'(addr))) begin
        return null;
      end
      return by_addr[int'(addr)];
    endfunction

    function elt_reg get(string name);
      foreach (regs[i]) begin
        if (regs[i].name == name) begin
          return regs[i];
        end
      end
      $fatal(1, "register model: no register %s", name);
      return null;
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    // Value rules of single registers
    local function bit [31:0] limit(elt_reg r, bit [31:0] value);
      if (r.name == "STEP_NS" || r.name == "SET_NS") begin
        if (value[29:0] > 30'd999_999_999) begin
          value[29:0] = 30'd999_999_999;
        end
      end else if (r.name == "SLEW_RATE") begin
        if (value[9:0] == 0) begin
          value[9:0] = 10'd1;
        end else if (value[9:0] > 10'd500) begin
          value[9:0] = 10'd500;
        end
      end else if (r.name == "FREQ_ADJ") begin
        if ($signed(value) > FreqAdjBound) begin
          value = FreqAdjBound;
        end else if ($signed(value) < -FreqAdjBound) begin
          value = -FreqAdjBound;
        end
      end else if (r.name == "ADDEND_INT") begin
        addend_base = bound_addend({value[7:0], get("ADDEND_FRAC").mirror});
        value = 32'(addend_base[39:32]);
      end else if (r.name == "SERVO_CLAMP") begin
        if (value[25:0] > 26'd58_982_400) begin
          value[25:0] = 26'd58_982_400;
        end
      end else if (r.name == "RING_LOG2") begin
        if (value[4:0] < 5'd12) begin
          value[4:0] = 5'd12;
        end else if (value[4:0] > 5'd30) begin
          value[4:0] = 5'd30;
        end
      end
      return value;
    endfunction

    // Latency writes are ignored while the port is enabled
    local function bit write_blocked(elt_reg r);
      if (r.addr >= 12'h100 && r.addr < 12'h200 &&
          (r.addr[5:0] == 6'h04 || r.addr[5:0] == 6'h08)) begin
        elt_reg ctrl;
        ctrl = by_addr[int'({r.addr[11:6], 6'h00})];
        return ctrl.mirror[0];
      end
      return 1'b0;
    endfunction

    // Predict a completed write; returns 1 when the write was accepted
    function bit predict_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      elt_reg r;
      bit [31:0] bytes;
      bit [31:0] merged;
      bit [31:0] next;
      r = find(addr);
      if (r == null) begin
        return 1'b0;
      end
      writes_predicted++;
      if (write_blocked(r)) begin
        return 1'b0;
      end
      bytes  = strobe_mask(strb);
      merged = (r.mirror & ~bytes) | (data & bytes);
      merged = limit(r, merged);
      next   = r.mirror;
      foreach (r.fields[i]) begin
        bit [31:0] m;
        m = r.fields[i].mask();
        case (r.fields[i].access)
          AccRW:   next = (next & ~m) | (merged & m);
          AccW1C:  next = next & ~(data & bytes & m);
          AccW1S:  next = next & ~m;
          default: ;
        endcase
      end
      r.mirror = next;
      return 1'b1;
    endfunction

    // A HIST_DATA read moves the address to the next word, and from index 73
    // or above to the next port's first word
    local function void step_hist_addr();
      elt_reg r;
      bit [6:0] index;
      bit [1:0] port;
      r = by_addr[int'(12'h610)];
      index = r.mirror[6:0];
      port = r.mirror[8:7];
      if (index >= 7'd73) begin
        index = '0;
        port = port + 1'b1;
      end else begin
        index = index + 1'b1;
      end
      r.mirror[8:0] = {port, index};
    endfunction

    // Compare a completed read with the mirror outside volatile bits, then
    // take the value read (a direct prediction)
    function bit check_read(bit [11:0] addr, bit [31:0] data, output string message);
      elt_reg r;
      bit [31:0] care;
      r = find(addr);
      message = "";
      if (r == null) begin
        return 1'b1;
      end
      reads_checked++;
      if (r.name == "HIST_DATA") begin
        step_hist_addr();
      end
      care = ~r.volatile_mask();
      if ((data & care) != (r.mirror & care)) begin
        mismatches++;
        message = $sformatf(
            "%s read 0x%08h, the mirror holds 0x%08h (compared bits 0x%08h)",
            r.name,
            data,
            r.mirror,
            care
        );
        r.mirror = data;
        return 1'b0;
      end
      r.mirror = data;
      return 1'b1;
    endfunction
  endclass

endpackage
