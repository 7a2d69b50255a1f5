// PI servo: disciplines the PHC frequency from reference or host offsets
//
// Each sample either requests a step of minus the offset or runs one loop
// update. An update is a short program on one shift-add multiplier and one
// wide adder: the integral product, the integrator clamp, the proportional
// product, the output clamp, the anti-windup write-back, rounding and the
// holdover average, about 75 cycles in all. The sample itself is held in
// the working register, so the adder reads only registers of its own.
module elt_servo
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg
) (
  input logic clk,
  input logic rst_n,

  // Settings and host samples
  input elt_servo_cfg_t                       cfg,
  input logic           [HostOffsetWidth-1:0] host_offset,
  input logic                                 host_offset_load,

  // Reference samples
  input elt_ref_sample_t ref_sample,
  input logic            ref_lost,

  // Frequency path: the host's word in, the word in force out
  input  logic [FreqWidth-1:0] host_freq,
  input  logic                 host_freq_load,
  output logic [FreqWidth-1:0] freq_adj,
  output logic                 freq_load,
  input  logic                 rate_busy,

  // Steps through the PHC scheduler
  output elt_step_t step_value,
  output logic      step_load,
  input  logic      step_pending,
  input  logic      step_refused,
  input  logic      step_done,

  // Status
  output elt_servo_status_t status,
  output logic              state_change
);

  // Datapath widths (internal values in 2^-16 frequency LSB)
  localparam int unsigned SatOffsetWidth = 32;
  localparam int unsigned MultWidth = 28;
  localparam int unsigned AccWidth = SatOffsetWidth + 1;
  localparam int unsigned ProductWidth = AccWidth + MultWidth;
  localparam int unsigned FracBits = 16;
  localparam int unsigned ProductSatWidth = 44;
  localparam int unsigned WorkWidth = ProductSatWidth + 1;

  typedef logic signed [WorkWidth-1:0] work_t;
  localparam int unsigned AluLowWidth = 23;
  localparam int unsigned LoopWidth = ClampWidth + FracBits + 1;
  localparam int unsigned ServoFreqWidth = ClampWidth + 1;
  localparam int unsigned KpShift = 4;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned AverageShift = 4;
  localparam int unsigned StepRoundShift = 8;
  localparam int unsigned UnlockShift = 2;

  // Step nanoseconds are the adder's result shifted down by 8. A positive
  // offset X gives 10^9 - floor((X + 128) / 256), which is the same as
  // floor((256 x 10^9 + 127 - X) / 256), and a negative one (128 - X) / 256.
  localparam work_t StepBasePositive = work_t'(64'd256_000_000_127);
  localparam work_t StepBaseNegative = work_t'(128);

  localparam logic [CountWidth-1:0] LastMultCount = CountWidth'(MultWidth - 1);
  localparam logic [ServoLockCountWidth-1:0] LockCountMax = '1;

  typedef enum logic [4:0] {
    PhIdle,
    PhMagnitude,
    PhDecide,
    PhStepValue,
    PhStepLoad,
    PhStepWait,
    PhMultIntegral,
    PhSubIntegral,
    PhClampIntegral,
    PhSignIntegral,
    PhMultProportional,
    PhSubProportional,
    PhClampOutput,
    PhSignOutput,
    PhWriteBack,
    PhRound,
    PhAverageDiff,
    PhAverageAdd,
    PhAverageSet,
    PhHoldover,
    PhResume,
    PhInitLoad,
    PhInitClamp,
    PhInitStore,
    PhStall
  } phase_e;

  typedef struct packed {
    logic a_work;
    logic a_integral;
    logic a_average;
    logic a_step;
    logic b_work;
    logic b_product;
    logic b_fraction;
    logic b_half_lsb;
    logic invert;
    logic carry;
  } alu_sel_t;

  phase_e                                       phase_q;
  elt_servo_state_e                             state_q;
  elt_servo_state_e                             state_d;
  logic             [           CountWidth-1:0] count_q;
  logic             [  ServoLockCountWidth-1:0] lock_count_q;
  logic                                         lock_in_q;
  logic                                         unlock_q;
  logic                                         clamped_q;
  logic                                         clamp_negative_q;
  logic                                         was_locked_q;
  logic                                         host_word_q;

  // Multiplier
  logic signed      [             AccWidth-1:0] acc_q;
  logic             [            MultWidth-1:0] mult_q;
  logic signed      [             AccWidth-1:0] acc_sum;
  logic signed      [         ProductWidth-1:0] product;
  logic                                         product_negative;
  logic                                         product_fits;
  work_t                                        product_operand;

  // Working register and adder
  work_t                                        work_d;
  logic                                         work_write;
  logic                                         work_clk;
  logic signed      [             AccWidth-1:0] acc_d;
  logic             [            MultWidth-1:0] mult_d;
  logic                                         mult_write;
  logic                                         mult_clk;
  work_t                                        work_q;
  work_t                                        alu_a;
  work_t                                        alu_b;
  work_t                                        alu_sum;
  alu_sel_t                                     alu_sel;
  work_t                                        alu_b_eff;
  logic             [          AluLowWidth-1:0] alu_low;
  logic                                         alu_low_carry;
  logic                                         alu_carry_q;
  logic             [WorkWidth-AluLowWidth-1:0] alu_high;
  logic                                         alu_phase;
  logic                                         half_q;
  logic                                         alu_low_write;
  phase_e                                       phase_act;
  phase_e                                       phase_d;
  work_t                                        clamp_value;
  logic                                         work_negative;
  work_t                                        work_folded;
  logic                                         outside_clamp;
  logic                                         host_fits;
  work_t                                        work_clamped;
  work_t                                        host_scaled;

  // Loop state, written through clock-gated banks
  logic                                         offset_negative;
  logic signed      [            LoopWidth-1:0] integral_q;
  logic signed      [            LoopWidth-1:0] average_q;
  logic signed      [       ServoFreqWidth-1:0] freq_q;
  logic                                         offset_write;
  logic                                         integral_write;
  logic                                         average_write;
  logic                                         freq_write;
  logic                                         offset_clk;
  logic                                         integral_clk;
  logic                                         average_clk;
  logic                                         freq_clk;
  logic signed      [            LoopWidth-1:0] integral_d;
  logic signed      [            LoopWidth-1:0] average_d;
  logic signed      [       ServoFreqWidth-1:0] freq_d;
  logic signed      [       SatOffsetWidth-1:0] offset_sat;
  logic signed      [       SatOffsetWidth-1:0] offset_sat_d;

  // Sample and control
  logic                                         sample_valid;
  logic signed      [          OffsetWidth-1:0] sample_offset;
  logic                                         accept;
  logic                                         enabled;
  logic                                         enable_q;
  logic                                         disable_load_q;
  logic                                         servo_load_q;
  logic                                         step_enabled;
  logic             [  ServoLockCountWidth-1:0] lock_count_next;
  logic                                         lock_reached;
  logic             [            WorkWidth-1:0] step_limit;
  logic             [            WorkWidth-1:0] lock_limit;
  logic             [            WorkWidth-1:0] unlock_limit;

  // Sample select
  assign sample_valid = cfg.host_source ? host_offset_load : ref_sample.valid;
  assign sample_offset = cfg.host_source ? OffsetWidth'($signed(host_offset)) : ref_sample.offset;
  assign enabled = cfg.enable;
  assign accept = sample_valid && enabled && (phase_q == PhIdle) && !step_pending
               && ((state_q == ServoAcquire) || (state_q == ServoLocked));

  // Offset saturated to 32 bits for the products and the status. It is
  // saturated on its way into the offset bank, because the range check in
  // front of the multiplier's add left the accumulator under the margin.
  always_comb begin
    if (sample_offset[OffsetWidth-1:SatOffsetWidth-1] == '0
        || sample_offset[OffsetWidth-1:SatOffsetWidth-1] == '1) begin
      offset_sat_d = sample_offset[SatOffsetWidth-1:0];
    end else begin
      offset_sat_d = {
        sample_offset[OffsetWidth-1], {(SatOffsetWidth - 1) {!sample_offset[OffsetWidth-1]}}
      };
    end
  end

  // Shift-add multiplier, gain bits LSB first, product low bits shift into mult_q
  assign acc_sum = acc_q + (mult_q[0] ? AccWidth'(offset_sat) : AccWidth'(0));
  assign product = {acc_q, mult_q};
  assign product_negative = acc_q[AccWidth-1];
  assign product_fits = (acc_q[AccWidth-1:ProductSatWidth-1-MultWidth] == '0)
                     || (acc_q[AccWidth-1:ProductSatWidth-1-MultWidth] == '1);

  // A product beyond 44 bits is not saturated but marked by its top three
  // bits, 010 or 101. That keeps it at least 2^43 from zero, so every sum it
  // enters lies outside the clamp on the product's side, and under 3 x 2^42,
  // so such a sum still fits the adder. Both clamps then give what a
  // saturated product would.
  assign product_operand = {
    product_negative,
    product_negative ^ !product_fits,
    product_fits ? product[ProductSatWidth-2] : product_negative,
    product[ProductSatWidth-3:0]
  };

  // Clamp of the working register
  // One compare serves both limits. A negative value is folded to its ones'
  // complement, -v - 1, and the appended sign bit turns "-v - 1 >= C" into a
  // strict compare.
  assign clamp_value   = work_t'({cfg.clamp, FracBits'(0)});
  assign work_negative = work_q[WorkWidth-1];
  assign work_folded   = work_q ^ {WorkWidth{work_negative}};
  assign outside_clamp = {work_folded, work_negative} > {clamp_value, 1'b0};

  always_comb begin
    work_clamped = work_q;
    if (outside_clamp) begin
      work_clamped = clamp_value;
    end
  end

  // Host word in internal units. A word too wide for the working register
  // only has to land outside the clamp on its own side, so its second bit
  // is forced to the opposite of the sign.
  assign host_fits = (host_freq[FreqWidth-1:WorkWidth-FracBits-1] == '0)
                  || (host_freq[FreqWidth-1:WorkWidth-FracBits-1] == '1);
  assign host_scaled = {
    host_freq[FreqWidth-1],
    host_fits ? host_freq[WorkWidth-FracBits-2] : !host_freq[FreqWidth-1],
    host_freq[WorkWidth-FracBits-3:0],
    FracBits'(0)
  };

  // Shared adder, operands picked by one-hot selects decoded from the phase
  always_comb begin
    alu_a = '0;
    alu_b = '0;
    if (alu_sel.a_work) alu_a |= work_q;
    if (alu_sel.a_integral) alu_a |= work_t'(integral_q);
    if (alu_sel.a_average) alu_a |= work_t'(average_q);
    if (alu_sel.a_step) alu_a |= offset_negative ? StepBaseNegative : StepBasePositive;
    if (alu_sel.b_work) alu_b |= work_q;
    if (alu_sel.b_product) alu_b |= product_operand;
    if (alu_sel.b_fraction) alu_b |= work_q >>> AverageShift;
    if (alu_sel.b_half_lsb) alu_b |= work_t'(1) <<< (FracBits - 1);
  end

  // The add takes two cycles, because a 45-bit ripple add does not fit in one
  // core cycle at the slow corner. The first keeps only the low half's carry.
  // The operands hold still until the second, which adds the high half on
  // that carry and the low half again beside it, so no low half is stored.
  assign alu_b_eff = alu_b ^ {WorkWidth{alu_sel.invert}};
  assign {alu_low_carry, alu_low} = {1'b0, alu_a[AluLowWidth-1:0]}
                                  + {1'b0, alu_b_eff[AluLowWidth-1:0]} + (AluLowWidth + 1)'(alu_sel.carry);
  assign alu_high = alu_a[WorkWidth-1:AluLowWidth] + alu_b_eff[WorkWidth-1:AluLowWidth]
                  + (WorkWidth - AluLowWidth)'(alu_carry_q);
  assign alu_sum = {alu_high, alu_low};

  assign alu_low_write = alu_phase && !half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else begin
      half_q <= alu_low_write;
    end
  end

  always_ff @(posedge clk) begin
    alu_carry_q <= alu_low_carry;
  end

  // The offset bank's gate also opens while rst_n is low, so it takes its
  // reset value on a clock edge even when rst_n is low from power-up with no
  // falling edge to trigger the asynchronous reset. The other banks have no
  // reset: the integrator is loaded on enable, the average on lock, the word
  // before host_word_q lets it out, and the working register with each sample.

  // Thresholds against the offset magnitude in work_q
  assign step_enabled = (cfg.step_threshold != '0);
  assign step_limit   = WorkWidth'({cfg.step_threshold, StepRoundShift'(0)});
  assign lock_limit   = WorkWidth'(cfg.lock_threshold);
  assign unlock_limit = WorkWidth'({cfg.lock_threshold, UnlockShift'(0)});

  // Lock count after this update
  assign lock_count_next = (lock_count_q == LockCountMax) ? lock_count_q : lock_count_q + 1'b1;
  assign lock_reached    = lock_in_q && (lock_count_next >= cfg.lock_count);

  // Phases that use the adder last two cycles and act in the second
  always_comb begin
    case (phase_q)
      PhMagnitude, PhStepValue, PhSubIntegral, PhSubProportional, PhWriteBack,
      PhRound, PhAverageDiff, PhAverageAdd, PhHoldover, PhAverageSet, PhInitStore, PhResume,
      PhSignIntegral, PhSignOutput:
      alu_phase = 1'b1;
      default: alu_phase = 1'b0;
    endcase
  end

  assign phase_act = (alu_phase && !half_q) ? PhStall : phase_q;

  // Next phase
  always_comb begin
    phase_d = phase_q;
    case (phase_q)
      PhIdle: begin
        if (accept) begin
          phase_d = PhMagnitude;
        end else if (enabled && !enable_q) begin
          phase_d = PhInitLoad;
        end else if (enabled && (state_q == ServoLocked) && ref_lost && !cfg.host_source) begin
          phase_d = PhHoldover;
        end else if (enabled && (state_q == ServoHoldover) && (!ref_lost || cfg.host_source)) begin
          phase_d = PhResume;
        end
      end
      PhMagnitude: phase_d = PhDecide;
      PhDecide: phase_d = (step_enabled && (work_q > step_limit)) ? PhStepValue : PhMultIntegral;
      PhStepValue: phase_d = PhStepLoad;
      PhStepLoad: phase_d = PhStepWait;
      // The refusal or the PHC's pending flag shows one cycle after the load
      PhStepWait: phase_d = PhIdle;
      PhMultIntegral: begin
        if (count_q == LastMultCount) begin
          phase_d = PhSubIntegral;
        end
      end
      PhMultProportional: begin
        if (count_q == LastMultCount) begin
          phase_d = PhSubProportional;
        end
      end
      PhSubIntegral: phase_d = PhClampIntegral;
      PhClampIntegral: phase_d = PhSignIntegral;
      PhSignIntegral: phase_d = PhMultProportional;
      PhSubProportional: phase_d = PhClampOutput;
      PhClampOutput: phase_d = PhSignOutput;
      PhSignOutput: phase_d = PhWriteBack;
      PhWriteBack: phase_d = PhRound;
      PhRound: begin
        if (was_locked_q) begin
          phase_d = PhAverageDiff;
        end else if (state_q == ServoAcquire && lock_reached) begin
          phase_d = PhAverageSet;
        end else begin
          phase_d = PhIdle;
        end
      end
      PhAverageDiff: phase_d = PhAverageAdd;
      PhAverageAdd: phase_d = PhIdle;
      PhHoldover: phase_d = PhIdle;
      PhInitLoad: phase_d = PhInitClamp;
      PhInitClamp: phase_d = PhInitStore;
      default: phase_d = PhIdle;
    endcase

    if (alu_phase && !half_q) begin
      phase_d = phase_q;
    end

    // Disable stops any update
    if (!enabled) begin
      phase_d = PhIdle;
    end
  end

  // Adder operands
  always_comb begin
    alu_sel = '0;
    case (phase_q)
      PhMagnitude: begin
        alu_sel.b_work = 1'b1;
        alu_sel.invert = offset_negative;
        alu_sel.carry  = offset_negative;
      end
      // A clamp writes +C, and the sign goes back on here
      PhSignIntegral, PhSignOutput, PhInitStore: begin
        alu_sel.b_work = 1'b1;
        alu_sel.invert = clamp_negative_q;
        alu_sel.carry  = clamp_negative_q;
      end
      PhStepValue: begin
        alu_sel.a_step = 1'b1;
        alu_sel.b_work = 1'b1;
        alu_sel.invert = !offset_negative;
        alu_sel.carry  = !offset_negative;
      end
      PhSubIntegral: begin
        alu_sel.a_integral = 1'b1;
        alu_sel.b_product  = 1'b1;
        alu_sel.invert     = 1'b1;
        alu_sel.carry      = 1'b1;
      end
      PhSubProportional: begin
        alu_sel.a_work    = 1'b1;
        alu_sel.b_product = 1'b1;
        alu_sel.invert    = 1'b1;
        alu_sel.carry     = 1'b1;
      end
      PhWriteBack: begin
        alu_sel.a_work    = 1'b1;
        alu_sel.b_product = 1'b1;
      end
      PhRound: begin
        alu_sel.a_work     = 1'b1;
        alu_sel.b_half_lsb = 1'b1;
      end
      // A - O - 1, then A - ((A - O - 1) >> 4) - 1, which is
      // A + floor((O - A) / 16) without a second copy of A on the b side
      PhAverageDiff: begin
        alu_sel.a_average = 1'b1;
        alu_sel.b_work    = 1'b1;
        alu_sel.invert    = 1'b1;
      end
      PhAverageAdd: begin
        alu_sel.a_average  = 1'b1;
        alu_sel.b_fraction = 1'b1;
        alu_sel.invert     = 1'b1;
      end
      PhHoldover: begin
        alu_sel.a_average  = 1'b1;
        alu_sel.b_half_lsb = 1'b1;
      end
      PhAverageSet: alu_sel.a_work = 1'b1;
      PhResume: alu_sel.a_average = 1'b1;
      default: ;
    endcase
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PhIdle;
      state_q        <= ServoFreeRun;
      enable_q       <= 1'b0;
      count_q        <= '0;
      lock_count_q   <= '0;
      lock_in_q      <= 1'b0;
      unlock_q       <= 1'b0;
      clamped_q      <= 1'b0;
      clamp_negative_q <= 1'b0;
      was_locked_q   <= 1'b0;
      servo_load_q   <= 1'b0;
      disable_load_q <= 1'b0;
      state_change   <= 1'b0;
      host_word_q    <= 1'b1;
    end else begin
      servo_load_q   <= 1'b0;
      disable_load_q <= 1'b0;
      state_change   <= (state_d != state_q);
      state_q        <= state_d;
      enable_q       <= enabled;

      phase_q        <= phase_d;

      case (phase_act)
        PhDecide: begin
          lock_in_q    <= work_q <= lock_limit;
          unlock_q     <= work_q > unlock_limit;
          was_locked_q <= (state_q == ServoLocked);
          count_q      <= '0;
        end

        PhMultIntegral, PhMultProportional: begin
          count_q <= count_q + 1'b1;
        end

        PhClampIntegral: begin
          count_q          <= '0;
          clamp_negative_q <= outside_clamp && work_negative;
        end

        PhClampOutput: begin
          clamped_q        <= outside_clamp;
          clamp_negative_q <= outside_clamp && work_negative;
        end

        PhInitClamp: begin
          clamp_negative_q <= outside_clamp && work_negative;
        end

        PhRound, PhHoldover: begin
          servo_load_q <= 1'b1;
          host_word_q  <= 1'b0;
        end

        PhInitLoad: begin
          host_word_q <= 1'b1;
        end

        default: ;
      endcase

      // Disable hands the PHC back to the host's word
      if (!enabled && enable_q) begin
        disable_load_q <= 1'b1;
      end

      // Lock count
      if (phase_act == PhRound && state_q == ServoAcquire) begin
        lock_count_q <= lock_in_q ? lock_count_next : '0;
      end
      if (state_d == ServoAcquire && state_q != ServoAcquire) begin
        lock_count_q <= '0;
      end
      if (phase_act == PhStepLoad) begin
        lock_count_q <= '0;
      end
    end
  end

  // State
  always_comb begin
    state_d = state_q;
    if (!enabled) begin
      state_d = ServoFreeRun;
    end else begin
      case (state_q)
        ServoFreeRun: begin
          if (phase_q == PhIdle && !enable_q) begin
            state_d = ServoAcquire;
          end
        end
        ServoAcquire: begin
          if (phase_act == PhRound && lock_reached) begin
            state_d = ServoLocked;
          end
        end
        ServoLocked: begin
          if (phase_act == PhStepLoad || (phase_act == PhRound && unlock_q)) begin
            state_d = ServoAcquire;
          end else if (phase_act == PhHoldover) begin
            state_d = ServoHoldover;
          end
        end
        ServoHoldover: begin
          if (phase_act == PhResume) begin
            state_d = ServoAcquire;
          end
        end
        default: state_d = ServoFreeRun;
      endcase
    end
  end

  // Working register bank
  always_comb begin
    work_write = 1'b1;
    work_d     = alu_sum;
    case (phase_act)
      PhMagnitude, PhStepValue, PhSubIntegral, PhSubProportional, PhAverageDiff: ;
      PhClampIntegral, PhClampOutput, PhInitClamp: work_d = work_clamped;
      PhSignIntegral, PhSignOutput: ;
      PhInitLoad: work_d = host_scaled;
      default: work_write = 1'b0;
    endcase
    if (offset_write) begin
      work_write = 1'b1;
      work_d     = work_t'(sample_offset);
    end
  end

  elt_clock_gate u_work_gate (
    .clk        (clk),
    .enable     (work_write),
    .test_enable(1'b0),
    .gated_clk  (work_clk)
  );

  always_ff @(posedge work_clk) begin
    work_q <= work_d;
  end

  // Multiplier bank
  always_comb begin
    mult_write = 1'b1;
    acc_d      = acc_sum >>> 1;
    mult_d     = {acc_sum[0], mult_q[MultWidth-1:1]};
    case (phase_act)
      PhMultIntegral, PhMultProportional: ;
      PhDecide: begin
        acc_d  = '0;
        mult_d = MultWidth'(cfg.ki);
      end
      PhClampIntegral: begin
        acc_d  = '0;
        mult_d = {cfg.kp, KpShift'(0)};
      end
      default: mult_write = 1'b0;
    endcase
  end

  elt_clock_gate u_mult_gate (
    .clk        (clk),
    .enable     (mult_write),
    .test_enable(1'b0),
    .gated_clk  (mult_clk)
  );

  // Product, data only
  always_ff @(posedge mult_clk) begin
    acc_q  <= acc_d;
    mult_q <= mult_d;
  end

  // Offset bank: the saturated sample and its sign, the sample itself goes
  // to the working register
  assign offset_write    = accept;

  elt_clock_gate u_offset_gate (
    .clk        (clk),
    .enable     (offset_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (offset_clk)
  );

  always_ff @(posedge offset_clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_sat      <= '0;
      offset_negative <= 1'b0;
    end else begin
      offset_sat      <= offset_sat_d;
      offset_negative <= sample_offset[OffsetWidth-1];
    end
  end

  // Integrator bank
  assign integral_write = (phase_act == PhWriteBack && !clamped_q) || (phase_act == PhInitStore)
                       || (phase_act == PhResume);
  assign integral_d = LoopWidth'(alu_sum);

  elt_clock_gate u_integral_gate (
    .clk        (clk),
    .enable     (integral_write),
    .test_enable(1'b0),
    .gated_clk  (integral_clk)
  );

  always_ff @(posedge integral_clk) begin
    integral_q <= integral_d;
  end

  // Average bank
  assign average_write = (phase_act == PhAverageAdd) || (phase_act == PhAverageSet);
  assign average_d = LoopWidth'(alu_sum);

  elt_clock_gate u_average_gate (
    .clk        (clk),
    .enable     (average_write),
    .test_enable(1'b0),
    .gated_clk  (average_clk)
  );

  always_ff @(posedge average_clk) begin
    average_q <= average_d;
  end

  // Frequency word bank
  assign freq_write = (phase_act == PhRound) || (phase_act == PhHoldover);
  assign freq_d = ServoFreqWidth'(alu_sum >>> FracBits);

  elt_clock_gate u_freq_gate (
    .clk        (clk),
    .enable     (freq_write),
    .test_enable(1'b0),
    .gated_clk  (freq_clk)
  );

  always_ff @(posedge freq_clk) begin
    freq_q <= freq_d;
  end

  // Outputs
  // The word in force follows the host until the first update after enable
  assign freq_adj = (state_q == ServoFreeRun || host_word_q) ? host_freq : FreqWidth'(freq_q);
  assign freq_load = (state_q == ServoFreeRun) ? (host_freq_load || disable_load_q) : servo_load_q;
  assign step_load = (phase_act == PhStepLoad);
  // A step always has a nonzero offset, so the sign alone picks the seconds
  assign step_value = '{sec: offset_negative ? '0 : '1, ns: work_q[StepRoundShift+:NsWidth]};

  assign status = '{state: state_q, freq: freq_adj, last_offset: offset_sat};

  logic unused;
  assign unused = ^{rate_busy, step_refused, step_done, Cfg.NumPorts};

`ifndef SYNTHESIS
  // A host step or time write can become pending while a sample that asks
  // for a step is worked on, and the PHC then refuses the servo's request
  assert property (@(posedge clk) disable iff (!rst_n) step_load && step_pending |=> step_refused);

  // The step magnitude is below one second
  assert property (@(posedge clk) disable iff (!rst_n) step_load |-> step_value.ns < NsPerSec);

  // The integrator stays within the clamp it was written under
  assert property (@(posedge clk) disable iff (!rst_n)
    (phase_q == PhMultProportional) |-> (work_q <= clamp_value) && (work_q >= -clamp_value));

  // A servo word is loaded only outside free-run
  assert property (@(posedge clk) disable iff (!rst_n) servo_load_q |-> (state_q != ServoFreeRun));

  // Updates finish within the specified bound
  logic [6:0] busy_cycles_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (phase_q == PhIdle) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles_q < 7'd100);

  // Registered saturation follows the sample
  a_offset_sat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    offset_write |=> (work_q[OffsetWidth-1:SatOffsetWidth-1] == '0
                      || work_q[OffsetWidth-1:SatOffsetWidth-1] == '1)
        ? offset_sat == work_q[SatOffsetWidth-1:0]
        : offset_sat == {work_q[OffsetWidth-1], {(SatOffsetWidth - 1) {!work_q[OffsetWidth-1]}}})
  else $error("saturated offset differs from the sample");
`endif

endmodule
