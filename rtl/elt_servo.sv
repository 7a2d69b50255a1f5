// PI servo: disciplines the PHC frequency from reference or host offsets
//
// Each sample either requests a step of minus the offset or runs one loop
// update. An update is a short program on one shift-add multiplier and one
// wide adder: the integral product, the integrator clamp, the proportional
// product, the output clamp, the anti-windup write-back, rounding and the
// holdover average, about 70 cycles in all.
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

  // Datapath widths, internal values are in 2^-16 frequency LSB
  localparam int unsigned SatOffsetWidth = 32;
  localparam int unsigned MultWidth = 28;
  localparam int unsigned AccWidth = SatOffsetWidth + 1;
  localparam int unsigned ProductWidth = AccWidth + MultWidth;
  localparam int unsigned FracBits = 16;
  localparam int unsigned ProductSatWidth = 44;
  localparam int unsigned WorkWidth = ProductSatWidth + 1;
  localparam int unsigned LoopWidth = ClampWidth + FracBits + 1;
  localparam int unsigned KpShift = 4;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned AverageShift = 4;
  localparam int unsigned StepRoundShift = 8;
  localparam int unsigned UnlockShift = 2;

  localparam logic [CountWidth-1:0] LastMultCount = CountWidth'(MultWidth - 1);
  localparam logic [ServoLockCountWidth-1:0] LockCountMax = '1;

  typedef logic signed [WorkWidth-1:0] work_t;

  typedef enum logic [4:0] {
    PhIdle,
    PhMagnitude,
    PhDecide,
    PhStepRound,
    PhStepValue,
    PhStepLoad,
    PhStepWait,
    PhMultIntegral,
    PhSubIntegral,
    PhClampIntegral,
    PhMultProportional,
    PhSubProportional,
    PhClampOutput,
    PhWriteBack,
    PhRound,
    PhAverageDiff,
    PhAverageAdd,
    PhHoldover,
    PhInitLoad,
    PhInitClamp
  } phase_e;

  typedef enum logic [3:0] {
    AluZero,
    AluOffset,
    AluStepRound,
    AluStepValue,
    AluIntegral,
    AluProportional,
    AluWriteBack,
    AluRound,
    AluAverageDiff,
    AluAverageAdd,
    AluHoldover
  } alu_op_e;

  phase_e                                     phase_q;
  elt_servo_state_e                           state_q;
  elt_servo_state_e                           state_d;
  logic             [         CountWidth-1:0] count_q;
  logic             [ServoLockCountWidth-1:0] lock_count_q;
  logic                                       lock_in_q;
  logic                                       unlock_q;
  logic                                       clamped_q;
  logic                                       was_locked_q;

  // Multiplier
  logic signed      [           AccWidth-1:0] acc_q;
  logic             [          MultWidth-1:0] mult_q;
  logic signed      [           AccWidth-1:0] acc_sum;
  logic signed      [       ProductWidth-1:0] product;
  work_t                                      product_sat;
  logic                                       product_fits;

  // Working register and adder
  work_t                                      work_q;
  work_t                                      alu_a;
  work_t                                      alu_b;
  logic                                       alu_sub;
  work_t                                      alu_sum;
  alu_op_e                                    alu_op;
  work_t                                      clamp_value;
  logic                                       above_clamp;
  logic                                       below_clamp;
  work_t                                      work_clamped;
  work_t                                      host_scaled;

  // Loop state, written through clock-gated banks
  logic signed      [        OffsetWidth-1:0] offset_q;
  logic signed      [          LoopWidth-1:0] integral_q;
  logic signed      [          LoopWidth-1:0] average_q;
  logic             [          FreqWidth-1:0] freq_q;
  logic                                       offset_write;
  logic                                       integral_write;
  logic                                       average_write;
  logic                                       freq_write;
  logic                                       offset_clk;
  logic                                       integral_clk;
  logic                                       average_clk;
  logic                                       freq_clk;
  logic signed      [        OffsetWidth-1:0] offset_d;
  logic signed      [          LoopWidth-1:0] integral_d;
  logic signed      [          LoopWidth-1:0] average_d;
  logic             [          FreqWidth-1:0] freq_d;
  logic signed      [     SatOffsetWidth-1:0] offset_sat;

  // Sample and control
  logic                                       sample_valid;
  logic signed      [        OffsetWidth-1:0] sample_offset;
  logic                                       accept;
  logic                                       enabled;
  logic                                       enable_q;
  logic                                       disable_load_q;
  logic                                       servo_load_q;
  logic                                       step_enabled;
  logic             [ServoLockCountWidth-1:0] lock_count_next;
  logic                                       lock_reached;
  logic                                       offset_positive;
  logic             [          WorkWidth-1:0] step_limit;
  logic             [          WorkWidth-1:0] lock_limit;
  logic             [          WorkWidth-1:0] unlock_limit;

  // Sample select
  assign sample_valid = cfg.host_source ? host_offset_load : ref_sample.valid;
  assign sample_offset = cfg.host_source ? OffsetWidth'($signed(host_offset)) : ref_sample.offset;
  assign enabled = cfg.enable;
  assign accept = sample_valid && enabled && (phase_q == PhIdle) && !step_pending
               && ((state_q == ServoAcquire) || (state_q == ServoLocked));

  // Offset saturated to 32 bits for the products and the status
  always_comb begin
    if (offset_q[OffsetWidth-1:SatOffsetWidth-1] == '0
        || offset_q[OffsetWidth-1:SatOffsetWidth-1] == '1) begin
      offset_sat = offset_q[SatOffsetWidth-1:0];
    end else begin
      offset_sat = {offset_q[OffsetWidth-1], {(SatOffsetWidth - 1) {!offset_q[OffsetWidth-1]}}};
    end
  end

  assign offset_positive = !offset_q[OffsetWidth-1] && (offset_q != '0);

  // Shift-add multiplier, gain bits LSB first, product low bits shift into mult_q
  assign acc_sum = acc_q + (mult_q[0] ? AccWidth'(offset_sat) : AccWidth'(0));
  assign product = {acc_q, mult_q};
  assign product_fits = (product[ProductWidth-1:ProductSatWidth-1] == '0)
                     || (product[ProductWidth-1:ProductSatWidth-1] == '1);

  always_comb begin
    if (product_fits) begin
      product_sat = WorkWidth'($signed(product[ProductSatWidth-1:0]));
    end else begin
      product_sat = WorkWidth
        '($signed({product[ProductWidth-1], {(ProductSatWidth - 1) {!product[ProductWidth-1]}}}));
    end
  end

  // Clamp of the working register
  assign clamp_value = work_t'({cfg.clamp, FracBits'(0)});
  assign above_clamp = work_q > clamp_value;
  assign below_clamp = work_q < -clamp_value;

  always_comb begin
    work_clamped = work_q;
    if (above_clamp) begin
      work_clamped = clamp_value;
    end else if (below_clamp) begin
      work_clamped = -clamp_value;
    end
  end

  // Host word in internal units, saturated to the working width
  always_comb begin
    if (host_freq[FreqWidth-1:WorkWidth-FracBits-1] == '0
        || host_freq[FreqWidth-1:WorkWidth-FracBits-1] == '1) begin
      host_scaled = work_t'({host_freq[WorkWidth-FracBits-1:0], FracBits'(0)});
    end else begin
      host_scaled =
        WorkWidth'($signed({host_freq[FreqWidth-1], {(WorkWidth - 2) {!host_freq[FreqWidth-1]}}}));
    end
  end

  // Shared adder
  always_comb begin
    alu_op = AluZero;
    case (phase_q)
      PhMagnitude:       alu_op = AluOffset;
      PhStepRound:       alu_op = AluStepRound;
      PhStepValue:       alu_op = AluStepValue;
      PhSubIntegral:     alu_op = AluIntegral;
      PhSubProportional: alu_op = AluProportional;
      PhWriteBack:       alu_op = AluWriteBack;
      PhRound:           alu_op = AluRound;
      PhAverageDiff:     alu_op = AluAverageDiff;
      PhAverageAdd:      alu_op = AluAverageAdd;
      PhHoldover:        alu_op = AluHoldover;
      default:           alu_op = AluZero;
    endcase
  end

  always_comb begin
    alu_a   = '0;
    alu_b   = '0;
    alu_sub = 1'b0;
    case (alu_op)
      AluOffset: begin
        alu_b   = work_t'(offset_q);
        alu_sub = offset_q[OffsetWidth-1];
      end
      AluStepRound: begin
        alu_a = work_q;
        alu_b = work_t'(1) <<< (StepRoundShift - 1);
      end
      AluStepValue: begin
        alu_a   = offset_positive ? work_t'(NsPerSec) : '0;
        alu_b   = work_q >>> StepRoundShift;
        alu_sub = offset_positive;
      end
      AluIntegral: begin
        alu_a   = work_t'(integral_q);
        alu_b   = product_sat;
        alu_sub = 1'b1;
      end
      AluProportional: begin
        alu_a   = work_q;
        alu_b   = product_sat;
        alu_sub = 1'b1;
      end
      AluWriteBack: begin
        alu_a = work_q;
        alu_b = product_sat;
      end
      AluRound: begin
        alu_a = work_q;
        alu_b = work_t'(1) <<< (FracBits - 1);
      end
      AluAverageDiff: begin
        alu_a   = work_q;
        alu_b   = work_t'(average_q);
        alu_sub = 1'b1;
      end
      AluAverageAdd: begin
        alu_a = work_t'(average_q);
        alu_b = work_q >>> AverageShift;
      end
      AluHoldover: begin
        alu_a = work_t'(average_q);
        alu_b = work_t'(1) <<< (FracBits - 1);
      end
      default: ;
    endcase
  end

  assign alu_sum = alu_sub ? alu_a - alu_b : alu_a + alu_b;

  // Thresholds against the offset magnitude in work_q
  assign step_enabled = (cfg.step_threshold != '0);
  assign step_limit   = WorkWidth'({cfg.step_threshold, StepRoundShift'(0)});
  assign lock_limit   = WorkWidth'(cfg.lock_threshold);
  assign unlock_limit = WorkWidth'({cfg.lock_threshold, UnlockShift'(0)});

  // Lock count after this update
  assign lock_count_next = (lock_count_q == LockCountMax) ? lock_count_q : lock_count_q + 1'b1;
  assign lock_reached    = lock_in_q && (lock_count_next >= cfg.lock_count);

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
      was_locked_q   <= 1'b0;
      acc_q          <= '0;
      mult_q         <= '0;
      work_q         <= '0;
      servo_load_q   <= 1'b0;
      disable_load_q <= 1'b0;
      state_change   <= 1'b0;
    end else begin
      servo_load_q   <= 1'b0;
      disable_load_q <= 1'b0;
      state_change   <= (state_d != state_q);
      state_q        <= state_d;
      enable_q       <= enabled;

      case (phase_q)
        PhIdle: begin
          if (accept) begin
            phase_q <= PhMagnitude;
          end else if (enabled && !enable_q) begin
            phase_q <= PhInitLoad;
          end else if (enabled && (state_q == ServoLocked) && ref_lost && !cfg.host_source) begin
            phase_q <= PhHoldover;
          end
        end

        PhMagnitude: begin
          work_q  <= alu_sum;
          phase_q <= PhDecide;
        end

        PhDecide: begin
          lock_in_q    <= work_q <= lock_limit;
          unlock_q     <= work_q > unlock_limit;
          was_locked_q <= (state_q == ServoLocked);
          if (step_enabled && (work_q > step_limit)) begin
            phase_q <= PhStepRound;
          end else begin
            phase_q <= PhMultIntegral;
            count_q <= '0;
            acc_q   <= '0;
            mult_q  <= MultWidth'(cfg.ki);
          end
        end

        PhStepRound: begin
          work_q  <= alu_sum;
          phase_q <= PhStepValue;
        end

        PhStepValue: begin
          work_q  <= alu_sum;
          phase_q <= PhStepLoad;
        end

        PhStepLoad: begin
          phase_q <= PhStepWait;
        end

        // The refusal or the PHC's pending flag shows one cycle after the load
        PhStepWait: begin
          phase_q <= PhIdle;
        end

        PhMultIntegral, PhMultProportional: begin
          acc_q   <= acc_sum >>> 1;
          mult_q  <= {acc_sum[0], mult_q[MultWidth-1:1]};
          count_q <= count_q + 1'b1;
          if (count_q == LastMultCount) begin
            phase_q <= (phase_q == PhMultIntegral) ? PhSubIntegral : PhSubProportional;
          end
        end

        PhSubIntegral: begin
          work_q  <= alu_sum;
          phase_q <= PhClampIntegral;
        end

        PhClampIntegral: begin
          work_q  <= work_clamped;
          phase_q <= PhMultProportional;
          count_q <= '0;
          acc_q   <= '0;
          mult_q  <= {cfg.kp, KpShift'(0)};
        end

        PhSubProportional: begin
          work_q  <= alu_sum;
          phase_q <= PhClampOutput;
        end

        PhClampOutput: begin
          work_q    <= work_clamped;
          clamped_q <= above_clamp || below_clamp;
          phase_q   <= PhWriteBack;
        end

        PhWriteBack: begin
          phase_q <= PhRound;
        end

        PhRound: begin
          servo_load_q <= 1'b1;
          phase_q      <= was_locked_q ? PhAverageDiff : PhIdle;
        end

        PhAverageDiff: begin
          work_q  <= alu_sum;
          phase_q <= PhAverageAdd;
        end

        PhAverageAdd: begin
          phase_q <= PhIdle;
        end

        PhHoldover: begin
          servo_load_q <= 1'b1;
          phase_q      <= PhIdle;
        end

        PhInitLoad: begin
          work_q  <= host_scaled;
          phase_q <= PhInitClamp;
        end

        PhInitClamp: begin
          phase_q <= PhIdle;
        end

        default: phase_q <= PhIdle;
      endcase

      // Disable stops any update and hands the PHC back to the host's word
      if (!enabled) begin
        phase_q <= PhIdle;
        if (enable_q) begin
          disable_load_q <= 1'b1;
        end
      end

      // Lock count
      if (phase_q == PhRound && state_q == ServoAcquire) begin
        lock_count_q <= lock_in_q ? lock_count_next : '0;
      end
      if (state_d == ServoAcquire && state_q != ServoAcquire) begin
        lock_count_q <= '0;
      end
      if (phase_q == PhStepLoad) begin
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
          if (phase_q == PhRound && lock_reached) begin
            state_d = ServoLocked;
          end
        end
        ServoLocked: begin
          if (phase_q == PhStepLoad || (phase_q == PhRound && unlock_q)) begin
            state_d = ServoAcquire;
          end else if (phase_q == PhHoldover) begin
            state_d = ServoHoldover;
          end
        end
        ServoHoldover: begin
          if (phase_q == PhIdle && (!ref_lost || cfg.host_source)) begin
            state_d = ServoAcquire;
          end
        end
        default: state_d = ServoFreeRun;
      endcase
    end
  end

  // Offset bank
  assign offset_write = accept;
  assign offset_d     = sample_offset;

  elt_clock_gate u_offset_gate (
    .clk        (clk),
    .enable     (offset_write),
    .test_enable(1'b0),
    .gated_clk  (offset_clk)
  );

  always_ff @(posedge offset_clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else begin
      offset_q <= offset_d;
    end
  end

  // Integrator bank
  always_comb begin
    integral_write = 1'b0;
    integral_d     = LoopWidth'(alu_sum);
    if (phase_q == PhWriteBack && !clamped_q) begin
      integral_write = 1'b1;
    end
    if (phase_q == PhInitClamp) begin
      integral_write = 1'b1;
      integral_d     = LoopWidth'(work_clamped);
    end
    if (state_q == ServoHoldover && state_d == ServoAcquire) begin
      integral_write = 1'b1;
      integral_d     = average_q;
    end
  end

  elt_clock_gate u_integral_gate (
    .clk        (clk),
    .enable     (integral_write),
    .test_enable(1'b0),
    .gated_clk  (integral_clk)
  );

  always_ff @(posedge integral_clk or negedge rst_n) begin
    if (!rst_n) begin
      integral_q <= '0;
    end else begin
      integral_q <= integral_d;
    end
  end

  // Average bank
  always_comb begin
    average_write = 1'b0;
    average_d     = LoopWidth'(alu_sum);
    if (phase_q == PhAverageAdd) begin
      average_write = 1'b1;
    end
    if (phase_q == PhRound && state_q == ServoAcquire && lock_reached) begin
      average_write = 1'b1;
      average_d     = LoopWidth'(work_q);
    end
  end

  elt_clock_gate u_average_gate (
    .clk        (clk),
    .enable     (average_write),
    .test_enable(1'b0),
    .gated_clk  (average_clk)
  );

  always_ff @(posedge average_clk or negedge rst_n) begin
    if (!rst_n) begin
      average_q <= '0;
    end else begin
      average_q <= average_d;
    end
  end

  // Frequency word bank
  always_comb begin
    freq_write = 1'b0;
    freq_d     = FreqWidth'(alu_sum >>> FracBits);
    if (phase_q == PhRound || phase_q == PhHoldover) begin
      freq_write = 1'b1;
    end
    if (phase_q == PhInitLoad) begin
      freq_write = 1'b1;
      freq_d     = host_freq;
    end
  end

  elt_clock_gate u_freq_gate (
    .clk        (clk),
    .enable     (freq_write),
    .test_enable(1'b0),
    .gated_clk  (freq_clk)
  );

  always_ff @(posedge freq_clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
    end else begin
      freq_q <= freq_d;
    end
  end

  // Outputs
  // The word in force follows the host until the first update after enable
  assign freq_adj = (state_q == ServoFreeRun || phase_q == PhInitLoad) ? host_freq : freq_q;
  assign freq_load = (state_q == ServoFreeRun) ? (host_freq_load || disable_load_q) : servo_load_q;
  assign step_load = (phase_q == PhStepLoad);
  assign step_value = '{sec: offset_positive ? '1 : '0, ns: work_q[NsWidth-1:0]};

  assign status = '{state: state_q, freq: freq_adj, last_offset: offset_sat};

  logic unused;
  assign unused = ^{rate_busy, step_refused, step_done, Cfg.NumPorts};

`ifndef SYNTHESIS
  // A step request goes out only when the PHC can take it
  assert property (@(posedge clk) disable iff (!rst_n) step_load |-> !step_pending);

  // The step magnitude is below one second
  assert property (@(posedge clk) disable iff (!rst_n) step_load |-> step_value.ns < NsPerSec);

  // The integrator stays within the clamp it was written under
  assert property (@(posedge clk) disable iff (!rst_n)
    (phase_q == PhClampIntegral) |=> (work_q <= clamp_value) && (work_q >= -clamp_value));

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
`endif

endmodule
