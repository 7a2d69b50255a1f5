// One register block with its APB driver, predictor, scoreboard and tests
module regs_env
  import elt_pkg::*;
  import elt_reg_model_pkg::*;
#(
  parameter elt_cfg_t    Cfg  = DefaultCfg,
  parameter string       Name = "default",
  parameter int unsigned Seed = 1
) (
  output logic        done,
  output int unsigned passed,
  output int unsigned failed
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned Depth = Cfg.TsFifoDepth;
  localparam int unsigned MaxMessages = 40;
  localparam longint CycleBudget = 250_000;

  // STATUS bits
  localparam int unsigned StStepRefused = 0;
  localparam int unsigned StStepDone = 1;
  localparam int unsigned StGap = 2;
  localparam int unsigned StDmaIrq = 3;
  localparam int unsigned StDmaError = 4;
  localparam int unsigned StTsOverflow = 5;
  localparam int unsigned StTsReady = 6;
  localparam int unsigned StPortTimeout = 7;
  localparam int unsigned StPortLocked = 8;
  localparam int unsigned StPortUnlocked = 9;
  localparam int unsigned StRefGlitch = 10;
  localparam int unsigned StRefMissing = 11;
  localparam int unsigned StServoState = 12;
  localparam int unsigned StatusBits = 13;
  localparam logic [StatusBits-1:0] StatusMask = Cfg.HasServo ? 13'h1FFF : 13'h0FFF;

  // DUT signals
  logic                                   clk;
  logic                                   rst_n;
  elt_apb_req_t                           apb_req;
  elt_apb_rsp_t                           apb_rsp;
  logic                                   irq;
  elt_time_t                              phc_time;
  logic          [  EpochWidth-1:0]       phc_epoch;
  logic          [ AddendWidth-1:0]       phc_addend;
  logic                                   phc_step_pending;
  logic                                   phc_step_refused;
  logic                                   phc_step_done;
  logic                                   phc_slew_active;
  logic                                   phc_rate_busy;
  logic          [ AddendWidth-1:0]       addend_base;
  logic          [   FreqWidth-1:0]       freq_adj;
  logic                                   freq_load;
  elt_step_t                              step_value;
  logic                                   step_load;
  logic          [    SecWidth-1:0]       set_sec;
  logic          [     NsWidth-1:0]       set_ns;
  logic                                   set_load;
  logic          [            31:0]       slew_offset;
  logic          [             9:0]       slew_rate;
  logic                                   slew_load;
  elt_port_cfg_t [    NumPorts-1:0]       port_cfg;
  logic          [    NumPorts-1:0]       port_cfg_load;
  logic          [            31:0]       timeout_bound;
  logic          [    NumPorts-1:0]       port_acquired;
  logic          [    NumPorts-1:0]       port_locked;
  logic          [    NumPorts-1:0]       port_timeout;
  logic          [    NumPorts-1:0]       port_included;
  logic          [    NumPorts-1:0][31:0] port_phase_error;
  logic          [            31:0]       lost_count;
  logic                                   gap_written;
  logic          [  2*NumPorts-1:0]       stream_included;
  elt_ts_cpl_t                            ts_cpl;
  logic                                   dma_enable;
  logic                                   dma_restart;
  logic          [AxiAddrWidth-1:0]       ring_base;
  logic          [             4:0]       ring_log2;
  logic          [            31:0]       ring_read_ptr;
  logic          [AxiAddrWidth-1:0]       writeback_addr;
  logic          [            15:0]       mod_count;
  logic          [            31:0]       mod_timer;
  logic                                   dma_running;
  logic                                   dma_halted;
  logic          [             1:0]       dma_error_resp;
  logic          [AxiAddrWidth-1:0]       dma_fail_addr;
  logic          [            31:0]       ring_write_ptr;
  logic                                   dma_irq;
  logic                                   dma_error;
  elt_servo_cfg_t                         servo_cfg;
  logic          [ HostOffsetWidth-1:0]   servo_host_offset;
  logic                                   servo_host_offset_load;
  elt_servo_status_t                      servo_status;
  logic                                   servo_state_change;
  elt_ref_cfg_t                           ref_cfg;
  elt_ref_status_t                        ref_status;
  logic          [            31:0]       hist_read_value;
  logic                                   hist_read_hit;
  logic                                   hist_irq;

  elt_regs #(
    .Cfg(Cfg)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_req         (apb_req),
    .apb_rsp         (apb_rsp),
    .irq             (irq),
    .phc_time        (phc_time),
    .phc_epoch       (phc_epoch),
    .phc_addend      (phc_addend),
    .phc_step_pending(phc_step_pending),
    .phc_step_refused(phc_step_refused),
    .phc_step_done   (phc_step_done),
    .phc_slew_active (phc_slew_active),
    .phc_rate_busy   (phc_rate_busy),
    .addend_base     (addend_base),
    .freq_adj        (freq_adj),
    .freq_load       (freq_load),
    .step_value      (step_value),
    .step_load       (step_load),
    .set_sec         (set_sec),
    .set_ns          (set_ns),
    .set_load        (set_load),
    .slew_offset     (slew_offset),
    .slew_rate       (slew_rate),
    .slew_load       (slew_load),
    .port_cfg        (port_cfg),
    .port_cfg_load   (port_cfg_load),
    .timeout_bound   (timeout_bound),
    .port_acquired   (port_acquired),
    .port_locked     (port_locked),
    .port_timeout    (port_timeout),
    .port_included   (port_included),
    .port_phase_error(port_phase_error),
    .lost_count      (lost_count),
    .gap_written     (gap_written),
    .stream_included (stream_included),
    .ts_cpl          (ts_cpl),
    .dma_enable      (dma_enable),
    .dma_restart     (dma_restart),
    .ring_base       (ring_base),
    .ring_log2       (ring_log2),
    .ring_read_ptr   (ring_read_ptr),
    .writeback_addr  (writeback_addr),
    .mod_count       (mod_count),
    .mod_timer       (mod_timer),
    .dma_running     (dma_running),
    .dma_halted      (dma_halted),
    .dma_error_resp  (dma_error_resp),
    .dma_fail_addr   (dma_fail_addr),
    .ring_write_ptr  (ring_write_ptr),
    .dma_irq         (dma_irq),
    .dma_error       (dma_error),
    .servo_cfg       (servo_cfg),
    .servo_host_offset(servo_host_offset),
    .servo_host_offset_load(servo_host_offset_load),
    .servo_status    (servo_status),
    .servo_state_change(servo_state_change),
    .ref_cfg         (ref_cfg),
    .ref_status      (ref_status),
    .hist_read_value (hist_read_value),
    .hist_read_hit   (hist_read_hit)
  );

  // Histogram window, with the unit behind it and no samples
  if (Cfg.HasHist) begin : g_hist
    elt_hist #(
      .Cfg(Cfg)
    ) u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_clk  ({NumPorts{clk}}),
      .hist_sample('0),
      .apb_req   (apb_req),
      .apb_ready (apb_rsp.pready),
      .read_value(hist_read_value),
      .read_hit  (hist_read_hit),
      .irq       (hist_irq)
    );
  end else begin : g_no_hist
    assign hist_read_value = '0;
    assign hist_read_hit   = 1'b0;
    assign hist_irq        = 1'b0;
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Results
  elt_reg_model model;
  elt_reg       reg_int_en;
  elt_reg       reg_step_sec_hi;
  elt_reg       reg_step_sec_lo;
  elt_reg       reg_step_ns;
  elt_reg       reg_set_sec_hi;
  elt_reg       reg_set_sec_lo;
  elt_reg       reg_set_ns;
  elt_reg       reg_freq_adj;
  elt_reg       reg_slew_offset;
  elt_reg       reg_slew_rate;
  elt_reg       reg_timeout_bound;
  elt_reg       reg_dma_ctrl;
  elt_reg       reg_ring_base_lo;
  elt_reg       reg_ring_base_hi;
  elt_reg       reg_ring_log2;
  elt_reg       reg_ring_rdptr;
  elt_reg       reg_wb_addr_lo;
  elt_reg       reg_wb_addr_hi;
  elt_reg       reg_mod_count;
  elt_reg       reg_mod_timer;
  elt_reg       reg_servo_ctrl;
  elt_reg       reg_servo_kp;
  elt_reg       reg_servo_ki;
  elt_reg       reg_servo_step_th;
  elt_reg       reg_servo_clamp;
  elt_reg       reg_servo_offset;
  elt_reg       reg_servo_lock_th;
  elt_reg       reg_servo_lock_count;
  elt_reg       reg_ref_ctrl;
  elt_reg       reg_ref_period;
  elt_reg       reg_ref_window;
  elt_reg       reg_ref_min_width;
  elt_reg       reg_ref_discard_limit;
  elt_reg       reg_out_start_ns;
  elt_reg       reg_out_period;
  elt_reg       reg_out_width;
  elt_reg       reg_port_ctrl     [NumPorts];
  elt_reg       reg_egress        [NumPorts];
  elt_reg       reg_ingress       [NumPorts];
  int unsigned  messages;
  longint       cycle;
  bit           checks_on;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (messages < MaxMessages) begin
        $display("[%s] FAIL at cycle %0d: %s", Name, cycle, what);
      end
      messages++;
    end
  endfunction

  // Scoreboard state
  typedef struct packed {
    logic [FrameIdWidth-1:0] frame_id;
    elt_stamp_t              stamp;
  } ts_entry_t;

  typedef struct packed {
    elt_time_t             time_value;
    logic [EpochWidth-1:0] epoch;
  } time_sample_t;

  logic         [ StatusBits-1:0] status_m;
  logic                           irq_expected;
  ts_entry_t                      ts_queue              [NumPorts] [$];
  logic         [   NumPorts-1:0] ts_overflow_m;
  // A read of TS_FRAME_ID from a non-empty FIFO arms the later words of that
  // port, with the head's seconds rebuilt at that read
  bit                             ts_armed_m;
  int                             ts_armed_port_m;
  elt_stamp_t                     ts_armed_stamp_m;
  bit                             ts_armed_defined_m;
  // The time read shadow is undefined until the first TIME_NS read
  bit                             time_shadow_defined_m;
  logic         [   SecWidth-1:0] epoch_last_sec        [16];
  logic         [           15:0] epoch_seen;
  logic         [   SecWidth-1:0] time_sec_m;
  logic         [ EpochWidth-1:0] time_epoch_m;
  logic         [  FracWidth-1:0] time_frac_m;
  logic         [AddendWidth-1:0] addend_base_m;
  logic         [   NumPorts-1:0] locked_prev;
  logic         [   NumPorts-1:0] timeout_prev;
  logic         [   NumPorts-1:0] load_pending_m;
  longint                         last_load_cycle       [NumPorts];

  // Expected one-cycle pulses in the current cycle
  logic                           expect_freq_load;
  logic                           expect_step_load;
  logic                           expect_set_load;
  logic                           expect_slew_load;
  logic                           expect_dma_restart;
  logic                           expect_host_offset_load;
  logic         [   NumPorts-1:0] expect_port_load;

  // The transfer in flight
  logic         [           11:0] transfer_addr;
  logic         [           31:0] transfer_setup_value;
  logic         [           31:0] transfer_setup_defined;
  time_sample_t                   transfer_setup_time;
  logic         [           31:0] transfer_setup_status;

  // Snapshot of the response in the middle of each cycle
  elt_apb_rsp_t                   response_mid;

  // Counters that the directed tests look at
  int unsigned                    irq_high_cycles;
  int unsigned                    load_pulses           [NumPorts];
  int unsigned                    ts_pushes_accepted;
  int unsigned                    ts_pushes_dropped;
  int unsigned                    ts_reads_completed;
  // Captures accepted during the race test, with the number of reads of each
  int unsigned                    ts_read_count         [logic [31:0]];
  elt_stamp_t                     ts_pushed_stamp       [logic [31:0]];
  bit                             ts_track_ids;
  logic         [           31:0] ts_next_id;

  function automatic void clear_pulses();
    expect_freq_load = 1'b0;
    expect_step_load = 1'b0;
    expect_set_load = 1'b0;
    expect_slew_load = 1'b0;
    expect_dma_restart = 1'b0;
    expect_host_offset_load = 1'b0;
  endfunction

  function automatic void scoreboard_reset();
    model.reset();
    status_m = '0;
    irq_expected = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      ts_queue[p].delete();
      last_load_cycle[p] = -100;
    end
    ts_overflow_m = '0;
    ts_armed_m = 1'b0;
    ts_armed_port_m = 0;
    ts_armed_defined_m = 1'b1;
    time_shadow_defined_m = 1'b0;
    epoch_seen = '0;
    time_sec_m = '0;
    time_epoch_m = '0;
    time_frac_m = '0;
    addend_base_m = CoreAddendNominal;
    locked_prev = '0;
    timeout_prev = '0;
    load_pending_m = '0;
    clear_pulses();
    expect_port_load = '0;
  endfunction

  function automatic bit is_port_addr(logic [11:0] addr);
    return addr[11:8] == 4'h1;
  endfunction

  // Seconds nearest to a reference that end in the capture's 10 bits
  function automatic logic [SecWidth-1:0] nearest_sec(logic [SecWidth-1:0] reference,
                                                      logic [LowSecWidth-1:0] low);
    longint offset;
    offset = longint'(low) - longint'(reference[LowSecWidth-1:0]);
    if (offset >= 512) offset -= 1024;
    if (offset < -512) offset += 1024;
    return SecWidth'(longint'(reference) + offset);
  endfunction

  // Head of a completion FIFO with its seconds rebuilt in this cycle. The
  // seconds above bit 9 are defined only for a capture of the current or the
  // previous epoch.
  function automatic elt_stamp_t head_stamp(int p, output bit defined);
    elt_stamp_t stamp;
    stamp = ts_queue[p][0].stamp;
    defined = 1'b1;
    if (stamp.epoch == phc_epoch) begin
      stamp.sec = nearest_sec(phc_time.sec, stamp.sec[9:0]);
    end else if (stamp.epoch == phc_epoch - 1'b1 && epoch_seen[stamp.epoch]) begin
      stamp.sec = nearest_sec(epoch_last_sec[stamp.epoch], stamp.sec[9:0]);
    end else begin
      defined = 1'b0;
    end
    return stamp;
  endfunction

  // Register bits that the specification defines in this state
  function automatic logic [31:0] defined_bits(logic [11:0] addr);
    int p;
    p = int'(addr[7:6]);
    if (is_port_addr(addr) && ts_armed_m && ts_armed_port_m == p && !ts_armed_defined_m) begin
      if (addr[5:0] == 6'h20) return 32'h0000_03FF;
      if (addr[5:0] == 6'h24) return 32'hFFFF_0000;
    end
    if (!time_shadow_defined_m && (addr == 12'h044 || addr == 12'h048 || addr == 12'h04C)) begin
      return '0;
    end
    // The histogram's status and banks are checked by its own bench
    if (Cfg.HasHist && addr[11:6] == 6'h18) begin
      elt_reg r;
      r = model.find(addr);
      if (r != null) return ~r.volatile_mask();
    end
    return '1;
  endfunction

  // Value of a register as the specification defines it from the mirror,
  // the scoreboard state and the unit's inputs in this cycle
  function automatic logic [31:0] expect_value(logic [11:0] addr);
    elt_reg r;
    logic [31:0] live;
    logic [31:0] volatile_bits;
    int p;
    r = model.find(addr);
    if (r == null) begin
      return '0;
    end
    live = '0;
    p = int'(addr[7:6]);
    if (is_port_addr(addr)) begin
      if (p < NumPorts) begin
        case (addr[5:0])
          6'h0C: begin
            live = {
              26'b0,
              stream_included[2*p+1],
              stream_included[2*p],
              port_included[p],
              port_timeout[p],
              port_locked[p],
              port_acquired[p]
            };
          end
          6'h10:   live = port_phase_error[p];
          6'h14:   live = {23'b0, ts_overflow_m[p], 3'b0, 5'(ts_queue[p].size())};
          6'h18:   live = (ts_queue[p].size() > 0) ? ts_queue[p][0].frame_id : '0;
          6'h1C, 6'h20, 6'h24: begin
            if (ts_armed_m && ts_armed_port_m == p) begin
              elt_stamp_t head;
              head = ts_armed_stamp_m;
              case (addr[5:0])
                6'h1C:   live = 32'(head.ns);
                6'h20:   live = head.sec[31:0];
                default: live = {1'b1, 7'b0, head.subns, head.epoch, head.sec[47:32]};
              endcase
            end
          end
          default: ;
        endcase
      end
    end else begin
      case (addr)
        12'h010: live = 32'(status_m);
        12'h040: live = 32'(phc_time.ns);
        12'h044: live = time_sec_m[31:0];
        12'h048: live = {12'b0, time_epoch_m, time_sec_m[47:32]};
        12'h04C: live = time_frac_m;
        12'h07C: live = phc_addend[31:0];
        12'h080: live = 32'(phc_addend[39:32]);
        12'h08C: live = {25'b0, phc_rate_busy, phc_slew_active, phc_step_pending, phc_epoch};
        12'h204: live = lost_count;
        12'h208: live = 32'(stream_included);
        12'h304: live = {28'b0, dma_error_resp, dma_halted, dma_running};
        12'h318: live = ring_write_ptr;
        12'h32C: live = dma_fail_addr[31:0];
        12'h330: live = dma_fail_addr[63:32];
        12'h418: live = Cfg.HasServo ? 32'(servo_status.state) : '0;
        12'h41C: live = Cfg.HasServo ? servo_status.freq : '0;
        12'h428: live = Cfg.HasServo ? servo_status.last_offset : '0;
        12'h510: live = ref_status.offset_ns;
        default: live = '0;
      endcase
    end
    volatile_bits = r.volatile_mask();
    return (r.mirror & ~volatile_bits) | (live & volatile_bits);
  endfunction

  // Predictor and scoreboard, stepped at each clock edge
  always @(negedge clk) begin
    response_mid = apb_rsp;
  end

  always @(posedge clk) begin
    logic [StatusBits-1:0] status_set;
    logic [StatusBits-1:0] status_clear;
    logic [  NumPorts-1:0] port_write;
    logic                  setup;
    logic                  access;
    logic                  port_arm;
    logic                  port_pop;
    int                    pop_port;

    cycle++;
    if (!checks_on) begin
      // before the first reset
    end else if (!rst_n) begin
      check(apb_rsp.pready == 1'b0, "pready is high in reset");
      scoreboard_reset();
    end else begin
      status_set = '0;
      status_clear = '0;
      port_write = '0;
      setup = apb_req.psel && !apb_req.penable;
      access = apb_req.psel && apb_req.penable;
      port_arm = 1'b0;
      port_pop = 1'b0;
      pop_port = 0;

      // irq of the next cycle, from this cycle's registers
      irq_expected = |(status_m & StatusBits'(reg_int_en.mirror));

      clear_pulses();

      // Setup phase: the read's side effects
      if (setup) begin
        transfer_addr = apb_req.paddr;
        transfer_setup_value = expect_value(apb_req.paddr);
        transfer_setup_defined = defined_bits(apb_req.paddr);
        transfer_setup_status = 32'(status_m);
        transfer_setup_time = '{time_value: phc_time, epoch: phc_epoch};
        if (!apb_req.pwrite && model.find(apb_req.paddr) != null &&
            is_port_addr(apb_req.paddr) && int'(apb_req.paddr[7:6]) < NumPorts) begin
          pop_port = int'(apb_req.paddr[7:6]);
          port_arm = apb_req.paddr[5:0] == 6'h18;
          port_pop = apb_req.paddr[5:0] == 6'h24;
        end
      end

      // Access phase: the transfer completes
      if (access) begin
        elt_reg r;
        string message;
        logic [31:0] access_value;
        logic [31:0] data;
        r = model.find(apb_req.paddr);
        check(response_mid.pready == 1'b1, $sformatf(
              "pready low in the access phase to 0x%03h", apb_req.paddr));
        check(apb_req.paddr == transfer_addr, "access phase without its setup phase");
        check(response_mid.pslverr == (r == null), $sformatf(
              "pslverr %0b for 0x%03h", response_mid.pslverr, apb_req.paddr));
        data = response_mid.prdata;
        if (!apb_req.pwrite) begin
          if (r == null) begin
            check(data == '0, $sformatf("error read of 0x%03h returned 0x%08h", apb_req.paddr, data
                  ));
          end else if (apb_req.paddr == 12'h040) begin
            time_sample_t now;
            now = '{time_value: phc_time, epoch: phc_epoch};
            // The shadow holds the sample whose nanoseconds were returned
            if (data == 32'(transfer_setup_time.time_value.ns)) begin
              now = transfer_setup_time;
            end
            check(data == 32'(now.time_value.ns), $sformatf(
                  "TIME_NS read 0x%08h, PHC was 0x%08h or 0x%08h",
                  data,
                  transfer_setup_time.time_value.ns,
                  phc_time.ns
                  ));
            time_sec_m   = now.time_value.sec;
            time_frac_m  = now.time_value.frac;
            time_epoch_m = now.epoch;
            time_shadow_defined_m = 1'b1;
          end else begin
            access_value = expect_value(apb_req.paddr);
            if (is_port_addr(apb_req.paddr) &&
                (apb_req.paddr[5:0] == 6'h18 || apb_req.paddr[5:0] == 6'h24)) begin
              access_value = transfer_setup_value;
            end
            if (apb_req.paddr == 12'h010) begin
              check(data == transfer_setup_status || data == 32'(status_m), $sformatf(
                    "STATUS read 0x%08h, expected 0x%08h or 0x%08h",
                    data,
                    transfer_setup_status,
                    status_m
                    ));
            end else begin
              logic [31:0] defined;
              defined = defined_bits(apb_req.paddr) & transfer_setup_defined;
              check(
                  (data & defined) == (transfer_setup_value & defined) ||
                    (data & defined) == (access_value & defined),
                  $sformatf(
                      "%s read 0x%08h, expected 0x%08h", r.name, data, access_value));
            end
          end
          if (r != null) begin
            check(model.check_read(apb_req.paddr, data, message), message);
          end
        end else if (r != null) begin
          bit accepted;
          logic [31:0] bytes;
          logic [11:0] a;
          a = apb_req.paddr;
          bytes = elt_reg_model::strobe_mask(apb_req.pstrb);
          accepted = model.predict_write(a, apb_req.pwdata, apb_req.pstrb);
          case (a)
            12'h010: status_clear = StatusBits'(apb_req.pwdata & bytes);
            12'h058: expect_set_load = 1'b1;
            12'h068: expect_step_load = 1'b1;
            12'h074: begin
              expect_freq_load = 1'b1;
              addend_base_m = model.addend_base;
            end
            12'h078: expect_freq_load = 1'b1;
            12'h084: expect_slew_load = 1'b1;
            12'h300: expect_dma_restart = apb_req.pstrb[0] && apb_req.pwdata[1];
            12'h414: expect_host_offset_load = Cfg.HasServo;
            default: ;
          endcase
          if (is_port_addr(a) && int'(a[7:6]) < NumPorts) begin
            int p;
            p = int'(a[7:6]);
            case (a[5:0])
              6'h00:   port_write[p] = 1'b1;
              6'h04:   port_write[p] = accepted;
              6'h08:   port_write[p] = accepted && Cfg.HasRx;
              6'h14: begin
                if (apb_req.pstrb[1] && apb_req.pwdata[8]) begin
                  ts_overflow_m[p] = 1'b0;
                end
              end
              default: ;
            endcase
          end
        end
      end

      // Arming and pop at the setup phase, ahead of a push in the same cycle
      if (port_arm) begin
        ts_armed_m = ts_queue[pop_port].size() > 0;
        ts_armed_port_m = pop_port;
        if (ts_armed_m) begin
          ts_armed_stamp_m = head_stamp(pop_port, ts_armed_defined_m);
        end
      end
      if (port_pop && ts_armed_m && ts_armed_port_m == pop_port) begin
        ts_entry_t unused_head;
        unused_head = ts_queue[pop_port].pop_front();
        ts_reads_completed++;
        ts_armed_m = 1'b0;
      end

      // Hardware events
      status_set[StStepRefused] = phc_step_refused;
      status_set[StStepDone] = phc_step_done;
      status_set[StGap] = gap_written;
      status_set[StDmaIrq] = dma_irq;
      status_set[StDmaError] = dma_error;
      status_set[StRefGlitch] = ref_status.glitch;
      status_set[StRefMissing] = ref_status.missing;
      status_set[StServoState] = Cfg.HasServo && servo_state_change;
      if (ts_cpl.valid && int'(ts_cpl.port) < NumPorts) begin
        int p;
        p = int'(ts_cpl.port);
        if (ts_queue[p].size() < Depth) begin
          ts_queue[p].push_back('{frame_id: ts_cpl.frame_id, stamp: ts_cpl.stamp});
          status_set[StTsReady] = 1'b1;
          ts_pushes_accepted++;
          if (ts_track_ids) begin
            ts_read_count[ts_cpl.frame_id]   = 0;
            ts_pushed_stamp[ts_cpl.frame_id] = ts_cpl.stamp;
          end
        end else begin
          ts_overflow_m[p] = 1'b1;
          status_set[StTsOverflow] = 1'b1;
          ts_pushes_dropped++;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (port_timeout[p] && !timeout_prev[p]) status_set[StPortTimeout] = 1'b1;
        if (port_locked[p] && !locked_prev[p]) status_set[StPortLocked] = 1'b1;
        if (!port_locked[p] && locked_prev[p]) status_set[StPortUnlocked] = 1'b1;
      end
      locked_prev = port_locked;
      timeout_prev = port_timeout;

      // PHC seconds as each epoch ends
      epoch_last_sec[phc_epoch] = phc_time.sec;
      epoch_seen[phc_epoch] = 1'b1;

      // A set in the cycle of a W1C clear wins
      status_m = (status_m & ~status_clear) | status_set;

      // Port loads: one per accepted write, at least 8 cycles apart
      for (int p = 0; p < NumPorts; p++) begin
        bit wanted;
        wanted = load_pending_m[p] || port_write[p];
        expect_port_load[p] = 1'b0;
        if (wanted && (cycle + 1 - last_load_cycle[p]) >= 8) begin
          expect_port_load[p] = 1'b1;
          last_load_cycle[p]  = cycle + 1;
          load_pending_m[p]   = 1'b0;
        end else begin
          load_pending_m[p] = wanted;
        end
      end
    end
  end

  // Outputs against the model, in the middle of each cycle
  always @(negedge clk) begin
    if (checks_on && rst_n && !$isunknown(apb_req)) begin
      check(irq == irq_expected, $sformatf("irq %0b, STATUS and INT_EN give %0b", irq, irq_expected
            ));
      check(!hist_irq || hist_enabled_q != 0, "histogram irq high with its enables off");
      if (irq) irq_high_cycles++;
      check(freq_load == expect_freq_load, "freq_load pulse");
      check(step_load == expect_step_load, "step_load pulse");
      check(set_load == expect_set_load, "set_load pulse");
      check(slew_load == expect_slew_load, "slew_load pulse");
      check(dma_restart == expect_dma_restart, "dma_restart pulse");
      check(addend_base == addend_base_m, $sformatf(
            "addend_base 0x%010h, expected 0x%010h", addend_base, addend_base_m));
      check(freq_adj == reg_freq_adj.mirror, "freq_adj value");
      check(
          step_value.sec == {reg_step_sec_hi.mirror[15:0], reg_step_sec_lo.mirror} &&
            step_value.ns == reg_step_ns.mirror[29:0],
          "step_value");
      check(
          set_sec == {reg_set_sec_hi.mirror[15:0], reg_set_sec_lo.mirror} &&
            set_ns == reg_set_ns.mirror[29:0],
          "set_sec and set_ns");
      check(slew_offset == reg_slew_offset.mirror, "slew_offset");
      check(32'(slew_rate) == reg_slew_rate.mirror, "slew_rate");
      check(timeout_bound == reg_timeout_bound.mirror, "timeout_bound");
      check(dma_enable == reg_dma_ctrl.mirror[0], "dma_enable");
      check(ring_base == {reg_ring_base_hi.mirror, reg_ring_base_lo.mirror}, "ring_base");
      check(32'(ring_log2) == reg_ring_log2.mirror, "ring_log2");
      check(ring_read_ptr == reg_ring_rdptr.mirror, "ring_read_ptr");
      check(writeback_addr == {reg_wb_addr_hi.mirror, reg_wb_addr_lo.mirror}, "writeback_addr");
      check(32'(mod_count) == reg_mod_count.mirror, "mod_count");
      check(mod_timer == reg_mod_timer.mirror, "mod_timer");
      check(servo_host_offset_load == expect_host_offset_load, "servo_host_offset_load pulse");
      check(servo_host_offset == reg_servo_offset.mirror, "servo_host_offset");
      check(
          servo_cfg.enable == reg_servo_ctrl.mirror[0] &&
            servo_cfg.host_source == reg_servo_ctrl.mirror[1] &&
            32'(servo_cfg.kp) == reg_servo_kp.mirror &&
            32'(servo_cfg.ki) == reg_servo_ki.mirror &&
            32'(servo_cfg.step_threshold) == reg_servo_step_th.mirror &&
            32'(servo_cfg.clamp) == reg_servo_clamp.mirror &&
            32'(servo_cfg.lock_threshold) == reg_servo_lock_th.mirror &&
            32'(servo_cfg.lock_count) == reg_servo_lock_count.mirror,
          "servo_cfg");
      check(
          ref_cfg.ref_enable == reg_ref_ctrl.mirror[0] &&
            ref_cfg.out_enable == reg_ref_ctrl.mirror[1] &&
            32'(ref_cfg.period) == reg_ref_period.mirror &&
            32'(ref_cfg.window) == reg_ref_window.mirror &&
            32'(ref_cfg.min_width) == reg_ref_min_width.mirror &&
            32'(ref_cfg.discard_limit) == reg_ref_discard_limit.mirror &&
            32'(ref_cfg.out_start) == reg_out_start_ns.mirror &&
            32'(ref_cfg.out_period) == reg_out_period.mirror &&
            32'(ref_cfg.out_width) == reg_out_width.mirror,
          "ref_cfg");
      for (int p = 0; p < NumPorts; p++) begin
        check(
            port_cfg[p].enable == reg_port_ctrl[p].mirror[0] &&
              32'(port_cfg[p].egress) == reg_egress[p].mirror &&
              32'(port_cfg[p].ingress) == reg_ingress[p].mirror,
            $sformatf("port_cfg[%0d]", p));
        check(port_cfg_load[p] == expect_port_load[p], $sformatf(
              "port_cfg_load[%0d] is %0b", p, port_cfg_load[p]));
        if (port_cfg_load[p]) load_pulses[p]++;
      end
    end
  end

  // Histogram enables in the last two cycles, for its irq
  logic [1:0] hist_enabled_q;

  always @(posedge clk) begin
    hist_enabled_q[1] <= hist_enabled_q[0];
    hist_enabled_q[0] <= Cfg.HasHist && model != null &&
        model.get("HIST_INT_EN").mirror[2:0] != 0;
  end

  // Stimulus
  longint phc_count;
  bit     phc_running;
  bit     random_inputs;

  function automatic elt_time_t phc_from_count(longint count);
    elt_time_t t;
    t.sec  = {16'h5A00 ^ 16'(count >> 4), 32'(count * 7 + 3)};
    t.ns   = 30'(count % 1000000000);
    t.frac = 32'(count * 32'h9E37_79B9);
    return t;
  endfunction

  always @(negedge clk) begin
    if (phc_running) begin
      phc_count++;
    end
    phc_time  <= phc_from_count(phc_count);
    phc_epoch <= 4'(phc_count >> 3);
  end

  // Random inputs in the background
  always @(negedge clk) begin
    if (random_inputs) begin
      phc_step_refused <= ($urandom_range(15) == 0);
      phc_step_done <= ($urandom_range(15) == 0);
      gap_written <= ($urandom_range(15) == 0);
      dma_irq <= ($urandom_range(15) == 0);
      dma_error <= ($urandom_range(31) == 0);
      ref_status.glitch <= ($urandom_range(31) == 0);
      ref_status.missing <= ($urandom_range(31) == 0);
      ref_status.lost <= 1'($urandom);
      ref_status.offset_ns <= $urandom;
      servo_state_change <= ($urandom_range(31) == 0);
      servo_status <= '{state: elt_servo_state_e'($urandom), freq: $urandom, last_offset: $urandom};
      if ($urandom_range(7) == 0)
        port_locked <= port_locked ^ NumPorts'(1 << $urandom_range(NumPorts - 1));
      if ($urandom_range(15) == 0)
        port_timeout <= port_timeout ^ NumPorts'(1 << $urandom_range(NumPorts - 1));
      port_acquired   <= NumPorts'($urandom);
      port_included   <= NumPorts'($urandom);
      stream_included <= (2 * NumPorts)'($urandom);
      for (int p = 0; p < NumPorts; p++) port_phase_error[p] <= $urandom;
      lost_count <= $urandom;
      phc_addend <= {8'($urandom), 32'($urandom)};
      phc_step_pending <= 1'($urandom);
      phc_slew_active <= 1'($urandom);
      phc_rate_busy <= 1'($urandom);
      dma_running <= 1'($urandom);
      dma_halted <= 1'($urandom);
      dma_error_resp <= 2'($urandom);
      dma_fail_addr <= {$urandom, $urandom};
      ring_write_ptr <= $urandom;
      if ($urandom_range(23) == 0) begin
        ts_cpl <= random_completion(2'($urandom_range(NumPorts - 1)));
      end else begin
        ts_cpl <= '0;
      end
    end
  end

  function automatic elt_ts_cpl_t random_completion(logic [1:0] port);
    elt_ts_cpl_t c;
    c.valid = 1'b1;
    c.port = port;
    c.frame_id = $urandom;
    // Mostly captures of the last 500 s in the current or previous epoch,
    // as the merger delivers them, and now and then any value
    case ($urandom_range(3))
      0: begin
        c.stamp.epoch = 4'($urandom);
        c.stamp.sec = {16'($urandom), $urandom};
      end
      1: begin
        c.stamp.epoch = phc_epoch - 1'b1;
        c.stamp.sec = phc_time.sec - SecWidth'($urandom_range(500));
      end
      default: begin
        c.stamp.epoch = phc_epoch;
        c.stamp.sec = phc_time.sec - SecWidth'($urandom_range(500));
      end
    endcase
    c.stamp.ns = 30'($urandom_range(999_999_999));
    c.stamp.subns = 4'($urandom);
    return c;
  endfunction

  task automatic quiet_inputs();
    phc_step_refused <= 1'b0;
    phc_step_done <= 1'b0;
    gap_written <= 1'b0;
    dma_irq <= 1'b0;
    dma_error <= 1'b0;
    ref_status.glitch <= 1'b0;
    ref_status.missing <= 1'b0;
    servo_state_change <= 1'b0;
    ts_cpl <= '0;
  endtask

  task automatic idle_inputs();
    quiet_inputs();
    phc_addend <= CoreAddendNominal;
    phc_step_pending <= 1'b0;
    phc_slew_active <= 1'b0;
    phc_rate_busy <= 1'b0;
    port_acquired <= '0;
    port_locked <= '0;
    port_timeout <= '0;
    port_included <= '0;
    port_phase_error <= '0;
    lost_count <= '0;
    stream_included <= '0;
    dma_running <= 1'b0;
    dma_halted <= 1'b0;
    dma_error_resp <= '0;
    dma_fail_addr <= '0;
    ring_write_ptr <= '0;
    ref_status <= '0;
    servo_status <= '0;
  endtask

  // APB master. A transfer returns in its access phase, so the next one can
  // follow back to back.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    @(negedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= addr;
    apb_req.pwdata <= write ? data : 32'($urandom);
    apb_req.pstrb <= write ? strb : 4'b0;
    apb_req.pprot <= 3'($urandom);
    @(negedge clk);
    apb_req.penable <= 1'b1;
    #1;
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    bit error;
    apb_transfer(1'b1, addr, data, strb, unused_data, error);
    apb_idle();
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_transfer(1'b0, addr, '0, 4'h0, data, error);
    apb_idle();
  endtask

  task automatic rd_err(input logic [11:0] addr, output logic [31:0] data, output bit error);
    apb_transfer(1'b0, addr, '0, 4'h0, data, error);
    apb_idle();
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n   <= 1'b0;
    apb_req <= '0;
    wait_cycles(3);
    rst_n <= 1'b1;
  endtask

  // Read every register through the model (the predictor checks each read)
  task automatic read_all();
    logic [31:0] data;
    foreach (model.regs[i]) begin
      if (!model.regs[i].read_effect) begin
        rd(model.regs[i].addr, data);
      end
    end
  endtask

  // Tests

  // Reset values of every register without a read side effect
  task automatic test_reset_values();
    logic [31:0] data;
    int unsigned count;
    count = 0;
    foreach (model.regs[i]) begin
      elt_reg r;
      r = model.regs[i];
      if (r.read_effect) continue;
      rd(r.addr, data);
      check((data & ~r.volatile_mask()) == (r.reset_value() & ~r.volatile_mask()), $sformatf(
            "%s reads 0x%08h after reset, reset value 0x%08h", r.name, data, r.reset_value()));
      count++;
    end
    $display("[%s] reset values: %0d registers read", Name, count);
  endtask

  // Bit bash
  task automatic test_bit_bash();
    logic [31:0] data;
    int unsigned writes;
    writes = 0;
    foreach (model.regs[i]) begin
      elt_reg r;
      logic [31:0] volatile_bits;
      r = model.regs[i];
      if (r.side_effect || r.read_effect) continue;
      volatile_bits = r.volatile_mask();
      for (int b = 0; b < 32; b++) begin
        if (volatile_bits[b]) continue;
        for (int pass = 0; pass < 2; pass++) begin
          logic [31:0] expected;
          wr(r.addr, r.mirror ^ (32'd1 << b));
          expected = r.mirror;
          rd(r.addr, data);
          check((data & ~volatile_bits) == (expected & ~volatile_bits), $sformatf(
                "bit bash %s bit %0d: read 0x%08h, expected 0x%08h", r.name, b, data, expected));
          writes++;
        end
      end
    end
    $display("[%s] bit bash: %0d writes and reads", Name, writes);
  endtask

  // Unmapped and misaligned addresses
  task automatic test_unmapped_sweep();
    logic [31:0] data;
    bit error;
    int unsigned count;
    count = 0;
    for (int a = 0; a < 4096; a++) begin
      if (model.find(12'(a)) != null) continue;
      rd_err(12'(a), data, error);
      check(error && data == '0, $sformatf("read of 0x%03h: pslverr %0b data 0x%08h", a, error, data
            ));
      wr(12'(a), 32'hFFFF_FFFF);
      count++;
    end
    read_all();
    $display("[%s] unmapped sweep: %0d addresses", Name, count);
  endtask

  // Commands and their values
  task automatic test_commands();
    logic [31:0] data;

    // Step, with saturation and a partial write of the request
    wr(12'h060, 32'h3FFF_FFFF);
    rd(12'h060, data);
    check(data == 32'd999_999_999, $sformatf("STEP_NS saturates, read %0d", data));
    wr(12'h064, 32'hDEAD_BEEF);
    wr(12'h068, 32'h0000_FFFE);
    fork
      begin
        @(posedge step_load);
        check(step_value.sec == 48'hFF77_DEAD_BEEF && step_value.ns == 30'd999_999_999,
              "step_value at step_load");
      end
      wr(12'h068, 32'h1234_5677, 4'b0001);
    join
    rd(12'h068, data);
    check(data == 32'h0000_FF77, $sformatf("STEP_SEC_HI merged write read 0x%08h", data));

    // Time write
    wr(12'h050, 32'd123_456_789);
    wr(12'h054, 32'h0102_0304);
    fork
      begin
        @(posedge set_load);
        check(set_sec == 48'h0506_0102_0304 && set_ns == 30'd123_456_789, "set value at set_load");
      end
      wr(12'h058, 32'h0000_0506);
    join

    // Addend base moves only with ADDEND_INT, and saturates at 10 ppm either
    // side of nominal (0x02_C71A_9FBF to 0x02_C71E_43CF)
    wr(12'h070, 32'h1111_2222);
    wait_cycles(2);
    check(addend_base == CoreAddendNominal, "ADDEND_FRAC alone changed addend_base");
    begin
      logic [31:0] base_fracs[7] = '{
          32'h1111_2222, 32'hC71E_43CF, 32'hC71E_43D0, 32'hC71A_9FBF, 32'hC71A_9FBE,
          32'hFFFF_FFFF, 32'hC71C_0000
      };
      logic [31:0] base_ints[7] = '{
          32'h0000_0003, 32'h0000_0002, 32'h0000_0002, 32'h0000_0002, 32'h0000_0002,
          32'h0000_0000, 32'h0000_0100
      };
      logic [3:0] base_strobes[7] = '{4'b1111, 4'b1111, 4'b1111, 4'b0001, 4'b1111, 4'b1111, 4'b0010};
      logic [39:0] base_expected[7] = '{
          40'h02_C71E_43CF, 40'h02_C71E_43CF, 40'h02_C71E_43CF, 40'h02_C71A_9FBF,
          40'h02_C71A_9FBF, 40'h02_C71A_9FBF, 40'h02_C71C_0000
      };
      foreach (base_fracs[i]) begin
        wr(12'h070, base_fracs[i]);
        fork
          begin
            @(posedge freq_load);
            check(addend_base == base_expected[i], $sformatf(
                  "ADDEND_INT 0x%08h strobes %04b over fraction 0x%08h: addend_base 0x%010h",
                  base_ints[i], base_strobes[i], base_fracs[i], addend_base));
          end
          wr(12'h074, base_ints[i], base_strobes[i]);
        join
        rd(12'h074, data);
        check(data == 32'h2, $sformatf("ADDEND_INT reads 0x%08h with the base bounded", data));
        rd(12'h070, data);
        check(data == base_fracs[i], $sformatf("ADDEND_FRAC reads 0x%08h, written 0x%08h", data,
                                               base_fracs[i]));
      end
    end

    // FREQ_ADJ saturates at +/-900 ppm (0x0384_0000 and 0xFC7C_0000). Partial
    // writes saturate the merged word.
    begin
      logic [31:0] adj_writes[12] = '{
          32'h7FFF_FFFF, 32'h8000_0000, 32'h0384_0000, 32'h0384_0001, 32'hFC7C_0000, 32'hFC7B_FFFF,
          32'h0000_00FF, 32'h0000_0000, 32'h0400_0000, 32'h00FF_0000, 32'h8000_0000, 32'hFFFF_8000
      };
      logic [3:0] adj_strobes[12] = '{
          4'b1111, 4'b1111, 4'b1111, 4'b1111, 4'b1111, 4'b1111,
          4'b0001, 4'b1000, 4'b1000, 4'b0100, 4'b1000, 4'b1111
      };
      logic [31:0] adj_reads[12] = '{
          32'h0384_0000, 32'hFC7C_0000, 32'h0384_0000, 32'h0384_0000, 32'hFC7C_0000, 32'hFC7C_0000,
          32'hFC7C_00FF, 32'h007C_00FF, 32'h0384_0000, 32'h0384_0000, 32'hFC7C_0000, 32'hFFFF_8000
      };
      foreach (adj_writes[i]) begin
        wr(12'h078, adj_writes[i], adj_strobes[i]);
        rd(12'h078, data);
        check(data == adj_reads[i], $sformatf("FREQ_ADJ write 0x%08h strobes %04b read 0x%08h",
                                              adj_writes[i], adj_strobes[i], data));
        check(freq_adj == adj_reads[i], $sformatf("freq_adj 0x%08h after FREQ_ADJ write 0x%08h",
                                                  freq_adj, adj_writes[i]));
      end
    end

    // Slew, with the rate clamped to 1 to 500
    wr(12'h088, 32'd0);
    rd(12'h088, data);
    check(data == 32'd1, $sformatf("SLEW_RATE 0 reads %0d", data));
    wr(12'h088, 32'd1000);
    rd(12'h088, data);
    check(data == 32'd500, $sformatf("SLEW_RATE 1000 reads %0d", data));
    wr(12'h084, 32'hFFFF_FC18);

    // Servo clamp, saturated at 900 ppm: writes in turn and what each reads
    if (Cfg.HasServo) begin
      logic [31:0] clamp_writes[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h0384_0001, 32'h0384_0000};
      logic [3:0] clamp_strobes[4] = '{4'b1111, 4'b0111, 4'b1111, 4'b1111};
      logic [31:0] clamp_reads[4] = '{32'h0384_0000, 32'h0300_0000, 32'h0384_0000, 32'h0384_0000};
      foreach (clamp_writes[i]) begin
        wr(12'h410, clamp_writes[i], clamp_strobes[i]);
        rd(12'h410, data);
        check(data == clamp_reads[i], $sformatf("SERVO_CLAMP write 0x%08h strobes %04b read 0x%08h",
                                                clamp_writes[i], clamp_strobes[i], data));
      end
      wr(12'h410, 32'd6_553_600);
    end

    // DMA restart reads 0, enable stays
    wr(12'h300, 32'h3);
    rd(12'h300, data);
    check(data == 32'h1, $sformatf("DMA_CTRL reads 0x%08h", data));
    wr(12'h300, 32'h2, 4'b0010);
    wr(12'h300, 32'h0);

    // Ring settings
    wr(12'h310, 32'd3);
    rd(12'h310, data);
    check(data == 32'd12, "RING_LOG2 clamps up to 12");
    wr(12'h310, 32'd31);
    rd(12'h310, data);
    check(data == 32'd30, "RING_LOG2 clamps down to 30");
    wr(12'h308, 32'hFFFF_FFFF);
    rd(12'h308, data);
    check(data == 32'hFFFF_F000, "RING_BASE_LO low bits");

    // Partial writes of a plain register
    wr(12'h200, 32'h0000_0000);
    wr(12'h200, 32'hAABB_CCDD, 4'b0101);
    rd(12'h200, data);
    check(data == 32'h00BB_00DD, $sformatf("TIMEOUT_BOUND strobe 0101 read 0x%08h", data));
    wr(12'h200, 32'h1122_3344, 4'b1000);
    rd(12'h200, data);
    check(data == 32'h11BB_00DD, $sformatf("TIMEOUT_BOUND strobe 1000 read 0x%08h", data));
    wr(12'h200, 32'd24);
  endtask

  // Latency lock and load pacing
  task automatic test_port_settings();
    logic [31:0] data;
    int unsigned pulses_before;
    for (int p = 0; p < NumPorts; p++) begin
      logic [11:0] base;
      base = 12'(12'h100 + 12'h40 * p);
      wr(base + 12'h04, 32'h0000_1234);
      wr(base + 12'h08, 32'h0000_0567);
      rd(base + 12'h08, data);
      check(data == (Cfg.HasRx ? 32'h567 : 32'h0), $sformatf("INGRESS_LAT[%0d] 0x%08h", p, data));
      wr(base + 12'h00, 32'h1);
      wr(base + 12'h04, 32'h0000_7FFF);
      wr(base + 12'h08, 32'h0000_7FFF);
      rd(base + 12'h04, data);
      check(data == 32'h1234, $sformatf("EGRESS_LAT[%0d] written while enabled: 0x%08h", p, data));

      // Back-to-back writes: the second pulse waits for the spacing
      wait_cycles(10);
      pulses_before = load_pulses[p];
      begin
        logic [31:0] unused_data;
        bit error;
        apb_transfer(1'b1, base + 12'h00, 32'h0, 4'hF, unused_data, error);
        apb_transfer(1'b1, base + 12'h04, 32'h0000_0042, 4'hF, unused_data, error);
        apb_transfer(1'b1, base + 12'h04, 32'h0000_0043, 4'hF, unused_data, error);
        apb_idle();
      end
      wait_cycles(20);
      check(load_pulses[p] - pulses_before == 2, $sformatf(
            "port %0d: %0d load pulses for three close writes", p, load_pulses[p] - pulses_before));
    end
  endtask

  // irq with every enable off, then each enable alone
  task automatic drive_event(int index);
    @(negedge clk);
    case (index)
      StStepRefused: phc_step_refused <= 1'b1;
      StStepDone: phc_step_done <= 1'b1;
      StGap: gap_written <= 1'b1;
      StDmaIrq: dma_irq <= 1'b1;
      StDmaError: dma_error <= 1'b1;
      StTsReady: ts_cpl <= random_completion(2'(NumPorts - 1));
      StPortTimeout: port_timeout[0] <= 1'b1;
      StPortLocked: port_locked[0] <= 1'b1;
      StPortUnlocked: port_locked[0] <= 1'b0;
      StRefGlitch: ref_status.glitch <= 1'b1;
      StRefMissing: ref_status.missing <= 1'b1;
      StServoState: servo_state_change <= 1'b1;
      default: ;
    endcase
    @(negedge clk);
    quiet_inputs();
    port_timeout <= '0;
  endtask

  // One whole completion read: TS_FRAME_ID, TS_NS, TS_SEC_LO and TS_SEC_HI
  task automatic read_completion(int p, output logic [31:0] words[4]);
    for (int w = 0; w < 4; w++) rd(12'(12'h118 + 12'h40 * p + 4 * w), words[w]);
  endtask

  task automatic drain_ts(int p);
    logic [31:0] words[4];
    for (int i = 0; i <= int'(Depth); i++) read_completion(p, words);
  endtask

  task automatic test_irq();
    logic [31:0] data;
    int unsigned high_before;

    wr(12'h014, 32'h0);
    wr(12'h010, 32'hFFFF_FFFF);
    high_before = irq_high_cycles;
    for (int i = 0; i < StatusBits; i++) begin
      if (i == StTsOverflow) continue;
      drive_event(i);
      drive_event(i);
    end
    for (int i = 0; i < int'(Depth) + 1; i++) drive_event(StTsReady);
    wait_cycles(3);
    rd(12'h010, data);
    check(data == 32'(StatusMask), $sformatf("STATUS after every event 0x%08h", data));
    check(irq_high_cycles == high_before, "irq rose with every enable off");
    drain_ts(NumPorts - 1);
    wr(12'h010, 32'hFFFF_FFFF);

    for (int i = 0; i < StatusBits; i++) begin
      wr(12'h014, 32'd1 << i);
      high_before = irq_high_cycles;
      for (int j = 0; j < StatusBits; j++) begin
        if (j == StTsOverflow || j == i) continue;
        drive_event(j);
      end
      wait_cycles(3);
      check(irq_high_cycles == high_before, $sformatf("irq rose on other events, enable %0d", i));
      if (StatusMask[i]) begin
        if (i == StTsOverflow) begin
          for (int k = 0; k < int'(Depth) + 1; k++) drive_event(StTsReady);
        end else begin
          drive_event(i);
        end
        wait_cycles(3);
        check(irq_high_cycles > high_before, $sformatf("irq did not rise for STATUS bit %0d", i));
      end
      wr(12'h010, 32'd1 << i);
      wait_cycles(3);
      wr(12'h010, 32'hFFFF_FFFF);
      drain_ts(NumPorts - 1);
      wr(12'h010, 32'hFFFF_FFFF);
      wr(12'h114 + 12'(12'h40 * (NumPorts - 1)), 32'h100);
    end
    wr(12'h014, 32'h0);
  endtask

  // W1C write in the cycle a hardware event sets the same bit
  task automatic test_w1c_race();
    logic [31:0] data;
    logic [31:0] unused_data;
    bit error;
    wr(12'h010, 32'hFFFF_FFFF);
    drive_event(StGap);
    fork
      begin
        apb_transfer(1'b1, 12'h010, 32'h0000_0004, 4'hF, unused_data, error);
        apb_idle();
      end
      begin
        // Event in the access phase cycle of the clear
        @(negedge clk);
        @(negedge clk);
        gap_written <= 1'b1;
        @(negedge clk);
        gap_written <= 1'b0;
      end
    join
    rd(12'h010, data);
    check(data[StGap] == 1'b1, "W1C in the cycle of a set cleared the bit");
    wr(12'h010, 32'h0000_0004);
    rd(12'h010, data);
    check(data[StGap] == 1'b0, "W1C did not clear the bit");
  endtask

  // Time read shadow
  task automatic test_time_shadow();
    logic [31:0] ns;
    logic [31:0] sec_lo;
    logic [31:0] sec_hi;
    logic [31:0] frac;
    elt_time_t sample;
    phc_running = 1'b1;
    for (int i = 0; i < 4; i++) begin
      rd(12'h040, ns);
      wait_cycles(5 + i);
      rd(12'h044, sec_lo);
      rd(12'h048, sec_hi);
      rd(12'h04C, frac);
      rd(12'h044, sec_lo);
      // The counter behind the PHC model is unique per cycle, so one sample
      // must explain all four words
      sample = phc_from_count(longint'(ns));
      check(
          sec_lo == sample.sec[31:0] && sec_hi[15:0] == sample.sec[47:32] &&
            frac == sample.frac && sec_hi[19:16] == 4'(longint'(ns) >> 3),
          $sformatf("time shadow does not match the TIME_NS read (ns %0d)", ns));
    end
    phc_running = 1'b0;
  endtask

  // Two-step completion FIFO
  task automatic push_completion(int p, logic [31:0] frame_id);
    elt_ts_cpl_t c;
    c = random_completion(2'(p));
    c.frame_id = frame_id;
    @(negedge clk);
    ts_cpl <= c;
    @(negedge clk);
    ts_cpl <= '0;
  endtask

  task automatic test_ts_fifo();
    logic [31:0] data;
    logic [31:0] words[4];
    bit error;
    for (int p = 0; p < NumPorts; p++) begin
      logic [11:0] base;
      base = 12'(12'h100 + 12'h40 * p);

      // Empty read
      read_completion(p, words);
      check(words[0] == 0, "empty read returned a frame ID");
      check(words[3] == 0, "empty read returned a valid completion");

      // Order
      for (int i = 0; i < 3; i++) push_completion(p, 32'hA000_0000 + 32'(p * 16 + i));
      for (int i = 0; i < 3; i++) begin
        read_completion(p, words);
        check(words[0] == 32'hA000_0000 + 32'(p * 16 + i), $sformatf(
              "read order: 0x%08h", words[0]));
        check(words[3][31] == 1'b1, "whole read not valid");
      end

      // Later words without the first read zero and pop nothing
      push_completion(p, 32'hA100_0000 + 32'(p));
      rd(base + 12'h1C, data);
      check(data == 0, $sformatf("TS_NS read unarmed 0x%08h", data));
      rd(base + 12'h24, data);
      check(data == 0, $sformatf("TS_SEC_HI read unarmed 0x%08h", data));
      rd(base + 12'h14, data);
      check(data[4:0] == 5'd1, "an unarmed TS_SEC_HI read popped");
      read_completion(p, words);
      check(words[0] == 32'hA100_0000 + 32'(p) && words[3][31], "entry after unarmed reads");

      // Arming another port disarms this one
      if (NumPorts > 1) begin
        int q;
        logic [11:0] other;
        q = (p + 1) % NumPorts;
        other = 12'(12'h100 + 12'h40 * q);
        push_completion(p, 32'hA200_0000 + 32'(p));
        push_completion(q, 32'hA300_0000 + 32'(q));
        rd(base + 12'h18, data);
        rd(other + 12'h18, data);
        check(data == 32'hA300_0000 + 32'(q), "frame ID of the second port");
        rd(base + 12'h20, data);
        check(data == 0, $sformatf("TS_SEC_LO of a disarmed port 0x%08h", data));
        rd(base + 12'h24, data);
        check(data == 0, $sformatf("TS_SEC_HI of a disarmed port 0x%08h", data));
        rd(other + 12'h1C, data);
        rd(other + 12'h20, data);
        rd(other + 12'h24, data);
        check(data[31], "read of the armed port not valid");
        read_completion(p, words);
        check(words[0] == 32'hA200_0000 + 32'(p) && words[3][31], "entry of the disarmed port");
        rd(other + 12'h14, data);
        check(data[4:0] == 0, "the armed port kept its entry");
      end

      // Overflow
      for (int i = 0; i < int'(Depth) + 2; i++) push_completion(p, 32'hB000_0000 + 32'(i));
      rd(base + 12'h14, data);
      check(data == (32'h100 | 32'(Depth)), $sformatf("TS_STATUS after overflow 0x%08h", data));
      rd(12'h010, data);
      check(data[StTsOverflow] == 1'b1, "STATUS.TS_OVERFLOW not set");

      // Push in the cycle of the pop of a full FIFO is kept
      rd(base + 12'h18, data);
      check(data == 32'hB000_0000, $sformatf("head of a full FIFO 0x%08h", data));
      rd(base + 12'h1C, data);
      rd(base + 12'h20, data);
      fork
        apb_transfer(1'b0, base + 12'h24, '0, 4'h0, data, error);
        begin
          elt_ts_cpl_t c;
          @(negedge clk);
          c = random_completion(2'(p));
          c.frame_id = 32'hC0DE_0000 + 32'(p);
          ts_cpl <= c;
          @(negedge clk);
          ts_cpl <= '0;
        end
      join
      apb_idle();
      check(data[31] == 1'b1, "pop of a full FIFO not valid");
      rd(base + 12'h14, data);
      check(data[4:0] == 5'(Depth), "the push behind a pop was not kept");
      for (int i = 1; i < int'(Depth); i++) read_completion(p, words);
      read_completion(p, words);
      check(words[0] == 32'hC0DE_0000 + 32'(p), $sformatf("last entry 0x%08h", words[0]));
      wr(base + 12'h14, 32'h0000_0100, 4'b0001);
      rd(base + 12'h14, data);
      check(data[8] == 1'b1, "overflow cleared without its byte strobe");
      wr(base + 12'h14, 32'h0000_01FF);
      rd(base + 12'h14, data);
      check(data == 32'h0, $sformatf("TS_STATUS after clear 0x%08h", data));
    end
    wr(12'h010, 32'hFFFF_FFFF);
  endtask

  // Completion reads racing pushes
  //
  // A push is placed in every cycle of a four-word read, from its first setup
  // phase to the cycle after its last access phase, starting
  // from an empty, a partly filled and a full FIFO, with the words back to back
  // or with idle cycles between them. A stream of pushes in every cycle is also
  // run against reads. Every accepted capture must be read exactly once and
  // whole, all four words from the capture that word 0 names.
  task automatic read_completion_gapped(int p, bit back_to_back, output logic [31:0] words[4]);
    bit error;
    for (int w = 0; w < 4; w++) begin
      apb_transfer(1'b0, 12'(12'h118 + 12'h40 * p + 4 * w), '0, 4'h0, words[w], error);
      if (!back_to_back) apb_idle();
    end
    apb_idle();
  endtask

  function automatic void count_read(logic [31:0] words[4]);
    if (!words[3][31]) begin
      check(words[1] == 0 && words[2] == 0, "a read that was not armed showed an entry");
      return;
    end
    if (!ts_read_count.exists(words[0])) begin
      check(1'b0, $sformatf("completion 0x%08h read but never accepted", words[0]));
    end else begin
      elt_stamp_t stamp;
      check(ts_read_count[words[0]] == 0, $sformatf("completion 0x%08h read twice", words[0]));
      ts_read_count[words[0]]++;

      // Every word belongs to the capture that word 0 named
      stamp = ts_pushed_stamp[words[0]];
      check(words[1] == 32'(stamp.ns) && words[2][9:0] == stamp.sec[9:0] &&
              words[3][23:16] == {stamp.subns, stamp.epoch},
            $sformatf("completion 0x%08h read as %08h %08h %08h, pushed ns %0d sec %0d",
                      words[0], words[1], words[2], words[3], stamp.ns, stamp.sec[9:0]));
    end
  endfunction

  task automatic push_at(int p, int delay);
    elt_ts_cpl_t c;
    repeat (delay) @(negedge clk);
    @(negedge clk);
    c = random_completion(2'(p));
    c.frame_id = ts_next_id;
    ts_next_id++;
    ts_cpl <= c;
    @(negedge clk);
    ts_cpl <= '0;
  endtask

  task automatic drain_counted(int p);
    logic [31:0] words[4];
    logic [31:0] level;
    rd(12'(12'h114 + 12'h40 * p), level);
    while (level[4:0] != 0) begin
      read_completion(p, words);
      count_read(words);
      rd(12'(12'h114 + 12'h40 * p), level);
    end
  endtask

  task automatic test_ts_race();
    logic [31:0] words[4];
    int unsigned cases;
    int unsigned accepted;
    cases = 0;
    ts_read_count.delete();
    ts_pushed_stamp.delete();
    ts_next_id = 32'h5000_0000;
    ts_track_ids = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      for (int fill = 0; fill <= int'(Depth); fill += 2) begin
        for (int back_to_back = 0; back_to_back < 2; back_to_back++) begin
          for (int delay = 0; delay < (back_to_back ? 10 : 14); delay++) begin
            for (int i = 0; i < fill; i++) push_at(p, 0);
            fork
              read_completion_gapped(p, back_to_back[0], words);
              push_at(p, delay);
            join
            count_read(words);
            drain_counted(p);
            cases++;
          end
        end
      end

      // A push in every cycle while reads run back to back
      fork
        begin
          for (int i = 0; i < 40; i++) push_at(p, 0);
        end
        begin
          for (int i = 0; i < 6; i++) begin
            read_completion_gapped(p, 1'b1, words);
            count_read(words);
          end
        end
      join
      drain_counted(p);
      wr(12'(12'h114 + 12'h40 * p), 32'h0000_0100);
    end
    ts_track_ids = 1'b0;
    accepted = 0;
    foreach (ts_read_count[id]) begin
      accepted++;
      check(ts_read_count[id] == 1, $sformatf("completion 0x%08h read %0d times", id,
                                              ts_read_count[id]));
    end
    $display("[%s] completion races: %0d cases, %0d captures accepted, each read once", Name,
             cases, accepted);
    wr(12'h010, 32'hFFFF_FFFF);
  endtask

  // PORT_CTRL.enable reaches port_cfg at the edge that ends the write's access
  // phase, with its load pulse in the cycle after that edge. A second setting
  // of the same port within the load spacing waits for it.
  task automatic test_port_enable_latency();
    logic [31:0] unused_data;
    bit error;
    for (int p = 0; p < NumPorts; p++) begin
      logic [11:0] ctrl;
      longint first_load;
      longint second_load;
      ctrl = 12'(12'h100 + 12'h40 * p);
      wait_cycles(12);
      apb_transfer(1'b1, ctrl, 32'h1, 4'hF, unused_data, error);
      check(!port_cfg[p].enable && !port_cfg_load[p], "port enable before the access edge");
      @(posedge clk);
      #1;
      check(port_cfg[p].enable && port_cfg_load[p], $sformatf(
            "port %0d: enable %0b, load %0b after the access edge", p, port_cfg[p].enable,
            port_cfg_load[p]));
      first_load = cycle;
      apb_idle();
      apb_transfer(1'b1, ctrl, 32'h0, 4'hF, unused_data, error);
      @(posedge clk);
      #1;
      check(!port_cfg[p].enable, "port disable after the access edge");
      apb_idle();
      while (!port_cfg_load[p]) begin
        @(posedge clk);
        #1;
      end
      second_load = cycle;
      check(second_load - first_load == 8, $sformatf(
            "port %0d: second load %0d cycles after the first, spacing 8", p,
            second_load - first_load));
    end
  endtask

  // Seconds of a completion rebuilt at the arming read, with the PHC held still
  task automatic rebuild_case(int p, longint count, int offset, int epochs_later,
                              bit expect_exact);
    elt_ts_cpl_t c;
    logic [11:0] base;
    logic [31:0] sec_lo;
    logic [31:0] sec_hi;
    logic [31:0] unused_data;
    base = 12'(12'h100 + 12'h40 * p);
    phc_count = count;
    wait_cycles(2);
    c = random_completion(2'(p));
    c.stamp.epoch = phc_epoch;
    c.stamp.sec = SecWidth'(longint'(phc_time.sec) + longint'(offset));
    @(negedge clk);
    ts_cpl <= c;
    @(negedge clk);
    ts_cpl <= '0;
    phc_count = count + 8 * epochs_later;
    wait_cycles(2);
    rd(base + 12'h18, unused_data);
    rd(base + 12'h20, sec_lo);
    rd(base + 12'h24, sec_hi);
    if (expect_exact) begin
      check(
          {sec_hi[15:0], sec_lo} == c.stamp.sec && sec_hi[19:16] == c.stamp.epoch,
          $sformatf(
              "port %0d: completion seconds 0x%04h_%08h, captured 0x%012h (offset %0d, %0d epochs)",
              p, sec_hi[15:0], sec_lo, c.stamp.sec, offset, epochs_later));
    end else begin
      check(sec_lo[9:0] == c.stamp.sec[9:0], $sformatf(
            "port %0d: completion low seconds 0x%03h, captured 0x%03h", p, sec_lo[9:0],
            c.stamp.sec[9:0]));
    end
  endtask

  task automatic test_ts_rebuild();
    // PHC seconds ending in 3 (count 2048) and in 1000 (count 1459)
    for (int p = 0; p < NumPorts; p++) begin
      rebuild_case(p, 2048, 0, 0, 1'b1);
      rebuild_case(p, 2048, -4, 0, 1'b1);
      rebuild_case(p, 2048, -100, 0, 1'b1);
      rebuild_case(p, 2048, -511, 0, 1'b1);
      rebuild_case(p, 1459, -499, 0, 1'b1);
      rebuild_case(p, 1459, 100, 0, 1'b1);
      rebuild_case(p, 2048, -300, 1, 1'b1);
      rebuild_case(p, 1459, -20, 1, 1'b1);
      rebuild_case(p, 1459, 30, 1, 1'b1);
      rebuild_case(p, 2048, -3, 2, 1'b0);
      rebuild_case(p, 2048, -700, 0, 1'b0);
    end
    phc_count = 1000;

    // With the PHC running, so that pops meet second and epoch changes; the
    // predictor checks every read against the rule
    phc_running = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      elt_ts_cpl_t c;
      logic [11:0] base;
      logic [31:0] unused_data;
      int p;
      p = $urandom_range(NumPorts - 1);
      base = 12'(12'h100 + 12'h40 * p);
      c = random_completion(2'(p));
      c.stamp.epoch = phc_epoch;
      c.stamp.sec = phc_time.sec - SecWidth'($urandom_range(400));
      @(negedge clk);
      ts_cpl <= c;
      @(negedge clk);
      ts_cpl <= '0;
      wait_cycles($urandom_range(3));
      rd(base + 12'h18, unused_data);
      rd(base + 12'h20, unused_data);
      rd(base + 12'h24, unused_data);
    end
    phc_running = 1'b0;
    wr(12'h010, 32'hFFFF_FFFF);
  endtask

  // Setup and access phases of a write, left on the bus
  task automatic start_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= 1'b1;
    apb_req.paddr <= addr;
    apb_req.pwdata <= data;
    apb_req.pstrb <= 4'hF;
    @(negedge clk);
    apb_req.penable <= 1'b1;
  endtask

  // Reset in the middle of a transfer, then an access at once
  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    bit error;
    wr(12'h014, 32'h1FFF);
    wr(12'h324, 32'h0000_BEEF);
    start_write(12'h328, 32'h1234_5678);
    rst_n <= 1'b0;
    @(negedge clk);
    apb_req <= '0;
    wait_cycles(2);
    // Setup phase in the first cycle out of reset
    fork
      begin
        @(negedge clk);
        rst_n <= 1'b1;
      end
      apb_transfer(1'b0, 12'h000, '0, 4'h0, data, error);
    join
    apb_idle();
    check(data == 32'h454C_5401 && !error, $sformatf("first read after reset 0x%08h", data));
    rd(12'h328, data);
    check(data == 32'h0, "write cut by reset took effect");
    fork
      begin
        @(negedge clk);
        rst_n <= 1'b0;
        @(negedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(negedge clk);
        start_write(12'h324, 32'h0000_1357);
      end
    join
    apb_idle();
    rd(12'h324, data);
    check(data == 32'h1357, $sformatf("write in the first cycle after reset: 0x%08h", data));
    read_all();
  endtask

  // Random traffic against the predictor and scoreboard
  task automatic test_random(int operations);
    logic [31:0] data;
    logic [31:0] unused_data;
    bit error;
    random_inputs = 1'b1;
    phc_running   = 1'b1;
    for (int i = 0; i < operations; i++) begin
      elt_reg r;
      logic [11:0] addr;
      int choice;
      choice = $urandom_range(9);
      r = model.regs[$urandom_range(model.regs.size()-1)];
      addr = r.addr;
      if (choice == 0) begin
        addr = 12'($urandom);
      end
      if (choice < 5) begin
        apb_transfer(1'b1, addr, $urandom, 4'($urandom), unused_data, error);
      end else begin
        apb_transfer(1'b0, addr, '0, 4'h0, data, error);
      end
      if ($urandom_range(3) != 0) apb_idle();
    end
    apb_idle();
    random_inputs = 1'b0;
    phc_running   = 1'b0;
    quiet_inputs();
    wait_cycles(4);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > CycleBudget) begin
      $fatal(1, "[%s] test still running after %0d cycles", Name, CycleBudget);
    end
  end

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    messages = 0;
    cycle = 0;
    irq_high_cycles = 0;
    ts_pushes_accepted = 0;
    ts_pushes_dropped = 0;
    ts_reads_completed = 0;
    ts_track_ids = 1'b0;
    foreach (load_pulses[p]) load_pulses[p] = 0;
    phc_count = 1000;
    phc_running = 1'b0;
    random_inputs = 1'b0;
    void'($urandom(Seed));
    model = new(Cfg.HasServo, Cfg.HasOneStep, Cfg.HasRx, Cfg.NumPorts, Cfg.HasHist);
    reg_int_en = model.get("INT_EN");
    reg_step_sec_hi = model.get("STEP_SEC_HI");
    reg_step_sec_lo = model.get("STEP_SEC_LO");
    reg_step_ns = model.get("STEP_NS");
    reg_set_sec_hi = model.get("SET_SEC_HI");
    reg_set_sec_lo = model.get("SET_SEC_LO");
    reg_set_ns = model.get("SET_NS");
    reg_freq_adj = model.get("FREQ_ADJ");
    reg_slew_offset = model.get("SLEW_OFFSET");
    reg_slew_rate = model.get("SLEW_RATE");
    reg_timeout_bound = model.get("TIMEOUT_BOUND");
    reg_dma_ctrl = model.get("DMA_CTRL");
    reg_ring_base_lo = model.get("RING_BASE_LO");
    reg_ring_base_hi = model.get("RING_BASE_HI");
    reg_ring_log2 = model.get("RING_LOG2");
    reg_ring_rdptr = model.get("RING_RDPTR");
    reg_wb_addr_lo = model.get("WB_ADDR_LO");
    reg_wb_addr_hi = model.get("WB_ADDR_HI");
    reg_mod_count = model.get("MOD_COUNT");
    reg_mod_timer = model.get("MOD_TIMER");
    reg_servo_ctrl = model.get("SERVO_CTRL");
    reg_servo_kp = model.get("SERVO_KP");
    reg_servo_ki = model.get("SERVO_KI");
    reg_servo_step_th = model.get("SERVO_STEP_TH");
    reg_servo_clamp = model.get("SERVO_CLAMP");
    reg_servo_offset = model.get("SERVO_OFFSET");
    reg_servo_lock_th = model.get("SERVO_LOCK_TH");
    reg_servo_lock_count = model.get("SERVO_LOCK_COUNT");
    reg_ref_ctrl = model.get("REF_CTRL");
    reg_ref_period = model.get("REF_PERIOD");
    reg_ref_window = model.get("REF_WINDOW");
    reg_ref_min_width = model.get("REF_MIN_WIDTH");
    reg_ref_discard_limit = model.get("REF_DISCARD_LIMIT");
    reg_out_start_ns = model.get("OUT_START_NS");
    reg_out_period = model.get("OUT_PERIOD");
    reg_out_width = model.get("OUT_WIDTH");
    for (int p = 0; p < NumPorts; p++) begin
      reg_port_ctrl[p] = model.get($sformatf("P%0d_PORT_CTRL", p));
      reg_egress[p] = model.get($sformatf("P%0d_EGRESS_LAT", p));
      reg_ingress[p] = model.get($sformatf("P%0d_INGRESS_LAT", p));
    end
    scoreboard_reset();
    apb_req = '0;
    idle_inputs();
    // An edge on the reset, so that flops started from random state see it
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    checks_on = 1'b1;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    test_reset_values();
    test_bit_bash();
    test_unmapped_sweep();
    test_commands();
    test_port_settings();
    test_port_enable_latency();
    test_irq();
    test_w1c_race();
    test_time_shadow();
    test_ts_fifo();
    test_ts_race();
    test_ts_rebuild();
    test_reset_mid_transfer();
    test_random(3000);
    read_all();

    $display(
        "[%s] register model: %0d reads checked against the mirror, %0d writes predicted, %0d mismatches",
        Name, model.reads_checked, model.writes_predicted, model.mismatches);
    $display("[%s] completions: %0d accepted, %0d dropped, %0d read; irq high in %0d cycles",
             Name, ts_pushes_accepted, ts_pushes_dropped, ts_reads_completed, irq_high_cycles);
    $display("[%s] %0d cycles of a budget of %0d", Name, cycle, CycleBudget);
    done = 1'b1;
  end

endmodule
