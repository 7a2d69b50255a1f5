// Shared configuration, time, event, record and bus types
package elt_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned NumPorts;
    bit          HasServo;
    bit          HasOneStep;
    bit          HasRx;
    bit          HasHist;
    int unsigned TxFifoDepth;
    int unsigned RxFifoDepth;
    int unsigned TsFifoDepth;
    int unsigned FrameIdWidth;
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
  } elt_cfg_t;

  localparam elt_cfg_t DefaultCfg = '{
    NumPorts:     4,
    HasServo:     1'b1,
    HasOneStep:   1'b1,
    HasRx:        1'b1,
    HasHist:      1'b0,
    TxFifoDepth:  16,
    RxFifoDepth:  4,
    TsFifoDepth:  4,
    FrameIdWidth: 32,
    AxiAddrWidth: 64,
    AxiDataWidth: 128,
    AxiIdWidth:   4
  };

  localparam elt_cfg_t MinimalCfg = '{
    NumPorts:     4,
    HasServo:     1'b0,
    HasOneStep:   1'b0,
    HasRx:        1'b0,
    HasHist:      1'b0,
    TxFifoDepth:  16,
    RxFifoDepth:  4,
    TsFifoDepth:  4,
    FrameIdWidth: 32,
    AxiAddrWidth: 64,
    AxiDataWidth: 128,
    AxiIdWidth:   4
  };

  // Default build with every finished later feature
  localparam elt_cfg_t ExtendedCfg = '{
    NumPorts:     4,
    HasServo:     1'b1,
    HasOneStep:   1'b1,
    HasRx:        1'b1,
    HasHist:      1'b1,
    TxFifoDepth:  16,
    RxFifoDepth:  4,
    TsFifoDepth:  4,
    FrameIdWidth: 32,
    AxiAddrWidth: 64,
    AxiDataWidth: 128,
    AxiIdWidth:   4
  };

  // Build selected at compile time
`ifdef ELT_MINIMAL
  localparam elt_cfg_t BuildCfg = MinimalCfg;
`elsif ELT_EXTENDED
  localparam elt_cfg_t BuildCfg = ExtendedCfg;
