// APB4 register block: map, time shadows, commands, W1C status and irq
//
// The slave has no wait states. The address is decoded and the read data
// selected in the setup phase into a register that drives prdata in the
// access phase, so the wide read multiplexer gets a whole cycle. Read side
// effects (the time shadow latch and the two-step read arming and pop) happen
// in that same setup cycle, and writes take effect at the end of the access
// phase. The completion words are the exception: their row of the completion
// register file is read at the end of the setup phase and goes to prdata in
// the access phase.
module elt_regs
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type apb_req_t = elt_apb_req_t,
  parameter type apb_rsp_t = elt_apb_rsp_t
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input  apb_req_t apb_req,
  output apb_rsp_t apb_rsp,
  output logic     irq,

  // PHC
  input  elt_time_t                   phc_time,
  input  logic      [ EpochWidth-1:0] phc_epoch,
  input  logic      [AddendWidth-1:0] phc_addend,
  input  logic                        phc_step_pending,
  input  logic                        phc_step_refused,
  input  logic                        phc_step_done,
  input  logic                        phc_slew_active,
  input  logic                        phc_rate_busy,
  output logic      [AddendWidth-1:0] addend_base,
  output logic      [  FreqWidth-1:0] freq_adj,
  output logic                        freq_load,
  output elt_step_t                   step_value,
  output logic                        step_load,
  output logic      [   SecWidth-1:0] set_sec,
  output logic      [    NsWidth-1:0] set_ns,
  output logic                        set_load,
  output logic      [           31:0] slew_offset,
  output logic      [            9:0] slew_rate,
  output logic                        slew_load,

  // Ports
  output elt_port_cfg_t [Cfg.NumPorts-1:0]       port_cfg,
  output logic          [Cfg.NumPorts-1:0]       port_cfg_load,
  output logic          [            31:0]       timeout_bound,
  input  logic          [Cfg.NumPorts-1:0]       port_acquired,
  input  logic          [Cfg.NumPorts-1:0]       port_locked,
  input  logic          [Cfg.NumPorts-1:0]       port_timeout,
  input  logic          [Cfg.NumPorts-1:0]       port_included,
  input  logic          [Cfg.NumPorts-1:0][31:0] port_phase_error,

  // Merger
  input logic        [              31:0] lost_count,
  input logic                             gap_written,
  input logic        [2*Cfg.NumPorts-1:0] stream_included,
  input elt_ts_cpl_t                      ts_cpl,

  // DMA
  output logic                    dma_enable,
  output logic                    dma_restart,
  output logic [AxiAddrWidth-1:0] ring_base,
  output logic [             4:0] ring_log2,
  output logic [            31:0] ring_read_ptr,
  output logic [AxiAddrWidth-1:0] writeback_addr,
  output logic [            15:0] mod_count,
  output logic [            31:0] mod_timer,
  input  logic                    dma_running,
  input  logic                    dma_halted,
  input  logic [             1:0] dma_error_resp,
  input  logic [AxiAddrWidth-1:0] dma_fail_addr,
  input  logic [            31:0] ring_write_ptr,
  input  logic                    dma_irq,
  input  logic                    dma_error,

  // Servo
  output elt_servo_cfg_t                          servo_cfg,
  output logic              [HostOffsetWidth-1:0] servo_host_offset,
  output logic                                    servo_host_offset_load,
  input  elt_servo_status_t                       servo_status,
  input  logic                                    servo_state_change,

  // Reference I/O
  output elt_ref_cfg_t    ref_cfg,
  input  elt_ref_status_t ref_status,

  // Latency histogram window, decoded in the histogram unit
  input  logic [ApbDataWidth-1:0] hist_read_value,
  input  logic                    hist_read_hit
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned StatusWidth = 13;
  localparam int unsigned TsLevelWidth = 5;
  localparam int unsigned PortWordWidth = 4;
  localparam int unsigned LoadSpacing = 8;

  // Block identifier and build word
  localparam logic [DataWidth-1:0] IdValue = 32'h454C_5401;
  localparam logic [DataWidth-1:0] BuildValue = {
    20'b0, Cfg.HasHist, Cfg.HasRx, Cfg.HasOneStep, Cfg.HasServo, 4'b0, 4'(Cfg.NumPorts)
  };

  // Register addresses
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrBuild = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrIntEn = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrTimeNs = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrTimeSecLo = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrTimeSecHi = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrTimeFrac = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] AddrSetNs = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrSetSecLo = 12'h054;
  localparam logic [ApbAddrWidth-1:0] AddrSetSecHi = 12'h058;
  localparam logic [ApbAddrWidth-1:0] AddrStepNs = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrStepSecLo = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrStepSecHi = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrAddendFrac = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrAddendInt = 12'h074;
  localparam logic [ApbAddrWidth-1:0] AddrFreqAdj = 12'h078;
  localparam logic [ApbAddrWidth-1:0] AddrAddendCurFrac = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] AddrAddendCurInt = 12'h080;
  localparam logic [ApbAddrWidth-1:0] AddrSlewOffset = 12'h084;
  localparam logic [ApbAddrWidth-1:0] AddrSlewRate = 12'h088;
  localparam logic [ApbAddrWidth-1:0] AddrPhcStatus = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] AddrTimeoutBound = 12'h200;
  localparam logic [ApbAddrWidth-1:0] AddrLostCount = 12'h204;
  localparam logic [ApbAddrWidth-1:0] AddrStreamIncl = 12'h208;
  localparam logic [ApbAddrWidth-1:0] AddrDmaCtrl = 12'h300;
  localparam logic [ApbAddrWidth-1:0] AddrDmaStatus = 12'h304;
  localparam logic [ApbAddrWidth-1:0] AddrRingBaseLo = 12'h308;
  localparam logic [ApbAddrWidth-1:0] AddrRingBaseHi = 12'h30C;
  localparam logic [ApbAddrWidth-1:0] AddrRingLog2 = 12'h310;
  localparam logic [ApbAddrWidth-1:0] AddrRingRdPtr = 12'h314;
  localparam logic [ApbAddrWidth-1:0] AddrRingWrPtr = 12'h318;
  localparam logic [ApbAddrWidth-1:0] AddrWbAddrLo = 12'h31C;
  localparam logic [ApbAddrWidth-1:0] AddrWbAddrHi = 12'h320;
  localparam logic [ApbAddrWidth-1:0] AddrModCount = 12'h324;
  localparam logic [ApbAddrWidth-1:0] AddrModTimer = 12'h328;
  localparam logic [ApbAddrWidth-1:0] AddrFailAddrLo = 12'h32C;
  localparam logic [ApbAddrWidth-1:0] AddrFailAddrHi = 12'h330;
  localparam logic [ApbAddrWidth-1:0] AddrServoCtrl = 12'h400;
  localparam logic [ApbAddrWidth-1:0] AddrServoKp = 12'h404;
  localparam logic [ApbAddrWidth-1:0] AddrServoKi = 12'h408;
  localparam logic [ApbAddrWidth-1:0] AddrServoStepTh = 12'h40C;
  localparam logic [ApbAddrWidth-1:0] AddrServoClamp = 12'h410;
  localparam logic [ApbAddrWidth-1:0] AddrServoOffset = 12'h414;
  localparam logic [ApbAddrWidth-1:0] AddrServoState = 12'h418;
  localparam logic [ApbAddrWidth-1:0] AddrServoFreq = 12'h41C;
  localparam logic [ApbAddrWidth-1:0] AddrServoLockTh = 12'h420;
  localparam logic [ApbAddrWidth-1:0] AddrServoLockCount = 12'h424;
  localparam logic [ApbAddrWidth-1:0] AddrServoLastOffset = 12'h428;
  localparam logic [ApbAddrWidth-1:0] AddrRefCtrl = 12'h500;
  localparam logic [ApbAddrWidth-1:0] AddrRefPeriod = 12'h504;
  localparam logic [ApbAddrWidth-1:0] AddrRefWindow = 12'h508;
  localparam logic [ApbAddrWidth-1:0] AddrRefMinWidth = 12'h50C;
  localparam logic [ApbAddrWidth-1:0] AddrRefOffset = 12'h510;
  localparam logic [ApbAddrWidth-1:0] AddrRefDiscardLimit = 12'h514;
  localparam logic [ApbAddrWidth-1:0] AddrOutStartNs = 12'h520;
  localparam logic [ApbAddrWidth-1:0] AddrOutPeriod = 12'h524;
  localparam logic [ApbAddrWidth-1:0] AddrOutWidth = 12'h528;

  // Port blocks at 0x100 + 0x40 x p
  localparam logic [3:0] PortBlock = 4'h1;

  // Histogram window at 0x600 to 0x63F
  localparam logic [5:0] HistWindow = 6'h18;
  localparam logic [PortWordWidth-1:0] PortCtrlWord = 4'd0;
  localparam logic [PortWordWidth-1:0] EgressLatWord = 4'd1;
  localparam logic [PortWordWidth-1:0] IngressLatWord = 4'd2;
  localparam logic [PortWordWidth-1:0] PortStatusWord = 4'd3;
  localparam logic [PortWordWidth-1:0] PhaseErrWord = 4'd4;
  localparam logic [PortWordWidth-1:0] TsStatusWord = 4'd5;
  localparam logic [PortWordWidth-1:0] TsFrameIdWord = 4'd6;
  localparam logic [PortWordWidth-1:0] TsNsWord = 4'd7;
  localparam logic [PortWordWidth-1:0] TsSecLoWord = 4'd8;
  localparam logic [PortWordWidth-1:0] TsSecHiWord = 4'd9;

  // Reset values and limits
  localparam logic [FracWidth-1:0] AddendFracReset = CoreAddendNominal[FracWidth-1:0];
  localparam logic [9:0] SlewRateReset = 10'd100;
  localparam logic [9:0] SlewRateMin = 10'd1;
  localparam logic [9:0] SlewRateMax = 10'd500;
  localparam int unsigned ServoClampMaxPpm = 900;
  localparam logic [ClampWidth-1:0] ServoClampMax = ClampWidth'(ServoClampMaxPpm << 16);
  localparam logic signed [FreqWidth-1:0] FreqAdjMax = ServoClampMaxPpm << 16;
  localparam logic [AddendWidth-1:0] AddendBaseSpan = AddendWidth'(119_304);
  localparam logic [AddendWidth-1:0] AddendBaseMin = CoreAddendNominal - AddendBaseSpan;
  localparam logic [AddendWidth-1:0] AddendBaseMax = CoreAddendNominal + AddendBaseSpan;
  localparam logic [4:0] RingLog2Min = 5'd12;
  localparam logic [4:0] RingLog2Max = 5'd30;
  localparam logic [31:0] TimeoutBoundReset = 32'd24;
  localparam logic [NsWidth-1:0] NsMax = NsPerSec - 1'b1;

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

  // Byte merge under pstrb
  function automatic logic [DataWidth-1:0] merge_bytes(input logic [DataWidth-1:0] old_value,
                                                       input logic [DataWidth-1:0] new_value,
                                                       input logic [DataWidth-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // SET_NS saturates like STEP_NS, and SLEW_RATE and RING_LOG2 are clamped,
  // so that the PHC and the DMA never see a value outside their range.
  function automatic logic [NsWidth-1:0] saturate_ns(input logic [NsWidth-1:0] value);
    return (value > NsMax) ? NsMax : value;
  endfunction

  function automatic logic [9:0] clamp_slew_rate(input logic [9:0] rate);
    if (rate < SlewRateMin) begin
      return SlewRateMin;
    end
    if (rate > SlewRateMax) begin
      return SlewRateMax;
    end
    return rate;
  endfunction

  function automatic logic [ClampWidth-1:0] saturate_clamp(input logic [ClampWidth-1:0] clamp);
    return (clamp > ServoClampMax) ? ServoClampMax : clamp;
  endfunction

  function automatic logic [FreqWidth-1:0] saturate_freq(input logic signed [FreqWidth-1:0] word);
    if (word > FreqAdjMax) begin
      return FreqAdjMax;
    end
    if (word < -FreqAdjMax) begin
      return -FreqAdjMax;
    end
    return word;
  endfunction

  function automatic logic [AddendWidth-1:0] saturate_addend(input logic [AddendWidth-1:0] addend);
    if (addend < AddendBaseMin) begin
      return AddendBaseMin;
    end
    if (addend > AddendBaseMax) begin
      return AddendBaseMax;
    end
    return addend;
  endfunction

  function automatic logic [4:0] clamp_ring_log2(input logic [4:0] log2);
    if (log2 < RingLog2Min) begin
      return RingLog2Min;
    end
    if (log2 > RingLog2Max) begin
      return RingLog2Max;
    end
    return log2;
  endfunction

  // APB phases
  logic [ApbAddrWidth-1:0] address;
  logic [   DataWidth-1:0] wdata;
  logic [   DataWidth-1:0] byte_mask;
  logic                    aligned;
  logic                    ready_q;
  logic                    decode_cycle;
  logic                    read_decode;
  logic                    write_valid;

  assign address = apb_req.paddr;
  assign wdata   = apb_req.pwdata;
  assign aligned = (address[1:0] == 2'b00);

  for (genvar b = 0; b < StrbWidth; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_req.pstrb[b]}};
  end

  // pready is held low in reset and in the first cycle after it, so a
  // transfer left hanging by a reset is decoded again before it completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign decode_cycle = apb_req.psel & (~apb_req.penable | ~ready_q);
  assign read_decode  = decode_cycle & ~apb_req.pwrite & aligned;
  assign write_valid  = apb_req.psel & apb_req.penable & ready_q & apb_req.pwrite & aligned;

  // Register storage
  logic [StatusWidth-1:0] status_q;
  logic [StatusWidth-1:0] int_en_q;
  logic                   irq_q;
  logic [   SecWidth-1:0] time_sec_shadow_q;
  logic [ EpochWidth-1:0] time_epoch_shadow_q;
  logic [  FracWidth-1:0] time_frac_shadow_q;
  logic [    NsWidth-1:0] set_ns_q;
  logic [           31:0] set_sec_lo_q;
  logic [           15:0] set_sec_hi_q;
  logic [    NsWidth-1:0] step_ns_q;
  logic [           31:0] step_sec_lo_q;
  logic [           15:0] step_sec_hi_q;
  logic [  FracWidth-1:0] addend_frac_q;
  logic [AddendWidth-1:0] addend_base_q;
  logic [  FreqWidth-1:0] freq_adj_q;
  logic [           31:0] slew_offset_q;
  logic [            9:0] slew_rate_q;
  logic                   freq_load_q;
  logic                   step_load_q;
  logic                   set_load_q;
  logic                   slew_load_q;
  logic [           31:0] timeout_bound_q;
  logic                   dma_enable_q;
  logic                   dma_restart_q;
  logic [          31:12] ring_base_lo_q;
  logic [           31:0] ring_base_hi_q;
  logic [            4:0] ring_log2_q;
  logic [           31:3] ring_read_ptr_q;
  logic [           31:2] writeback_lo_q;
  logic [           31:0] writeback_hi_q;
  logic [           15:0] mod_count_q;
  logic [           31:0] mod_timer_q;

  // Plain RW fields
  //
  // Each byte lane of a field has its own clock gate, enabled by the address
  // match and its pstrb bit, so the flip-flops need no hold multiplexer.
  typedef struct packed {
    logic [ApbAddrWidth-1:0] addr;
    int unsigned             width;
    int unsigned             offset;
    logic [DataWidth-1:0]    reset;
  } field_t;

  localparam int unsigned FieldIntEn = 0;
  localparam int unsigned FieldSetSecLo = 1;
  localparam int unsigned FieldSetSecHi = 2;
  localparam int unsigned FieldStepSecLo = 3;
  localparam int unsigned FieldStepSecHi = 4;
  localparam int unsigned FieldAddendFrac = 5;
  localparam int unsigned FieldAddendInt = 6;
  localparam int unsigned FieldFreqAdj = 7;
  localparam int unsigned FieldSlewOffset = 8;
  localparam int unsigned FieldTimeoutBound = 9;
  localparam int unsigned FieldRingBaseLo = 10;
  localparam int unsigned FieldRingBaseHi = 11;
  localparam int unsigned FieldRingRdPtr = 12;
  localparam int unsigned FieldWbAddrLo = 13;
  localparam int unsigned FieldWbAddrHi = 14;
  localparam int unsigned FieldModCount = 15;
  localparam int unsigned FieldModTimer = 16;
  localparam int unsigned FieldRefCtrl = 17;
  localparam int unsigned FieldRefPeriod = 18;
  localparam int unsigned FieldRefWindow = 19;
  localparam int unsigned FieldRefMinWidth = 20;
  localparam int unsigned FieldOutStartNs = 21;
  localparam int unsigned FieldOutPeriod = 22;
  localparam int unsigned FieldOutWidth = 23;
  localparam int unsigned FieldRefDiscardLimit = 24;
  localparam int unsigned FieldServoCtrl = 25;
  localparam int unsigned FieldServoKp = 26;
  localparam int unsigned FieldServoKi = 27;
  localparam int unsigned FieldServoStepTh = 28;
  localparam int unsigned FieldServoClamp = 29;
  localparam int unsigned FieldServoOffset = 30;
  localparam int unsigned FieldServoLockTh = 31;
  localparam int unsigned FieldServoLockCount = 32;
  localparam int unsigned NumFields = 33;
  localparam int unsigned NumBaseFields = Cfg.HasServo ? NumFields : FieldServoCtrl;

  localparam field_t Fields[NumFields] = '{
      '{AddrIntEn, StatusWidth, 0, 0},
      '{AddrSetSecLo, 32, 0, 0},
      '{AddrSetSecHi, 16, 0, 0},
      '{AddrStepSecLo, 32, 0, 0},
      '{AddrStepSecHi, 16, 0, 0},
      '{AddrAddendFrac, FracWidth, 0, AddendFracReset},
      '{AddrAddendInt, AddendIntWidth, 0, 32'(CoreAddendNominal[AddendWidth-1:FracWidth])},
      '{AddrFreqAdj, FreqWidth, 0, 0},
      '{AddrSlewOffset, 32, 0, 0},
      '{AddrTimeoutBound, 32, 0, TimeoutBoundReset},
      '{AddrRingBaseLo, 20, 12, 0},
      '{AddrRingBaseHi, 32, 0, 0},
      '{AddrRingRdPtr, 29, 3, 0},
      '{AddrWbAddrLo, 30, 2, 0},
      '{AddrWbAddrHi, 32, 0, 0},
      '{AddrModCount, 16, 0, 0},
      '{AddrModTimer, 32, 0, 0},
      '{AddrRefCtrl, 2, 0, 0},
      '{AddrRefPeriod, NsWidth, 0, 0},
      '{AddrRefWindow, RefWindowWidth, 0, 0},
      '{AddrRefMinWidth, RefWindowWidth, 0, 0},
      '{AddrOutStartNs, NsWidth, 0, 0},
      '{AddrOutPeriod, NsWidth, 0, 0},
      '{AddrOutWidth, NsWidth, 0, 0},
      '{AddrRefDiscardLimit, DiscardLimitWidth, 0, 0},
      '{AddrServoCtrl, 2, 0, 0},
      '{AddrServoKp, GainWidth, 0, 0},
      '{AddrServoKi, GainWidth, 0, 0},
      '{AddrServoStepTh, NsWidth, 0, 0},
      '{AddrServoClamp, ClampWidth, 0, 0},
      '{AddrServoOffset, HostOffsetWidth, 0, 0},
      '{AddrServoLockTh, ServoLockThresholdWidth, 0, 0},
      '{AddrServoLockCount, ServoLockCountWidth, 0, 0}
  };

  logic [StrbWidth-1:0] write_lanes;
  logic [DataWidth-1:0] field_value [NumFields];

  assign write_lanes = write_valid ? apb_req.pstrb : '0;

  // SERVO_CLAMP saturates at 900 ppm, so that the servo's word plus a slew at
  // its ceiling stays inside the port trim. Like the clamped fields below it
  // takes the merged word, with every lane written.
  logic [StrbWidth-1:0] servo_clamp_lanes;
  logic [DataWidth-1:0] servo_clamp_data;

  assign servo_clamp_lanes = {StrbWidth{write_valid && address == AddrServoClamp}};
  assign servo_clamp_data = DataWidth'(saturate_clamp(
      ClampWidth'(merge_bytes(field_value[FieldServoClamp], wdata, byte_mask))
  ));

  // FREQ_ADJ saturates at +/-900 ppm and the addend base at 10 ppm either
  // side of nominal (119,304 LSB), for the same reason. The ports do not feed
  // the base forward, so their own loop has to carry its offset.
  logic [  StrbWidth-1:0] freq_adj_lanes;
  logic [  DataWidth-1:0] freq_adj_data;
  logic                   addend_load;
  logic [  StrbWidth-1:0] addend_int_lanes;
  logic [  DataWidth-1:0] addend_int_data;
  logic [AddendWidth-1:0] addend_bounded;

  assign freq_adj_lanes = {StrbWidth{write_valid && address == AddrFreqAdj}};
  assign freq_adj_data = saturate_freq(merge_bytes(field_value[FieldFreqAdj], wdata, byte_mask));

  assign addend_load = write_valid && address == AddrAddendInt;
  assign addend_int_lanes = {StrbWidth{addend_load}};
  assign addend_bounded = saturate_addend({
    AddendIntWidth'(merge_bytes(field_value[FieldAddendInt], wdata, byte_mask)), addend_frac_q
  });
  assign addend_int_data = DataWidth'(addend_bounded[AddendWidth-1:FracWidth]);

  for (genvar f = 0; f < NumBaseFields; f++) begin : g_field
    elt_regs_field #(
      .Width    (Fields[f].width),
      .Offset   (Fields[f].offset),
      .ResetWord(Fields[f].reset)
    ) u_field (
      .clk(clk),
      .rst_n(rst_n),
      .write(f == FieldServoClamp ? servo_clamp_lanes :
          f == FieldFreqAdj ? freq_adj_lanes :
          f == FieldAddendInt ? addend_int_lanes :
          write_lanes & {StrbWidth{address == Fields[f].addr}}),
      .data(f == FieldServoClamp ? servo_clamp_data :
          f == FieldFreqAdj ? freq_adj_data :
          f == FieldAddendInt ? addend_int_data : wdata),
      .value(field_value[f])
    );
  end

  // Servo settings read 0 without the servo
  for (genvar f = NumBaseFields; f < NumFields; f++) begin : g_absent_field
    assign field_value[f] = '0;
  end

  assign int_en_q = StatusWidth'(field_value[FieldIntEn]);
  assign set_sec_lo_q = field_value[FieldSetSecLo];
  assign set_sec_hi_q = 16'(field_value[FieldSetSecHi]);
  assign step_sec_lo_q = field_value[FieldStepSecLo];
  assign step_sec_hi_q = 16'(field_value[FieldStepSecHi]);
  assign addend_frac_q = field_value[FieldAddendFrac];
  assign addend_base_q[AddendWidth-1:FracWidth] = AddendIntWidth'(field_value[FieldAddendInt]);
  assign freq_adj_q = field_value[FieldFreqAdj];
  assign slew_offset_q = field_value[FieldSlewOffset];
  assign timeout_bound_q = field_value[FieldTimeoutBound];
  assign ring_base_lo_q = field_value[FieldRingBaseLo][31:12];
  assign ring_base_hi_q = field_value[FieldRingBaseHi];
  assign ring_read_ptr_q = field_value[FieldRingRdPtr][31:3];
  assign writeback_lo_q = field_value[FieldWbAddrLo][31:2];
  assign writeback_hi_q = field_value[FieldWbAddrHi];
  assign mod_count_q = 16'(field_value[FieldModCount]);
  assign mod_timer_q = field_value[FieldModTimer];

  // Addend base fraction
  //
  // The base takes ADDEND_FRAC only when ADDEND_INT is written, whatever the
  // strobes, so its fraction half has a gate of its own.
  //
  // Every gate in front of a reset register is also open while rst_n is low,
  // so the register resets even when rst_n never falls after power-up.
  logic addend_clk;

  elt_clock_gate u_addend_gate (
    .clk        (clk),
    .enable     (addend_load | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (addend_clk)
  );

  // The copy holds the complement, so that the PHC's rate adder, which
  // starts at these bits, sees the flip-flops' outputs with no inverter.
  logic [FracWidth-1:0] addend_base_frac_n_q;

  always_ff @(posedge addend_clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_base_frac_n_q <= ~AddendFracReset;
    end else begin
      addend_base_frac_n_q <= ~addend_bounded[FracWidth-1:0];
    end
  end

  assign addend_base_q[FracWidth-1:0] = ~addend_base_frac_n_q;

  // Saturated and clamped fields
  //
  // These act on the merged word, so they keep the old value in the merge and
  // are gated by the address match alone.
  logic set_ns_write;
  logic step_ns_write;
  logic slew_rate_write;
  logic ring_log2_write;
  logic set_ns_clk;
  logic step_ns_clk;
  logic slew_rate_clk;
  logic ring_log2_clk;

  assign set_ns_write = write_valid && address == AddrSetNs;
  assign step_ns_write = write_valid && address == AddrStepNs;
  assign slew_rate_write = write_valid && address == AddrSlewRate;
  assign ring_log2_write = write_valid && address == AddrRingLog2;

  elt_clock_gate u_set_ns_gate (
    .clk        (clk),
    .enable     (set_ns_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (set_ns_clk)
  );

  elt_clock_gate u_step_ns_gate (
    .clk        (clk),
    .enable     (step_ns_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (step_ns_clk)
  );

  elt_clock_gate u_slew_rate_gate (
    .clk        (clk),
    .enable     (slew_rate_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (slew_rate_clk)
  );

  elt_clock_gate u_ring_log2_gate (
    .clk        (clk),
    .enable     (ring_log2_write | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (ring_log2_clk)
  );

  // The nanosecond words hold the complement, like the plain fields
  logic [NsWidth-1:0] set_ns_n_q;
  logic [NsWidth-1:0] step_ns_n_q;

  always_ff @(posedge set_ns_clk or negedge rst_n) begin
    if (!rst_n) begin
      set_ns_n_q <= '1;
    end else begin
      set_ns_n_q <= ~saturate_ns(NsWidth'(merge_bytes(32'(set_ns_q), wdata, byte_mask)));
    end
  end

  always_ff @(posedge step_ns_clk or negedge rst_n) begin
    if (!rst_n) begin
      step_ns_n_q <= '1;
    end else begin
      step_ns_n_q <= ~saturate_ns(NsWidth'(merge_bytes(32'(step_ns_q), wdata, byte_mask)));
    end
  end

  assign set_ns_q  = ~set_ns_n_q;
  assign step_ns_q = ~step_ns_n_q;

  always_ff @(posedge slew_rate_clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_rate_q <= SlewRateReset;
    end else begin
      slew_rate_q <= clamp_slew_rate(10'(merge_bytes(32'(slew_rate_q), wdata, byte_mask)));
    end
  end

  always_ff @(posedge ring_log2_clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_log2_q <= RingLog2Min;
    end else begin
      ring_log2_q <= clamp_ring_log2(5'(merge_bytes(32'(ring_log2_q), wdata, byte_mask)));
    end
  end

  // Command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_load_q <= 1'b0;
      step_load_q <= 1'b0;
      set_load_q <= 1'b0;
      slew_load_q <= 1'b0;
      dma_restart_q <= 1'b0;
    end else begin
      freq_load_q <= write_valid && (address == AddrFreqAdj || address == AddrAddendInt);
      step_load_q <= write_valid && address == AddrStepSecHi;
      set_load_q <= write_valid && address == AddrSetSecHi;
      slew_load_q <= write_valid && address == AddrSlewOffset;
      dma_restart_q <= write_valid && address == AddrDmaCtrl && apb_req.pstrb[0] && wdata[1];
    end
  end

  // DMA enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_enable_q <= 1'b0;
    end else if (write_valid && address == AddrDmaCtrl && apb_req.pstrb[0]) begin
      dma_enable_q <= wdata[0];
    end
  end

  // Settings to the servo and the reference unit
  logic servo_host_offset_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_host_offset_load_q <= 1'b0;
    end else begin
      servo_host_offset_load_q <= Cfg.HasServo && write_valid && address == AddrServoOffset;
    end
  end

  assign servo_cfg = '{
          enable: field_value[FieldServoCtrl][0],
          host_source: field_value[FieldServoCtrl][1],
          kp: GainWidth'(field_value[FieldServoKp]),
          ki: GainWidth'(field_value[FieldServoKi]),
          step_threshold: NsWidth'(field_value[FieldServoStepTh]),
          clamp: ClampWidth'(field_value[FieldServoClamp]),
          lock_threshold: ServoLockThresholdWidth'(field_value[FieldServoLockTh]),
          lock_count: ServoLockCountWidth'(field_value[FieldServoLockCount])
      };
  assign servo_host_offset = field_value[FieldServoOffset];
  assign servo_host_offset_load = servo_host_offset_load_q;

  assign ref_cfg = '{
          ref_enable: field_value[FieldRefCtrl][0],
          out_enable: field_value[FieldRefCtrl][1],
          period: NsWidth'(field_value[FieldRefPeriod]),
          window: RefWindowWidth'(field_value[FieldRefWindow]),
          min_width: RefWindowWidth'(field_value[FieldRefMinWidth]),
          discard_limit: DiscardLimitWidth'(field_value[FieldRefDiscardLimit]),
          out_start: NsWidth'(field_value[FieldOutStartNs]),
          out_period: NsWidth'(field_value[FieldOutPeriod]),
          out_width: NsWidth'(field_value[FieldOutWidth])
      };

  // The reference unit's discard level has no register
  logic unused_ref_lost;
  assign unused_ref_lost = ref_status.lost;

  // Port blocks
  logic                                               port_write_block;
  logic                                               port_read_block;
  logic         [              1:0]                   port_select;
  logic         [PortWordWidth-1:0]                   port_word;
  logic         [    DataWidth-1:0]                   port_read_value;
  logic         [     NumPorts-1:0][TsLevelWidth-1:0] ts_level;
  logic         [     NumPorts-1:0]                   ts_overflow;
  logic         [     NumPorts-1:0]                   ts_accepted;
  logic         [     NumPorts-1:0]                   ts_dropped;
  logic         [     NumPorts-1:0]                   locked_rise;
  logic         [     NumPorts-1:0]                   locked_fall;
  logic         [     NumPorts-1:0]                   timeout_rise;
  logic         [     NumPorts-1:0]                   ts_pop;
  logic         [ HighSecWidth-1:0]                   ts_high_sec;
  logic         [     NumPorts-1:0]                   ts_head_valid;
  logic         [     NumPorts-1:0]                   ts_overflow_clear;
  logic         [ FrameIdWidth-1:0]                   ts_head_frame_id;
  elt_capture_t                                       ts_head_capture;
  elt_capture_t                                       ts_capture;
  logic                                               ts_row_read;
  logic                                               ts_arm_read;
  logic                                               ts_last_read;
  logic                                               ts_armed_q;
  logic         [              1:0]                   ts_armed_port_q;

  assign port_write_block = write_valid & (address[11:8] == PortBlock);
  assign port_read_block = read_decode & (address[11:8] == PortBlock);
  assign port_select = address[7:6];
  assign port_word = address[5:2];

  // Completions keep the capture's own 10-bit seconds
  assign ts_capture = '{
          epoch: ts_cpl.stamp.epoch,
          sec: ts_cpl.stamp.sec[LowSecWidth-1:0],
          ns: ts_cpl.stamp.ns,
          subns: ts_cpl.stamp.subns
      };

  logic unused_cpl_high_sec;
  assign unused_cpl_high_sec = ^ts_cpl.stamp.sec[SecWidth-1:LowSecWidth];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam logic [1:0] PortIndex = 2'(p);

    assign ts_pop[p] = ts_last_read && ts_armed_q && ts_armed_port_q == PortIndex &&
        port_select == PortIndex;

    elt_regs_port #(
      .Cfg        (Cfg),
      .WordWidth  (PortWordWidth),
      .LoadSpacing(LoadSpacing)
    ) u_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (port_write_block && port_select == PortIndex),
      .word             (port_word),
      .wdata            (wdata),
      .byte_mask        (byte_mask),
      .port_cfg         (port_cfg[p]),
      .port_cfg_load    (port_cfg_load[p]),
      .locked           (port_locked[p]),
      .timeout          (port_timeout[p]),
      .locked_rise      (locked_rise[p]),
      .locked_fall      (locked_fall[p]),
      .timeout_rise     (timeout_rise[p]),
      .ts_overflow_clear(ts_overflow_clear[p])
    );
  end

  // Completion FIFOs of every port in one register file. The head row of the
  // addressed port is read in the setup phase of a TS_FRAME_ID, TS_NS or
  // TS_SEC_LO read, so it is on ts_head_* in the access phase.
  assign ts_row_read = port_read_block &&
      (port_word == TsFrameIdWord || port_word == TsNsWord || port_word == TsSecLoWord);

  elt_regs_ts_fifo #(
    .NumPorts  (NumPorts),
    .Depth     (Cfg.TsFifoDepth),
    .LevelWidth(TsLevelWidth)
  ) u_ts_fifo (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (ts_cpl.valid),
    .push_port     (ts_cpl.port),
    .push_frame_id (ts_cpl.frame_id),
    .push_capture  (ts_capture),
    .accepted      (ts_accepted),
    .dropped       (ts_dropped),
    .read          (ts_row_read),
    .read_port     (port_select),
    .pop           (ts_pop),
    .overflow_clear(ts_overflow_clear),
    .head_frame_id (ts_head_frame_id),
    .head_capture  (ts_head_capture),
    .head_valid    (ts_head_valid),
    .level         (ts_level),
    .overflow      (ts_overflow)
  );

  // Completion reads
  //
  // One read is armed at a time, by a TS_FRAME_ID read of a port whose FIFO
  // holds a capture. Any TS_FRAME_ID read moves or clears the arming, and a
  // TS_SEC_HI read of the armed port pops its head and clears it. The head
  // holds still while armed, because only that pop moves it.
  assign ts_arm_read  = port_read_block && port_word == TsFrameIdWord;
  assign ts_last_read = port_read_block && port_word == TsSecHiWord;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_armed_q <= 1'b0;
      ts_armed_port_q <= '0;
    end else if (ts_arm_read) begin
      ts_armed_q <= 32'(port_select) < NumPorts && ts_head_valid[port_select];
      ts_armed_port_q <= port_select;
    end else if (ts_last_read && port_select == ts_armed_port_q) begin
      ts_armed_q <= 1'b0;
    end
  end

  // Completion seconds rebuild
  //
  // The seconds of the current epoch and of the one before are kept apart by
  // epoch parity, each register following the PHC while its parity is the
  // current one. In the access phase of the arming read the head's low 10
  // bits are compared with the reference of its own epoch, and the result is
  // kept with the reference's upper bits. The next cycle adds the resulting
  // -1, 0 or +1, so the head takes the seconds nearest those of its epoch at
  // the arming read, the way the merger extends a capture.
  logic [    SecWidth-1:0] epoch_sec          [2];
  logic [    SecWidth-1:0] head_ref_sec;
  logic [ LowSecWidth-1:0] head_low;
  logic [ LowSecWidth-1:0] head_distance;
  logic                    head_borrow;
  logic                    head_parity;
  logic                    rebuild_earlier_q;
  logic                    rebuild_later_q;
  logic [HighSecWidth-1:0] rebuild_ref_high_q;
  logic [  EpochWidth-1:0] rebuild_epoch_q;
  logic [  SubNsWidth-1:0] rebuild_subns_q;
  logic                    ts_arm_access_q;

  // The registers hold data only, so they have no reset. A parity becomes
  // the previous epoch's only after it has followed the PHC through a whole
  // epoch. Both hold the complement, like the time shadow, so that the three
  // share one set of inverters on the PHC seconds.
  for (genvar parity = 0; parity < 2; parity++) begin : g_epoch_sec
    logic                epoch_sec_clk;
    logic [SecWidth-1:0] epoch_sec_n_q;

    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (phc_epoch[0] == 1'(parity)),
      .test_enable(1'b0),
      .gated_clk  (epoch_sec_clk)
    );

    always_ff @(posedge epoch_sec_clk) begin
      epoch_sec_n_q <= ~phc_time.sec;
    end

    assign epoch_sec[parity] = ~epoch_sec_n_q;
  end

  // Arming read: where the capture lies against the reference. In the
  // access phase the register of the current parity holds the PHC seconds of
  // the setup phase, and the other one is unchanged since then, so the
  // reference is the one the setup phase saw.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_arm_access_q <= 1'b0;
    end else begin
      ts_arm_access_q <= ts_arm_read;
    end
  end

  assign head_parity = ts_head_capture.epoch[0];
  assign head_low = ts_head_capture.sec;
  assign head_ref_sec = epoch_sec[head_parity];
  assign {head_borrow, head_distance} = {1'b0, head_low} - {1'b0, head_ref_sec[LowSecWidth-1:0]};

  // The -1 or +1 is added in the cycle after the arming read's access phase,
  // into the same register, because a 38-bit ripple behind the register file
  // does not close. The next transfer's access phase is at that cycle's end
  // at the earliest, so every later word sees the result. Even alone the add
  // is too long as one ripple, so the compare also keeps, for each byte,
  // whether every bit below it is one or zero, and each byte then takes its
  // own carry or borrow. The epoch and sub-nanoseconds are kept too, so that
  // the TS_SEC_HI read that pops the head reads no row.
  localparam int unsigned RebuildBytes = (HighSecWidth + 7) / 8;

  logic                    rebuild_adjust_q;
  logic                    rebuild_clk;
  logic [RebuildBytes-1:0] rebuild_ones_below_q;
  logic [RebuildBytes-1:0] rebuild_zeros_below_q;
  logic [RebuildBytes-1:0] head_ones_below;
  logic [RebuildBytes-1:0] head_zeros_below;
  logic [HighSecWidth-1:0] head_ref_high;
  logic [HighSecWidth-1:0] rebuild_adjusted;

  assign head_ref_high = head_ref_sec[SecWidth-1:LowSecWidth];

  always_comb begin
    for (int b = 0; b < RebuildBytes; b++) begin
      head_ones_below[b]  = 1'b1;
      head_zeros_below[b] = 1'b1;
      for (int i = 0; i < 8 * b; i++) begin
        head_ones_below[b]  = head_ones_below[b] & head_ref_high[i];
        head_zeros_below[b] = head_zeros_below[b] & ~head_ref_high[i];
      end
    end
  end

  for (genvar b = 0; b < RebuildBytes; b++) begin : g_rebuild_byte
    localparam int unsigned Low = 8 * b;
    localparam int unsigned Width = (HighSecWidth - Low < 8) ? HighSecWidth - Low : 8;

    always_comb begin
      if (rebuild_later_q && rebuild_ones_below_q[b]) begin
        rebuild_adjusted[Low+:Width] = rebuild_ref_high_q[Low+:Width] + Width'(1);
      end else if (rebuild_earlier_q && rebuild_zeros_below_q[b]) begin
        rebuild_adjusted[Low+:Width] = rebuild_ref_high_q[Low+:Width] - Width'(1);
      end else begin
        rebuild_adjusted[Low+:Width] = rebuild_ref_high_q[Low+:Width];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_adjust_q <= 1'b0;
    end else begin
      rebuild_adjust_q <= ts_arm_access_q;
    end
  end

  elt_clock_gate u_rebuild_gate (
    .clk        (clk),
    .enable     (ts_arm_access_q || rebuild_adjust_q),
    .test_enable(1'b0),
    .gated_clk  (rebuild_clk)
  );

  always_ff @(posedge rebuild_clk) begin
    if (rebuild_adjust_q) begin
      rebuild_ref_high_q <= rebuild_adjusted;
    end else begin
      rebuild_earlier_q     <= head_distance[LowSecWidth-1] & ~head_borrow;
      rebuild_later_q       <= ~head_distance[LowSecWidth-1] & head_borrow;
      rebuild_ref_high_q    <= head_ref_high;
      rebuild_ones_below_q  <= head_ones_below;
      rebuild_zeros_below_q <= head_zeros_below;
      rebuild_epoch_q       <= ts_head_capture.epoch;
      rebuild_subns_q       <= ts_head_capture.subns;
    end
  end

  // Later words: the upper bits
  assign ts_high_sec = rebuild_ref_high_q;

  // Port read multiplexer
  //
  // The addressed port's sources are selected first and the word after, so
  // there is one word multiplexer for all ports. A port the build leaves out
  // reads zero.
  typedef struct packed {
    elt_port_cfg_t           cfg;
    logic [5:0]              status;
    logic [31:0]             phase_error;
    logic [TsLevelWidth-1:0] ts_level;
    logic                    ts_overflow;
  } port_view_t;

  port_view_t [MaxPorts-1:0] port_view;
  port_view_t                view;
  logic                      view_armed;

  for (genvar p = 0; p < MaxPorts; p++) begin : g_port_view
    if (p < NumPorts) begin : g_present
      assign port_view[p] = '{
              cfg: port_cfg[p],
              status: {
                stream_included[2*p+:2],
                port_included[p],
                port_timeout[p],
                port_locked[p],
                port_acquired[p]
              },
              phase_error: port_phase_error[p],
              ts_level: ts_level[p],
              ts_overflow: ts_overflow[p]
          };
    end else begin : g_absent
      assign port_view[p] = '0;
    end
  end

  assign view = port_view[port_select];
  assign view_armed = ts_armed_q && ts_armed_port_q == port_select;

  always_comb begin
    port_read_value = '0;
    case (port_word)
      PortCtrlWord: port_read_value = 32'(view.cfg.enable);
      EgressLatWord: port_read_value = 32'(view.cfg.egress);
      IngressLatWord: port_read_value = 32'(view.cfg.ingress);
      PortStatusWord: port_read_value = 32'(view.status);
      PhaseErrWord: port_read_value = view.phase_error;
      TsStatusWord: port_read_value = {23'b0, view.ts_overflow, 3'b0, view.ts_level};
      default: ;
    endcase
  end

  // Completion words
  //
  // TS_FRAME_ID, TS_NS and TS_SEC_LO come from the register file, which
  // returns the head row in the access phase. They bypass the response
  // register and are ORed into prdata, which that register leaves at zero
  // for them. Whether a word shows the entry is decided in the setup phase
  // and kept in a flag for the access phase, so the undefined row of a read
  // that met a push is never shown.
  logic                 ts_frame_word_q;
  logic                 ts_ns_word_q;
  logic                 ts_sec_lo_word_q;
  logic                 ts_sec_hi_word_q;
  logic [ SecWidth-1:0] ts_sec;
  logic [DataWidth-1:0] ts_read_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_frame_word_q  <= 1'b0;
      ts_ns_word_q     <= 1'b0;
      ts_sec_lo_word_q <= 1'b0;
      ts_sec_hi_word_q <= 1'b0;
    end else begin
      ts_frame_word_q <= ts_arm_read && 32'(port_select) < NumPorts && ts_head_valid[port_select];
      ts_ns_word_q <= port_read_block && port_word == TsNsWord && view_armed;
      ts_sec_lo_word_q <= port_read_block && port_word == TsSecLoWord && view_armed;
      ts_sec_hi_word_q <= ts_last_read && view_armed;
    end
  end

  assign ts_sec = {ts_high_sec, ts_head_capture.sec};

  always_comb begin
    ts_read_value = '0;
    if (ts_frame_word_q) begin
      ts_read_value = ts_head_frame_id;
    end
    if (ts_ns_word_q) begin
      ts_read_value = 32'(ts_head_capture.ns);
    end
    if (ts_sec_lo_word_q) begin
      ts_read_value = ts_sec[31:0];
    end
    if (ts_sec_hi_word_q) begin
      ts_read_value = {1'b1, 7'b0, rebuild_subns_q, rebuild_epoch_q, ts_sec[SecWidth-1:32]};
    end
  end

  // STATUS and irq
  logic [StatusWidth-1:0] status_set;
  logic [StatusWidth-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[StStepRefused] = phc_step_refused;
    status_set[StStepDone] = phc_step_done;
    status_set[StGap] = gap_written;
    status_set[StDmaIrq] = dma_irq;
    status_set[StDmaError] = dma_error;
    status_set[StTsOverflow] = |ts_dropped;
    status_set[StTsReady] = |ts_accepted;
    status_set[StPortTimeout] = |timeout_rise;
    status_set[StPortLocked] = |locked_rise;
    status_set[StPortUnlocked] = |locked_fall;
    status_set[StRefGlitch] = ref_status.glitch;
    status_set[StRefMissing] = ref_status.missing;
    status_set[StServoState] = Cfg.HasServo && servo_state_change;
  end

  assign status_clear = (write_valid && address == AddrStatus) ?
      StatusWidth'(wdata & byte_mask) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
      irq_q <= |(status_q & int_en_q);
    end
  end

  // Time read shadow
  logic time_latch;
  logic time_clk;

  assign time_latch = read_decode && address == AddrTimeNs;

  elt_clock_gate u_time_gate (
    .clk        (clk),
    .enable     (time_latch),
    .test_enable(1'b0),
    .gated_clk  (time_clk)
  );

  // The shadow is undefined until the first TIME_NS read, so it has no reset.
  // It holds the complement, so that the read multiplexer takes the
  // flip-flops' inverted outputs.
  logic [  SecWidth-1:0] time_sec_shadow_n_q;
  logic [EpochWidth-1:0] time_epoch_shadow_n_q;
  logic [ FracWidth-1:0] time_frac_shadow_n_q;

  always_ff @(posedge time_clk) begin
    time_sec_shadow_n_q   <= ~phc_time.sec;
    time_epoch_shadow_n_q <= ~phc_epoch;
    time_frac_shadow_n_q  <= ~phc_time.frac;
  end

  assign time_sec_shadow_q   = ~time_sec_shadow_n_q;
  assign time_epoch_shadow_q = ~time_epoch_shadow_n_q;
  assign time_frac_shadow_q  = ~time_frac_shadow_n_q;

  // Read multiplexer
  logic [DataWidth-1:0] read_value;
  logic                 read_hit;

  always_comb begin
    read_value = '0;
    read_hit   = 1'b1;
    if (address[11:8] == PortBlock) begin
      read_value = port_read_value;
      read_hit   = (port_word <= TsSecHiWord);
    end else if (Cfg.HasHist && address[11:6] == HistWindow) begin
      read_value = hist_read_value;
      read_hit   = hist_read_hit;
    end else begin
      case (address)
        AddrId: read_value = IdValue;
        AddrBuild: read_value = BuildValue;
        AddrStatus: read_value = 32'(status_q);
        AddrIntEn: read_value = 32'(int_en_q);
        AddrTimeNs: read_value = 32'(phc_time.ns);
        AddrTimeSecLo: read_value = time_sec_shadow_q[31:0];
        AddrTimeSecHi: read_value = {12'b0, time_epoch_shadow_q, time_sec_shadow_q[47:32]};
        AddrTimeFrac: read_value = time_frac_shadow_q;
        AddrSetNs: read_value = 32'(set_ns_q);
        AddrSetSecLo: read_value = set_sec_lo_q;
        AddrSetSecHi: read_value = 32'(set_sec_hi_q);
        AddrStepNs: read_value = 32'(step_ns_q);
        AddrStepSecLo: read_value = step_sec_lo_q;
        AddrStepSecHi: read_value = 32'(step_sec_hi_q);
        AddrAddendFrac: read_value = addend_frac_q;
        AddrAddendInt: read_value = 32'(addend_base_q[AddendWidth-1:FracWidth]);
        AddrFreqAdj: read_value = freq_adj_q;
        AddrAddendCurFrac: read_value = phc_addend[FracWidth-1:0];
        AddrAddendCurInt: read_value = 32'(phc_addend[AddendWidth-1:FracWidth]);
        AddrSlewOffset: read_value = slew_offset_q;
        AddrSlewRate: read_value = 32'(slew_rate_q);
        AddrPhcStatus: begin
          read_value = {25'b0, phc_rate_busy, phc_slew_active, phc_step_pending, phc_epoch};
        end
        AddrTimeoutBound: read_value = timeout_bound_q;
        AddrLostCount: read_value = lost_count;
        AddrStreamIncl: read_value = 32'(stream_included);
        AddrDmaCtrl: read_value = 32'(dma_enable_q);
        AddrDmaStatus: read_value = {28'b0, dma_error_resp, dma_halted, dma_running};
        AddrRingBaseLo: read_value = {ring_base_lo_q, 12'b0};
        AddrRingBaseHi: read_value = ring_base_hi_q;
        AddrRingLog2: read_value = 32'(ring_log2_q);
        AddrRingRdPtr: read_value = {ring_read_ptr_q, 3'b0};
        AddrRingWrPtr: read_value = ring_write_ptr;
        AddrWbAddrLo: read_value = {writeback_lo_q, 2'b0};
        AddrWbAddrHi: read_value = writeback_hi_q;
        AddrModCount: read_value = 32'(mod_count_q);
        AddrModTimer: read_value = mod_timer_q;
        AddrFailAddrLo: read_value = dma_fail_addr[31:0];
        AddrFailAddrHi: read_value = dma_fail_addr[63:32];
        AddrServoCtrl: read_value = field_value[FieldServoCtrl];
        AddrServoKp: read_value = field_value[FieldServoKp];
        AddrServoKi: read_value = field_value[FieldServoKi];
        AddrServoStepTh: read_value = field_value[FieldServoStepTh];
        AddrServoClamp: read_value = field_value[FieldServoClamp];
        AddrServoOffset: read_value = field_value[FieldServoOffset];
        AddrServoState: read_value = Cfg.HasServo ? 32'(servo_status.state) : '0;
        AddrServoFreq: read_value = Cfg.HasServo ? servo_status.freq : '0;
        AddrServoLockTh: read_value = field_value[FieldServoLockTh];
        AddrServoLockCount: read_value = field_value[FieldServoLockCount];
        AddrServoLastOffset: read_value = Cfg.HasServo ? servo_status.last_offset : '0;
        AddrRefCtrl: read_value = field_value[FieldRefCtrl];
        AddrRefPeriod: read_value = field_value[FieldRefPeriod];
        AddrRefWindow: read_value = field_value[FieldRefWindow];
        AddrRefMinWidth: read_value = field_value[FieldRefMinWidth];
        AddrRefOffset: read_value = ref_status.offset_ns;
        AddrRefDiscardLimit: read_value = field_value[FieldRefDiscardLimit];
        AddrOutStartNs: read_value = field_value[FieldOutStartNs];
        AddrOutPeriod: read_value = field_value[FieldOutPeriod];
        AddrOutWidth: read_value = field_value[FieldOutWidth];
        default: read_hit = 1'b0;
      endcase
    end
    if (!aligned) begin
      read_hit = 1'b0;
    end
    if (!read_hit || apb_req.pwrite) begin
      read_value = '0;
    end
  end

  // Response register
  logic [DataWidth-1:0] read_data_n_q;
  logic                 error_q;
  logic                 response_clk;

  elt_clock_gate u_response_gate (
    .clk        (clk),
    .enable     (decode_cycle | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (response_clk)
  );

  always_ff @(posedge response_clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else begin
      error_q <= ~read_hit;
    end
  end

  // prdata counts only in an access phase, which always follows a decode. The
  // register holds the complement, so prdata comes from the flip-flops'
  // inverted outputs and the inversion folds into the read multiplexer.
  always_ff @(posedge response_clk) begin
    read_data_n_q <= ~read_value;
  end

  assign apb_rsp.pready = ready_q;
  assign apb_rsp.prdata = ~read_data_n_q | ts_read_value;
  assign apb_rsp.pslverr = error_q;
  assign irq = irq_q;

  // Outputs
  assign addend_base = addend_base_q;
  assign freq_adj = freq_adj_q;
  assign freq_load = freq_load_q;
  assign step_value = '{sec: {step_sec_hi_q, step_sec_lo_q}, ns: step_ns_q};
  assign step_load = step_load_q;
  assign set_sec = {set_sec_hi_q, set_sec_lo_q};
  assign set_ns = set_ns_q;
  assign set_load = set_load_q;
  assign slew_offset = slew_offset_q;
  assign slew_rate = slew_rate_q;
  assign slew_load = slew_load_q;
  assign timeout_bound = timeout_bound_q;
  assign dma_enable = dma_enable_q;
  assign dma_restart = dma_restart_q;
  assign ring_base = {ring_base_hi_q, ring_base_lo_q, 12'b0};
  assign ring_log2 = ring_log2_q;
  assign ring_read_ptr = {ring_read_ptr_q, 3'b0};
  assign writeback_addr = {writeback_hi_q, writeback_lo_q, 2'b0};
  assign mod_count = mod_count_q;
  assign mod_timer = mod_timer_q;

`ifndef SYNTHESIS
  // Map sanity
  initial begin
    assert (Cfg.NumPorts >= 1 && Cfg.NumPorts <= MaxPorts)
    else $error("elt_regs: NumPorts %0d outside 1 to %0d", Cfg.NumPorts, MaxPorts);
  end

  // APB request known in a transfer (pprot is otherwise ignored)
  property p_request_known;
    @(posedge clk) disable iff (!rst_n) apb_req.psel |-> !$isunknown(
        {apb_req.paddr, apb_req.pwrite, apb_req.penable, apb_req.pprot}
    );
  endproperty
  assert property (p_request_known);

  // APB response
  property p_error_means_zero;
    @(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_req.pwrite && apb_rsp.pslverr
      |-> apb_rsp.prdata == '0;
  endproperty
  assert property (p_error_means_zero);

  property p_error_write_no_change;
    @(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable && apb_rsp.pready && apb_rsp.pslverr
      |=> $stable(
        int_en_q
    ) && $stable(
        freq_adj_q
    ) && !freq_load && !step_load && !set_load;
  endproperty
  assert property (p_error_write_no_change);

  // Command pulses last one cycle
  property p_single_pulse(logic pulse);
    @(posedge clk) disable iff (!rst_n) pulse |=> !pulse;
  endproperty
  assert property (p_single_pulse(freq_load));
  assert property (p_single_pulse(step_load));
  assert property (p_single_pulse(set_load));
  assert property (p_single_pulse(slew_load));
  assert property (p_single_pulse(dma_restart));

  // irq follows STATUS and INT_EN one cycle later
  property p_irq_registered;
    @(posedge clk) disable iff (!rst_n) ##1 irq == $past(
        |(status_q & int_en_q)
    );
  endproperty
  assert property (p_irq_registered);

  // A hardware set wins over a W1C clear
  property p_set_wins;
    @(posedge clk) disable iff (!rst_n) |status_set |=> (status_q & $past(
        status_set
    )) == $past(
        status_set
    );
  endproperty
  assert property (p_set_wins);

  // Saturated and clamped fields stay in range
  property p_fields_in_range;
    @(posedge clk) disable iff (!rst_n)
      step_ns_q <= NsMax && set_ns_q <= NsMax &&
      slew_rate_q >= SlewRateMin && slew_rate_q <= SlewRateMax &&
      servo_cfg.clamp <= ServoClampMax &&
      ring_log2_q >= RingLog2Min && ring_log2_q <= RingLog2Max;
  endproperty
  assert property (p_fields_in_range);

  // Rate words stay inside the port trim
  property p_rate_words_bounded;
    @(posedge clk) disable iff (!rst_n)
      $signed(freq_adj_q) <= FreqAdjMax && $signed(freq_adj_q) >= -FreqAdjMax &&
      addend_base_q >= AddendBaseMin && addend_base_q <= AddendBaseMax;
  endproperty
  assert property (p_rate_words_bounded);

  // An armed completion read has a head, and only an armed read pops
  property p_armed_has_head;
    @(posedge clk) disable iff (!rst_n) ts_armed_q |-> ts_head_valid[ts_armed_port_q];
  endproperty
  assert property (p_armed_has_head);

  property p_pop_armed;
    @(posedge clk) disable iff (!rst_n) |ts_pop |-> ts_armed_q && $onehot(
        ts_pop
    );
  endproperty
  assert property (p_pop_armed);
`endif

endmodule