`else
  localparam elt_cfg_t BuildCfg = DefaultCfg;
`endif

  // Fixed widths
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned SecWidth = 48;
  localparam int unsigned NsWidth = 30;
  localparam int unsigned FracWidth = 32;
  localparam int unsigned AddendWidth = 40;
  localparam int unsigned AddendIntWidth = 8;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned LowSecWidth = 10;
  localparam int unsigned HighSecWidth = SecWidth - LowSecWidth;
  localparam int unsigned PortFracWidth = 24;
  localparam int unsigned SubNsWidth = 4;
  localparam int unsigned LatencyWidth = 15;
  localparam int unsigned FreqWidth = 32;
  localparam int unsigned FrameIdWidth = 32;
  localparam int unsigned PayloadWidth = 32;
  localparam int unsigned DeltaWidth = 24;
  localparam int unsigned TrimWidth = 24;
  localparam int unsigned RateWidth = 32;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxisDataWidth = 64;
  localparam int unsigned AxisKeepWidth = AxisDataWidth / 8;

  localparam logic [NsWidth-1:0] NsPerSec = 30'd1_000_000_000;

  // Nominal addends: 360 MHz core (2.777... ns) and 390.625 MHz port (2.56 ns)
  localparam logic [AddendWidth-1:0] CoreAddendNominal = 40'h02_C71C71C7;
  localparam logic [PortFracWidth+AddendIntWidth-1:0] PortAddendNominal = 32'h02_8F5C29;

  // Step lead: a scheduled step applies 2 us after it is requested
  localparam logic [NsWidth-1:0] StepLeadNs = 30'd2000;

  // Port time transfer
  localparam int unsigned MarkerPeriod = 256;

  // Time types
  typedef struct packed {
    logic [SecWidth-1:0]  sec;
    logic [NsWidth-1:0]   ns;
    logic [FracWidth-1:0] frac;
  } elt_time_t;

  // Signed step: seconds in two's complement, nanoseconds 0 to 999,999,999
  typedef struct packed {
    logic [SecWidth-1:0] sec;
    logic [NsWidth-1:0]  ns;
  } elt_step_t;

  // Port-local time
  typedef struct packed {
    logic [HighSecWidth-1:0]  high_sec;
    logic [LowSecWidth-1:0]   sec;
    logic [NsWidth-1:0]       ns;
    logic [PortFracWidth-1:0] frac;
  } elt_port_time_t;

  // 40-bit capture with epoch and sub-nanosecond
  typedef struct packed {
    logic [EpochWidth-1:0]  epoch;
    logic [LowSecWidth-1:0] sec;
    logic [NsWidth-1:0]     ns;
    logic [SubNsWidth-1:0]  subns;
  } elt_capture_t;

  // Frontier check of the stamp units' assertions. A later frontier may move
  // on by one epoch, for a PHC step, or stay in its epoch and not go back.
  function automatic logic elt_frontier_follows(elt_capture_t shown, elt_capture_t next);
    logic [LowSecWidth-1:0] sec_delta;
    if (next.epoch != shown.epoch) return next.epoch == shown.epoch + 1'b1;
    sec_delta = next.sec - shown.sec;
    if (sec_delta != '0) return !sec_delta[LowSecWidth-1];
    return {next.ns, next.subns} >= {shown.ns, shown.subns};
  endfunction

  // Full stamp after extension
  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    logic [SecWidth-1:0]   sec;
    logic [NsWidth-1:0]    ns;
    logic [SubNsWidth-1:0] subns;
  } elt_stamp_t;

  // Step broadcast from the PHC to the port time units: T, and the step as a
  // positive add modulo 1,024 s
  typedef struct packed {
    logic [LowSecWidth-1:0]  apply_sec;
    logic [NsWidth-1:0]      apply_ns;
    logic [LowSecWidth-1:0]  add_sec;
    logic [NsWidth-1:0]      add_ns;
    logic [EpochWidth-1:0]   new_epoch;
    logic [HighSecWidth-1:0] new_high_sec;
  } elt_step_cmd_t;

  // Record kinds
  typedef enum logic [2:0] {
    KindTxSof  = 3'd0,
    KindCommit = 3'd1,
    KindAbort  = 3'd2,
    KindRxPtp  = 3'd3,
    KindGap    = 3'd4,
    KindExcl   = 3'd5,
    KindIncl   = 3'd6
  } elt_kind_e;

  // Exclusion and inclusion payload
  localparam int unsigned StreamRxBit = 0;
  typedef enum logic [2:0] {
    ReasonTimeout   = 3'd1,
    ReasonPortReset = 3'd2,
    ReasonAcquired  = 3'd3
  } elt_reason_e;

  // Decision from the order engine
  typedef struct packed {
    logic                    valid;
    logic                    is_abort;
    logic [FrameIdWidth-1:0] frame_id;
  } elt_decision_t;

  // TX event, produced by the TX stamp unit in the port clock
  typedef struct packed {
    logic                    valid;
    elt_kind_e               kind;
    elt_capture_t            stamp;
    logic                    locked;
    logic                    speculative;
    logic                    two_step;
    logic [FrameIdWidth-1:0] frame_id;
  } elt_tx_event_t;

  // RX PTP event payload
  typedef struct packed {
    logic [3:0]  msg_type;
    logic [3:0]  reserved;
    logic [7:0]  domain;
    logic [15:0] sequence_id;
  } elt_rx_ptp_t;

  typedef struct packed {
    logic         valid;
    elt_capture_t stamp;
    logic         locked;
    elt_rx_ptp_t  ptp;
  } elt_rx_event_t;

  // Record produced by the merger, before compaction
  typedef struct packed {
    elt_kind_e               kind;
    logic [1:0]              port;
    logic                    speculative;
    logic                    unlocked;
    elt_stamp_t              stamp;
    logic [PayloadWidth-1:0] payload;
  } elt_record_t;

  // 16-byte record, little-endian words w0..w3
  typedef struct packed {
    logic [PayloadWidth-1:0] payload;
    logic [1:0]              reserved2;
    logic [NsWidth-1:0]      ns;
    logic [31:0]             sec_low;
    logic [15:0]             sec_high;
    logic [SubNsWidth-1:0]   subns;
    logic [EpochWidth-1:0]   epoch;
    logic                    unlocked;
    logic                    speculative;
    logic [1:0]              port;
    logic                    size;
    elt_kind_e               kind;
  } elt_rec16_t;

  // 8-byte record: delta in 1/16 ns from the previous record
  typedef struct packed {
    logic [PayloadWidth-1:0] payload;
    logic [DeltaWidth-1:0]   delta;
    logic                    unlocked;
    logic                    speculative;
    logic [1:0]              port;
    logic                    size;
    elt_kind_e               kind;
  } elt_rec8_t;

  // Record to the log buffer: 8-byte records use data[63:0]
  typedef struct packed {
    logic         valid;
    logic         long_rec;
    logic [127:0] data;
  } elt_log_rec_t;

  // Two-step completion from the merger to the register block
  typedef struct packed {
    logic                    valid;
    logic [1:0]              port;
    logic [FrameIdWidth-1:0] frame_id;
    elt_stamp_t              stamp;
  } elt_ts_cpl_t;

  // Servo settings, from the register block
  localparam int unsigned GainWidth = 24;
  localparam int unsigned ClampWidth = 26;
  localparam int unsigned ServoLockThresholdWidth = 16;
  localparam int unsigned ServoLockCountWidth = 8;
  localparam int unsigned OffsetWidth = 40;
  localparam int unsigned HostOffsetWidth = 32;

  typedef struct packed {
    logic                          enable;
    logic                          host_source;
    logic [GainWidth-1:0]          kp;
    logic [GainWidth-1:0]          ki;
    logic [NsWidth-1:0]            step_threshold;
    logic [ClampWidth-1:0]         clamp;
    logic [ServoLockThresholdWidth-1:0] lock_threshold;
    logic [ServoLockCountWidth-1:0]     lock_count;
  } elt_servo_cfg_t;

  typedef enum logic [1:0] {
    ServoFreeRun  = 2'd0,
    ServoAcquire  = 2'd1,
    ServoLocked   = 2'd2,
    ServoHoldover = 2'd3
  } elt_servo_state_e;

  typedef struct packed {
    elt_servo_state_e     state;
    logic [FreqWidth-1:0] freq;
    logic [31:0]          last_offset;
  } elt_servo_status_t;

  // Reference input and periodic output settings
  localparam int unsigned RefWindowWidth = 24;
  localparam int unsigned DiscardLimitWidth = 4;

  typedef struct packed {
    logic                         ref_enable;
    logic                         out_enable;
    logic [NsWidth-1:0]           period;
    logic [RefWindowWidth-1:0]    window;
    logic [RefWindowWidth-1:0]    min_width;
    logic [DiscardLimitWidth-1:0] discard_limit;
    logic [NsWidth-1:0]           out_start;
    logic [NsWidth-1:0]           out_period;
    logic [NsWidth-1:0]           out_width;
  } elt_ref_cfg_t;

  // Reference offset sample: PHC minus reference, signed, 2^-8 ns
  typedef struct packed {
    logic                   valid;
    logic [OffsetWidth-1:0] offset;
  } elt_ref_sample_t;

  typedef struct packed {
    logic [31:0] offset_ns;
    logic        glitch;
    logic        missing;
    logic        lost;
  } elt_ref_status_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0]   paddr;
    logic [2:0]                pprot;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } elt_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } elt_apb_rsp_t;

  // AXI4 write channels
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
  } elt_axi_aw_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } elt_axi_w_t;

  typedef struct packed {
    elt_axi_aw_t aw;
    logic        aw_valid;
    elt_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
  } elt_axi_req_t;

  typedef struct packed {
    logic                  aw_ready;
    logic                  w_ready;
    logic [AxiIdWidth-1:0] b_id;
    logic [1:0]            b_resp;
    logic                  b_valid;
  } elt_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Trigger of an order: the SOF stamp of the received frame that caused it,
  // with the two low bits of its seconds
  localparam int unsigned TriggerSecWidth = 2;

  typedef struct packed {
    logic                       valid;
    logic                       locked;
    logic [EpochWidth-1:0]      epoch;
    logic [TriggerSecWidth-1:0] sec;
    logic [NsWidth-1:0]         ns;
    logic [SubNsWidth-1:0]      subns;
  } elt_trigger_t;

  // TX tuser on the first beat of a frame. The trigger is read only in builds
  // with latency histograms.
  typedef struct packed {
    elt_trigger_t            trigger;
    logic                    two_step;
    logic                    speculative;
    logic [FrameIdWidth-1:0] frame_id;
  } elt_tx_user_t;

  // AXI4-Stream TX beat (request), tready is the response
  typedef struct packed {
    logic                     tvalid;
    logic [AxisDataWidth-1:0] tdata;
    logic [AxisKeepWidth-1:0] tkeep;
    logic                     tlast;
    elt_tx_user_t             tuser;
  } elt_axis_tx_t;

  // RX beat from the MAC, no tready
  typedef struct packed {
    logic                     tvalid;
    logic [AxisDataWidth-1:0] tdata;
    logic [AxisKeepWidth-1:0] tkeep;
    logic                     tlast;
    logic                     tuser;
  } elt_axis_rx_t;

  // RX sideband. The stamp is presented with valid on the last beat and, in
  // builds with latency histograms, with sof_valid on every beat from the
  // frame's second on.
  typedef struct packed {
    logic                  sof_valid;
    logic                  valid;
    logic                  locked;
    logic [EpochWidth-1:0] epoch;
    logic [SecWidth-1:0]   sec;
    logic [NsWidth-1:0]    ns;
    logic [SubNsWidth-1:0] subns;
  } elt_rx_stamp_t;

  typedef struct packed {
    logic                     tvalid;
    logic [AxisDataWidth-1:0] tdata;
    logic [AxisKeepWidth-1:0] tkeep;
    logic                     tlast;
    logic                     tuser;
    elt_rx_stamp_t            stamp;
  } elt_axis_rx_client_t;

  // Per-port quasi-static settings, crossed by a handshake register
  typedef struct packed {
    logic                    enable;
    logic [LatencyWidth-1:0] egress;
    logic [LatencyWidth-1:0] ingress;
  } elt_port_cfg_t;

  // Port time link. Both structs carry core-clock signals, because the
  // crossings sit inside the port half. Words down carry a trim or one slice
  // of a step.
  localparam int unsigned PtTagWidth = 3;
  localparam int unsigned PtTrimWidth = 17;
  localparam int unsigned PtNsFracWidth = NsWidth + PortFracWidth;
  localparam int unsigned PtErrorWidth = 32;

  // Clock-alive detector. The port half flips its alive bit every
  // PtAliveDivide MAC cycles, and the core half judges the port on the gap
  // since the last flip and on the flips counted in each window.
  localparam int unsigned PtAliveDivide = 4;
  localparam int unsigned PtAliveWindow = 64;
  localparam int unsigned PtBoundWidth = 8;
  localparam int unsigned PtBoundFloor = 16;

  // Step as sent down: its time T and the stepped time at T (T plus delta,
  // modulo 1,024 s), whose high seconds come with it. T is always within a
  // few microseconds of the port's time when the step is armed, so two bits
  // of its seconds place it.
  localparam int unsigned PtApplySecWidth = 2;

  typedef struct packed {
    logic [HighSecWidth-1:0]    new_high_sec;
    logic [EpochWidth-1:0]      new_epoch;
    logic [LowSecWidth-1:0]     result_sec;
    logic [NsWidth-1:0]         result_ns;
    logic [PtApplySecWidth-1:0] apply_sec;
    logic [NsWidth-1:0]         apply_ns;
  } elt_pt_step_t;

  localparam int unsigned PtStepBits = $bits(elt_pt_step_t);
  localparam int unsigned PtStepWords = (PtStepBits + TrimWidth - 1) / TrimWidth;

  typedef enum logic [PtTagWidth-1:0] {
    PtTagTrim0 = 3'd0,
    PtTagTrim1 = 3'd1,
    PtTagStep0 = 3'd2,
    PtTagStep1 = 3'd3,
    PtTagStep2 = 3'd4,
    PtTagStep3 = 3'd5,
    PtTagStep4 = 3'd6,
    PtTagStep5 = 3'd7
  } elt_pt_tag_e;

  typedef struct packed {
    elt_pt_tag_e          tag;
    logic [TrimWidth-1:0] payload;
  } elt_pt_word_t;

  // Echo sent with every marker, valid for the port time at that marker
  typedef struct packed {
    logic first;
    logic trim_seq;
    logic step_seq;
  } elt_pt_echo_t;

  typedef struct packed {
    logic         restart;
    logic         load;
    elt_pt_word_t word;
  } elt_pt_down_t;

  typedef struct packed {
    logic         marker;
    elt_pt_echo_t echo;
    logic         down_busy;
    logic         in_reset;
    logic         alive;
  } elt_pt_up_t;

endpackage
