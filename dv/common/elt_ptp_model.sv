// One-step PTP and RX stamping parts of the reference model, included in elt_tb_pkg

  // ---------------------------------------------------------------------------
  // PTP frames
  // ---------------------------------------------------------------------------

  localparam bit [15:0] EtherTypePtp = 16'h88F7;
  localparam bit [15:0] EtherTypeIpv4 = 16'h0800;
  localparam bit [15:0] EtherTypeVlan = 16'h8100;
  localparam int PtpEventPort = 319;
  localparam int PtpGeneralPort = 320;
  localparam int PtpSync = 0;

  // PTP header offsets from the start of the message
  localparam int PtpMsgTypeAt = 0;
  localparam int PtpVersionAt = 1;
  localparam int PtpDomainAt = 4;
  localparam int PtpFlagsAt = 6;
  localparam int PtpCorrectionAt = 8;
  localparam int PtpSequenceAt = 30;
  localparam int PtpOriginAt = 34;
  localparam int UdpChecksumAt = 40;

  typedef enum int {
    EncapNone,
    EncapEthernet,
    EncapUdp
  } tb_encap_e;

  typedef struct {
    tb_encap_e encap;
    bit        vlan;
    bit        ip_options;
    int        udp_port;
    int        transport;
    int        msg_type;
    int        version;
    int        minor_version;
    bit        two_step;
    bit        capture;
    int        domain;
    int        sequence_id;
    longint    correction;
    longint    origin_sec;
    longint    origin_ns;
    int        min_bytes;
    int        truncate_to;
  } tb_ptp_recipe_t;

  // What the rules of the specification make of a frame
  typedef struct {
    bit recognized;
    bit udp;
    int offset;
    int msg_type;
    int version;
    bit two_step;
    int domain;
    int sequence_id;
    bit one_step;
    bit clear_checksum;
    bit rx_event;
  } tb_ptp_info_t;

  function automatic longint unsigned bytes_be(input bit [7:0] bytes[$], int at, int count);
    longint unsigned value = 0;
    for (int i = 0; i < count; i++) value = (value << 8) | bytes[at+i];
    return value;
  endfunction

  function automatic void put_be(ref bit [7:0] bytes[$], input int at, input int count,
                                 input longint unsigned value);
    for (int i = 0; i < count; i++) bytes[at+i] = 8'(value >> (8 * (count - 1 - i)));
  endfunction

  function automatic bit [15:0] ones_sum(input bit [7:0] bytes[$], input int at, input int count,
                                         input bit [31:0] start);
    bit [31:0] sum = start;
    for (int i = 0; i < count; i += 2) begin
      sum += {bytes[at+i], (i + 1 < count) ? bytes[at+i+1] : 8'h00};
      sum = sum[15:0] + sum[31:16];
    end
    sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  // Untagged Ethernet II, or IPv4 with a 20-byte header and UDP to port 319,
  // carrying versionPTP 2
  function automatic void ptp_parse(input bit [7:0] bytes[$], output tb_ptp_info_t info);
    info = '{default: 0};
    if (bytes.size() < 14) return;
    if (bytes_be(bytes, 12, 2) == EtherTypePtp) begin
      info.offset = 14;
    end else if (bytes_be(
            bytes, 12, 2
        ) == EtherTypeIpv4 && bytes.size() >= 42 && bytes[14] == 8'h45 && bytes[23] == 8'd17 &&
            bytes_be(
            bytes, 36, 2
        ) == PtpEventPort) begin
      info.offset = 42;
      info.udp = 1;
    end else begin
      return;
    end

    // A frame that ends early is judged on the bytes it has
    if (bytes.size() <= info.offset + PtpVersionAt) return;
    info.msg_type = bytes[info.offset+PtpMsgTypeAt][3:0];
    info.version  = bytes[info.offset+PtpVersionAt][3:0];
    if (bytes.size() > info.offset + PtpDomainAt) info.domain = bytes[info.offset+PtpDomainAt];
    if (bytes.size() > info.offset + PtpFlagsAt) info.two_step = bytes[info.offset+PtpFlagsAt][1];
    if (bytes.size() >= info.offset + PtpSequenceAt + 2)
      info.sequence_id = int'(bytes_be(bytes, info.offset + PtpSequenceAt, 2));
    info.recognized = (info.version == 2);
    info.one_step = info.recognized && info.msg_type == PtpSync && !info.two_step;
    info.clear_checksum = info.recognized && info.udp && info.msg_type == PtpSync;
    info.rx_event = info.recognized && info.msg_type <= 3 &&
        bytes.size() >= info.offset + PtpSequenceAt + 2;
  endfunction

  function automatic int ptp_length(int msg_type);
    case (msg_type)
      2, 3, 9: return 54;
      11: return 64;
      default: return 44;
    endcase
  endfunction

  function automatic void ptp_build(tb_ptp_recipe_t r, int port, output bit [7:0] bytes[$]);
    int length;
    int at;
    int ip_at;
    int ip_header;
    int udp_at;
    bytes.delete();

    // MAC header
    if (r.encap == EncapUdp)
      for (int i = 0; i < 6; i++) bytes.push_back(8'({24'h01005E, 24'h000181} >> (40 - 8 * i)));
    else for (int i = 0; i < 6; i++) bytes.push_back(8'(48'h011B19000000 >> (40 - 8 * i)));
    for (int i = 0; i < 6; i++) bytes.push_back(8'({40'h02_4C54_0000, 8'(port)} >> (40 - 8 * i)));
    if (r.vlan) begin
      bytes.push_back(EtherTypeVlan[15:8]);
      bytes.push_back(EtherTypeVlan[7:0]);
      bytes.push_back(8'h20);
      bytes.push_back(8'($urandom));
    end
    if (r.encap == EncapNone) begin
      bytes.push_back(8'h08);
      bytes.push_back(8'h00);
      while (bytes.size() < r.min_bytes) bytes.push_back(8'($urandom));
      ip_at = bytes.size() - (r.min_bytes - 14 - (r.vlan ? 4 : 0));
      bytes[ip_at] = 8'h45;
      bytes[ip_at+9] = 8'd6;
      return;
    end
    length = ptp_length(r.msg_type);
    if (r.encap == EncapEthernet) begin
      bytes.push_back(EtherTypePtp[15:8]);
      bytes.push_back(EtherTypePtp[7:0]);
      at = bytes.size();
    end else begin
      bytes.push_back(EtherTypeIpv4[15:8]);
      bytes.push_back(EtherTypeIpv4[7:0]);
      ip_at = bytes.size();
      ip_header = r.ip_options ? 24 : 20;
      udp_at = ip_at + ip_header;
      at = udp_at + 8;
    end
    repeat (at + length - bytes.size()) bytes.push_back(8'($urandom));

    // PTP header and body
    bytes[at+PtpMsgTypeAt] = 8'((r.transport << 4) | r.msg_type);
    bytes[at+PtpVersionAt] = 8'((r.minor_version << 4) | r.version);
    put_be(bytes, at + 2, 2, length);
    bytes[at+PtpDomainAt] = 8'(r.domain);
    bytes[at+5] = 8'h00;
    bytes[at+PtpFlagsAt] = {5'b0, bytes[at+PtpFlagsAt][2], r.two_step, 1'b0};
    bytes[at+PtpFlagsAt+1] = 8'h00;
    put_be(bytes, at + PtpCorrectionAt, 8, r.correction);
    put_be(bytes, at + 16, 4, 0);
    put_be(bytes, at + PtpSequenceAt, 2, r.sequence_id);
    bytes[at+32] = 8'((r.msg_type < 4) ? r.msg_type : 5);
    bytes[at+33] = 8'hFD;
    put_be(bytes, at + PtpOriginAt, 6, r.origin_sec);
    put_be(bytes, at + PtpOriginAt + 6, 4, r.origin_ns);

    // IPv4 and UDP headers with valid checksums
    if (r.encap == EncapUdp) begin
      bytes[ip_at]   = 8'(8'h40 | (ip_header / 4));
      bytes[ip_at+1] = 8'h00;
      put_be(bytes, ip_at + 2, 2, ip_header + 8 + length);
      put_be(bytes, ip_at + 4, 4, 32'h4000_0000 | (32'($urandom) & 32'hFFFF_0000));
      bytes[ip_at+8] = 8'd1;
      bytes[ip_at+9] = 8'd17;
      put_be(bytes, ip_at + 10, 2, 0);
      put_be(bytes, ip_at + 12, 4, 32'hC0A8_0A00 | port);
      put_be(bytes, ip_at + 16, 4, 32'hE000_0181);
      if (r.ip_options) put_be(bytes, ip_at + 20, 4, 32'h0101_0100);
      put_be(bytes, ip_at + 10, 2, 16'(~ones_sum(bytes, ip_at, ip_header, 0)));
      put_be(bytes, udp_at, 2, PtpEventPort);
      put_be(bytes, udp_at + 2, 2, r.udp_port);
      put_be(bytes, udp_at + 4, 2, 8 + length);
      put_be(bytes, udp_at + 6, 2, 0);
      begin
        bit [31:0] pseudo;
        bit [15:0] sum;
        pseudo = 32'(bytes_be(bytes, ip_at + 12, 2)) + 32'(bytes_be(bytes, ip_at + 14, 2)) +
            32'(bytes_be(bytes, ip_at + 16, 2)) + 32'(bytes_be(bytes, ip_at + 18, 2)) + 32'd17 +
            32'(8 + length);
        sum = ~ones_sum(bytes, udp_at, 8 + length, pseudo);
        put_be(bytes, udp_at + 6, 2, (sum == 0) ? 16'hFFFF : sum);
      end
    end
    while (bytes.size() < r.min_bytes) bytes.push_back(8'h00);
    if (r.truncate_to > 0) while (bytes.size() > r.truncate_to) void'(bytes.pop_back());
  endfunction

  // Stimulus mixes
  typedef enum int {
    TxMixAll,
    TxMixSyncs
  } tb_tx_mix_e;

  int ptp_tx_pct = 0;
  tb_tx_mix_e ptp_tx_mix = TxMixAll;
  int tx_bubble_pct = 0;
  bit [15:0] tx_stall_beats[MaxPorts] = '{default: 0};
  bit rx_ptp_mode[MaxPorts] = '{default: 0};
  int rx_ptp_every[MaxPorts] = '{default: 0};
  int rx_other_pct = 0;
  int rx_short_pct = 0;
  bit rx_udp = 1;
  bit rx_ifg_mode[MaxPorts] = '{default: 0};
  int rx_first_edge[MaxPorts] = '{default: 0};
  bit rx_mac_free[MaxPorts] = '{default: 0};
  // Sidebands flagged locked are checked even while the bench has the port unlocked
  bit rx_lock_checked[MaxPorts] = '{default: 0};

  // RX event messages cut to this many bytes, and 0 or 1 idle cycles between
  // RX frames, for a port whose knob is set
  int rx_event_bytes[MaxPorts] = '{default: 0};
  bit rx_tight_gaps[MaxPorts] = '{default: 0};

  // Sync encapsulation on TX: -1 either, 0 Ethernet II, 1 UDP
  int sync_encap = -1;

  // One-step Syncs sent with a nonzero correctionField, which the engine
  // must replace. Some values carry out of every byte if added to. tshark
  // decodes the field through a double, so every value stays within 2^52.
  bit sync_correction_garbage = 0;

  function automatic longint garbage_correction();
    int choice;
    choice = pick_in(0, 5);
    case (choice)
      0: return 64'hFFFF_FFFF_FFFF_FFFF;
      1: return 64'h0000_0000_0000_FFFF;
      2: return 64'h000F_FFFF_FFFF_F000;
      3: return 64'hFFFF_FFFF_FFFF_F000;
      4: return 64'h0000_0000_0001_0000;
      default: return {16'h0, 16'($urandom), $urandom};
    endcase
  endfunction

  // A TX frame cut by a port reset is written to the pcap as far as it went
  bit record_cut_frames = 0;

  // The RX stream takes beats again at this rising edge after a port reset
  localparam int RxOpenEdge = 3;

  // The core reset reaches the port clocks through a synchronizer of
  // unstated depth
  real CoreResetSettleNs = 50.0;

  // A one-step Sync whose SOF came before the core reset fell must leave
  // rewritten, not merely whole or unchanged
  bit strict_core_reset = 0;

  // A port-only step lands this long after the marker that measured it
  localparam real PortStepLeadNs = 2000.0;

  // Whether a port's local time has been set since its last reset
  typedef enum int {
    TimeUnset,
    TimeUnknown,
    TimeSet
  } tb_time_state_e;

  function automatic int pick_in(int low, int high);
    return (high > low) ? low + int'($urandom % (high - low + 1)) : low;
  endfunction

  function automatic tb_ptp_recipe_t base_recipe(tb_encap_e encap, int msg_type, int sequence_id);
    tb_ptp_recipe_t r;
    r.encap = encap;
    r.vlan = 0;
    r.ip_options = 0;
    r.udp_port = (msg_type < 8) ? PtpEventPort : PtpGeneralPort;
    r.transport = 0;
    r.msg_type = msg_type;
    r.version = 2;
    r.minor_version = 0;
    r.two_step = 0;
    r.capture = 0;
    r.domain = pick_in(0, 127);
    r.sequence_id = sequence_id & 16'hFFFF;
    r.correction = 0;
    r.origin_sec = 0;
    r.origin_ns = 0;
    r.min_bytes = 60;
    r.truncate_to = 0;
    return r;
  endfunction

  // TX: Syncs of both kinds and both encapsulations, and frames that must pass
  function automatic tb_ptp_recipe_t ptp_tx_recipe(int sequence_id);
    tb_ptp_recipe_t r;
    int choice;
    tb_encap_e encap;
    encap = pick_in(0, 1) ? EncapUdp : EncapEthernet;
    if (sync_encap == 0) encap = EncapEthernet;
    if (sync_encap == 1) encap = EncapUdp;
    r = base_recipe(encap, PtpSync, sequence_id);
    // The client leaves garbage in originTimestamp, so a partial rewrite shows
    r.origin_sec = {$urandom, $urandom} & 48'hFFFF_FFFF_FFFF;
    r.origin_ns = $urandom;
    choice = (ptp_tx_mix == TxMixSyncs) ? 0 : pick_in(0, 99);
    if (choice < 50) begin
      r.transport = pick_in(0, 1);
      r.minor_version = pick_in(0, 1);
      r.capture = (ptp_tx_mix == TxMixAll) && pick_in(0, 4) == 0;
      if (sync_correction_garbage) r.correction = garbage_correction();
    end else if (choice < 62) begin
      r.two_step   = 1;
      r.origin_sec = 0;
      r.origin_ns  = 0;
      r.correction = pick_in(0, 65535);
    end else if (choice < 72) begin
      r.msg_type   = pick_in(0, 1) ? 1 : (pick_in(0, 1) ? 8 : 11);
      r.udp_port   = (r.msg_type < 8) ? PtpEventPort : PtpGeneralPort;
      r.correction = pick_in(0, 65535);
    end else if (choice < 78) begin
      r.version = pick_in(0, 1) ? 1 : 3;
    end else if (choice < 86) begin
      r.vlan = 1;
    end else if (choice < 92) begin
      r.encap = EncapUdp;
      r.ip_options = 1;
    end else if (choice < 96) begin
      // A Sync that ends inside its own header or timestamp
      r.truncate_to = (r.encap == EncapUdp) ? pick_in(44, 85) : pick_in(16, 57);
    end else begin
      r.encap = EncapUdp;
      r.udp_port = PtpGeneralPort;
    end
    return r;
  endfunction

  // RX: event messages, or frames that look like PTP but carry no event
  function automatic tb_ptp_recipe_t ptp_rx_recipe(bit event_message, int sequence_id);
    tb_ptp_recipe_t r;
    r = base_recipe((rx_udp && pick_in(0, 1)) ? EncapUdp : EncapEthernet, pick_in(0, 3),
                    sequence_id);
    r.two_step = (r.msg_type == PtpSync) && pick_in(0, 1);
    r.correction = pick_in(0, 65535);
    if (event_message) return r;
    // An event message that ends before its sequenceId
    if (rx_short_pct > 0 && pick_in(0, 99) < rx_short_pct) begin
      r.truncate_to = (r.encap == EncapUdp) ? pick_in(44, 73) : pick_in(16, 45);
      return r;
    end
    case (pick_in(
        0, 4
    ))
      0: r.msg_type = pick_in(8, 11);
      1: r.version = 1;
      2: r.vlan = 1;
      3: begin
        r.encap = EncapUdp;
        r.ip_options = 1;
      end
      default: begin
        r.encap = EncapUdp;
        r.udp_port = PtpGeneralPort;
      end
    endcase
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------

  // A SOF on the MAC side, with its true line time
  typedef struct {
    int unsigned frame_id;
    realtime     t;
    bit          time_valid;
    tb_time_t    line_time;
    int          epoch;
    bit          locked;
    bit          logged_expected;
    bit          enabled;
    bit          uncertain;
    bit          time_unset;
    bit          core_reset;
    bit          before_core_reset;
  } tb_ptp_sof_t;

  // A transmitted frame as written to the pcap, with what the model expects
  typedef struct {
    int           port;
    tb_ptp_sof_t  sof;
    tb_ptp_info_t info;
    longint       sent_origin_sec;
    longint       sent_origin_ns;
    longint       sent_correction;
    longint       sent_checksum;
    longint       seen_origin_sec;
    longint       seen_origin_ns;
    longint       seen_correction;
    longint       seen_checksum;
    bit           ptp_v2;
    int           msg_type;
    bit           truncated;
    bit           changed;
    bit           sync_frame;
    int           field_at;
    bit [7:0]     seen_fields[$];
  } tb_ptp_tx_t;

  // An RX frame at the MAC side
  typedef struct {
    int           port;
    realtime      t;
    bit           time_valid;
    tb_time_t     line_time;
    int           epoch;
    bit           near_step;
    tb_ptp_info_t info;
    bit           enabled;
    bit           event_expected;
    bit           event_uncertain;
    bit           uncertain;
    bit           sideband_expected;
    bit           sideband_uncertain;
    bit           matched;
    bit           stamp_seen;
    int           stamp_epoch;
    tb_time_t     stamp;
  } tb_rx_frame_t;

  class elt_ptp_model;
    bit                 has_one_step;
    bit                 has_rx;

    // TX frames, compared once whole
    bit           [7:0] client_bytes              [MaxPorts] [$];
    bit           [7:0] mac_bytes                 [MaxPorts] [$];
    longint             frame_id_of               [MaxPorts];
    tb_ptp_sof_t        sof_queue                 [MaxPorts] [$];
    tb_ptp_tx_t         tx_frames                 [       $];
    tb_time_t           sof_log_time[longint];
    int                 sof_log_epoch[longint];
    bit                 sof_log_unlocked[longint];
    tb_time_t           capture_time[longint];

    // RX frames and their events
    tb_rx_frame_t       rx_frames                 [       $];
    int                 rx_in_flight              [MaxPorts] [$];
    int                 rx_event_of[longint];
    bit                 rx_checks;
    bit                 in_core_reset;
    realtime            core_reset_at;
    realtime            time_reset_at             [MaxPorts];
    int                 uncertain_frames;
    int                 time_unset_frames;

    // Figures
    int                 tx_frames_compared;
    int                 tx_bytes_patched;
    int                 one_step_checked;
    int                 one_step_logged;
    int                 one_step_captured;
    int                 one_step_unlogged;
    real                worst_one_step_ns;
    int                 checksums_cleared;
    int                 passed_unchanged;
    int                 decoded_rows;
    int                 truncated_frames;
    int                 unstamped_frames;
    int                 rx_unstamped_frames;
    int                 field_bytes_checked;
    int                 rollover_syncs;
    int                 wrap_syncs;
    int                 rx_frames_sent;
    int                 rx_stamps_checked;
    real                worst_rx_stamp_ns;
    int                 rx_events_expected;
    int                 rx_records;
    int                 rx_records_exact;
    int                 rx_unlocked_records;
    int                 in_flight_unchanged;
    int                 in_flight_rewritten;
    int                 core_reset_unchanged;
    int                 core_reset_rewritten;
    int                 cut_frames;

    function new(bit minimal);
      has_one_step = !minimal;
      has_rx = !minimal;
    endfunction

    // Called with the log model's own clear. Frames in flight through a core
    // reset keep their state, and RX events not logged by then are dropped
    // from the model as the log model drops its TX events.
    function void clear();
      foreach (rx_frames[i]) rx_frames[i].event_expected = 0;
      rx_event_of.delete();
    endfunction

    function longint frame_key(int port, int unsigned frame_id);
      return (longint'(port) << 32) | longint'(frame_id);
    endfunction

    function real ingress_ns(int port);
      return real'(regs.mirror_of(port_reg(port, PortIngress)) & 32'h7FFF) / 256.0;
    endfunction

    // Port reset: frames cut in the middle are forgotten, RX events of frames
    // in flight may or may not have been written
    function void flush_port(int port);
      time_reset_at[port] = $realtime;
      if (record_cut_frames && mac_bytes[port].size() > 0 &&
          mac_bytes[port].size() == client_bytes[port].size()) begin
        cut_frames++;
        tx_frame_end(port, frame_id_of[port]);
      end
      client_bytes[port].delete();
      mac_bytes[port].delete();
      sof_queue[port].delete();
      for (int i = 0; i < rx_in_flight[port].size(); i++) begin
        rx_frames[rx_in_flight[port][i]].uncertain = 1;
        rx_frames[rx_in_flight[port][i]].event_uncertain = 1;
      end
      rx_in_flight[port].delete();
    endfunction

    // A core reset holds the stamping logic of every port in reset and clears
    // the port enables. Frames in flight when it falls, and frames that start
    // while it crosses into the port clocks, may be rewritten or not.
    function void core_reset_begin(realtime t);
      in_core_reset = 1;
      core_reset_at = t;
      for (int p = 0; p < MaxPorts; p++) begin
        foreach (sof_queue[p][i]) begin
          sof_queue[p][i].before_core_reset = !sof_queue[p][i].uncertain;
          sof_queue[p][i].uncertain = 1;
          sof_queue[p][i].core_reset = 1;
        end
        for (int i = 0; i < rx_in_flight[p].size(); i++) begin
          rx_frames[rx_in_flight[p][i]].uncertain = 1;
          rx_frames[rx_in_flight[p][i]].event_uncertain = 1;
        end
      end
    endfunction

    function void core_reset_end();
      in_core_reset = 0;
      for (int p = 0; p < MaxPorts; p++) time_reset_at[p] = $realtime;
    endfunction

    // Local time restarts from zero at a reset and is set by the first step
    // that lands after it, or at the first lock. The step is planned from a
    // marker taken after the reset, so the time is surely unset for the
    // step's lead, and surely set once the bench has seen the port locked.
    function tb_time_state_e time_state(int port, realtime t);
      if (port_locked[port]) return TimeSet;
      if (t - time_reset_at[port] < PortStepLeadNs) return TimeUnset;
      return TimeUnknown;
    endfunction

    // -------------------------------------------------------------------------
    // TX
    // -------------------------------------------------------------------------

    function void tx_sof(int port, int unsigned frame_id, bit two_step_user, realtime t);
      tb_ptp_sof_t sof;
      tb_time_t    ideal;
      sof.frame_id = frame_id;
      sof.t = t;
      sof.time_valid = phc.ideal_at(t, ideal);
      sof.line_time = tb_add_nf(ideal, longint'(sb.egress_ns(port) * NfPerNsReal));
      sof.epoch = phc.epoch;
      sof.locked = port_locked[port];
      sof.enabled = sb.port_enabled(port) && !in_core_reset;
      sof.uncertain = (in_core_reset && t - core_reset_at < CoreResetSettleNs) ||
          t - sb.enabled_at[port] < EnableSettleNs;
      sof.time_unset = time_state(port, t) == TimeUnset;
      if (sof.enabled && time_state(port, t) == TimeUnknown) sof.uncertain = 1;
      sof.core_reset = in_core_reset && t - core_reset_at < CoreResetSettleNs;
      sof.before_core_reset = 0;
      sof.logged_expected = !two_step_user && sb.capture_on[port] && sof.enabled;
      sof_queue[port].push_back(sof);
    endfunction

    // One beat on each side: framing at once, bytes when the frame is whole
    function void tx_pair(int port, tb_beat_t client, tb_beat_t mac, int index);
      check(client.keep == mac.keep && client.last == mac.last && client.user == mac.user,
            $sformatf(
            "TX port %0d beat %0d: sent keep %02h last %0b user %09h, seen %02h %0b %09h",
            port,
            index,
            client.keep,
            client.last,
            client.user,
            mac.keep,
            mac.last,
            mac.user
            ));
      if (client_bytes[port].size() == 0) frame_id_of[port] = longint'(client.user[31:0]);
      for (int b = 0; b < AxisKeepWidth; b++) begin
        if (client.keep[b]) client_bytes[port].push_back(client.data[b*8+:8]);
        if (mac.keep[b]) mac_bytes[port].push_back(mac.data[b*8+:8]);
      end
      if (client.last || mac.last) tx_frame_end(port, frame_id_of[port]);
    endfunction

    function void tx_frame_end(int port, longint frame_id);
      tb_ptp_tx_t       entry;
      bit               patched    [$];
      int               mismatches;
      bit         [7:0] sent       [$];
      bit         [7:0] seen       [$];
      sent = client_bytes[port];
      seen = mac_bytes[port];
      client_bytes[port].delete();
      mac_bytes[port].delete();
      tx_frames_compared++;
      entry.port = port;
      if (sof_queue[port].size() > 0) begin
        entry.sof = sof_queue[port].pop_front();
      end else begin
        check(0, $sformatf("TX port %0d: frame end with no SOF at the MAC", port));
        entry.sof = '{
            frame_id: 32'(frame_id),
            t: 0,
            time_valid: 0,
            epoch: 0,
            locked: 0,
            logged_expected: 0,
            enabled: 0,
            time_unset: 0,
            uncertain: 0,
            core_reset: 0,
            before_core_reset: 0,
            line_time: tb_make(0, 0, 0)
        };
      end
      check(entry.sof.frame_id == 32'(frame_id), $sformatf(
            "TX port %0d: MAC SOF of frame %08h, client frame %08h",
            port,
            entry.sof.frame_id,
            frame_id
            ));
      ptp_parse(sent, entry.info);
      entry.sync_frame = entry.info.one_step;
      // Only frames whose SOF was stamped from set local time are rewritten
      if (entry.sof.enabled && entry.sof.time_unset && !entry.sof.uncertain) time_unset_frames++;
      if (!has_one_step || ((!entry.sof.enabled || entry.sof.time_unset) && !entry.sof.uncertain)) begin
        entry.info.one_step = 0;
        entry.info.clear_checksum = 0;
      end

      // Bytes the engine may write
      foreach (sent[i]) patched.push_back(0);
      if (entry.info.one_step) begin
        for (int i = 0; i < 8; i++) begin
          if (entry.info.offset + PtpCorrectionAt + i < patched.size())
            patched[entry.info.offset+PtpCorrectionAt+i] = 1;
        end
        for (int i = 0; i < 10; i++) begin
          if (entry.info.offset + PtpOriginAt + i < patched.size())
            patched[entry.info.offset+PtpOriginAt+i] = 1;
        end
      end
      if (entry.info.clear_checksum) begin
        patched[UdpChecksumAt]   = 1;
        patched[UdpChecksumAt+1] = 1;
      end

      // Everything else passes unchanged
      mismatches = 0;
      entry.changed = 0;
      check(seen.size() == sent.size(), $sformatf(
            "TX port %0d frame %08h: %0d bytes sent, %0d seen",
            port,
            frame_id,
            sent.size(),
            seen.size()
            ));
      foreach (sent[i]) begin
        if (i >= seen.size()) break;
        if (patched[i]) begin
          if (seen[i] != sent[i]) tx_bytes_patched++;
          if (seen[i] != sent[i]) entry.changed = 1;
        end else if (seen[i] != sent[i]) begin
          if (mismatches < 4)
            check(0, $sformatf(
                  "TX port %0d frame %08h byte %0d: sent %02h, seen %02h",
                  port,
                  frame_id,
                  i,
                  sent[i],
                  seen[i]
                  ));
          mismatches++;
        end
      end
      if (mismatches == 0) check(1, "");
      if (mismatches == 0 && !entry.sof.enabled && !entry.sof.uncertain) unstamped_frames++;
      if (entry.sof.uncertain) uncertain_frames++;
      if (!entry.info.one_step && !entry.info.clear_checksum && mismatches == 0) passed_unchanged++;

      // Rewritten bytes as seen: correctionField, then originTimestamp
      entry.field_at = entry.info.offset;
      entry.seen_fields.delete();
      if (entry.info.one_step) begin
        for (int i = 0; i < 8; i++) begin
          if (entry.info.offset + PtpCorrectionAt + i < seen.size())
            entry.seen_fields.push_back(seen[entry.info.offset+PtpCorrectionAt+i]);
        end
        for (int i = 0; i < 10; i++) begin
          if (entry.info.offset + PtpOriginAt + i < seen.size())
            entry.seen_fields.push_back(seen[entry.info.offset+PtpOriginAt+i]);
        end
      end

      // Fields as sent and as seen, for the decode
      entry.ptp_v2 = 0;
      entry.truncated = ptp_offset_any(sent) > 0 && sent.size() < ptp_offset_any(sent) + 44;
      begin
        int at;
        at = ptp_offset_any(sent);
        if (at > 0 && seen.size() >= at + PtpOriginAt + 10 && sent[at+PtpVersionAt][3:0] == 2) begin
          entry.ptp_v2 = 1;
          entry.msg_type = sent[at+PtpMsgTypeAt][3:0];
          entry.sent_origin_sec = longint'(bytes_be(sent, at + PtpOriginAt, 6));
          entry.sent_origin_ns = longint'(bytes_be(sent, at + PtpOriginAt + 6, 4));
          entry.sent_correction = longint'(bytes_be(sent, at + PtpCorrectionAt, 8));
          entry.seen_origin_sec = longint'(bytes_be(seen, at + PtpOriginAt, 6));
          entry.seen_origin_ns = longint'(bytes_be(seen, at + PtpOriginAt + 6, 4));
          entry.seen_correction = longint'(bytes_be(seen, at + PtpCorrectionAt, 8));
        end
      end
      entry.sent_checksum = -1;
      entry.seen_checksum = -1;
      if (udp_at_any(sent) > 0 && seen.size() >= udp_at_any(sent) + 8) begin
        entry.sent_checksum = longint'(bytes_be(sent, udp_at_any(sent) + 6, 2));
        entry.seen_checksum = longint'(bytes_be(seen, udp_at_any(sent) + 6, 2));
      end
      if (entry.info.clear_checksum && !entry.sof.uncertain) begin
        check(entry.seen_checksum == 0, $sformatf(
              "TX port %0d frame %08h: UDP Sync checksum %04h, expected 0000",
              port,
              frame_id,
              entry.seen_checksum
              ));
        if (entry.seen_checksum == 0) checksums_cleared++;
      end

      // The pcap record carries the true line time
      if (pcap_fd != 0) pcap_record(seen, entry.sof.line_time);
      tx_frames.push_back(entry);
    endfunction

    // UDP header offset of IPv4 over UDP to port 319 or 320, any header length
    // and an optional VLAN tag, as tshark finds it
    function int udp_at_any(input bit [7:0] bytes[$]);
      int at;
      int udp_at;
      int port_number;
      at = (bytes.size() >= 18 && bytes_be(bytes, 12, 2) == EtherTypeVlan) ? 16 : 12;
      if (bytes.size() < at + 2 || bytes_be(bytes, at, 2) != EtherTypeIpv4) return 0;
      at += 2;
      if (bytes.size() < at + 28 || bytes[at+9] != 8'd17) return 0;
      udp_at = at + 4 * bytes[at][3:0];
      if (bytes.size() < udp_at + 8) return 0;
      port_number = int'(bytes_be(bytes, udp_at + 2, 2));
      if (port_number != PtpEventPort && port_number != PtpGeneralPort) return 0;
      return udp_at;
    endfunction

    function int ptp_offset_any(input bit [7:0] bytes[$]);
      int at;
      if (udp_at_any(bytes) > 0) return udp_at_any(bytes) + 8;
      at = (bytes.size() >= 18 && bytes_be(bytes, 12, 2) == EtherTypeVlan) ? 16 : 12;
      if (bytes.size() >= at + 2 && bytes_be(bytes, at, 2) == EtherTypePtp) return at + 2;
      return 0;
    endfunction

    function void pcap_record(input bit [7:0] bytes[$], input tb_time_t line_time);
      pcap_word(32'(line_time.sec));
      pcap_word(32'(line_time.nf / NfPerNs));
      pcap_word(bytes.size());
      pcap_word(bytes.size());
      foreach (bytes[i]) $fwrite(pcap_fd, "%c", bytes[i]);
    endfunction

    // Every TX SOF record, for the comparison with the one-step fields
    function void sof_logged(int port, int unsigned frame_id, tb_time_t time_value, int epoch,
                             bit unlocked);
      longint k;
      k = frame_key(port, frame_id);
      sof_log_time[k] = time_value;
      sof_log_epoch[k] = epoch;
      sof_log_unlocked[k] = unlocked;
    endfunction

    // Two-step captures read over APB, for one-step Syncs that also asked for one
    function void two_step_read(int port, int unsigned frame_id, tb_time_t seen);
      capture_time[frame_key(port, frame_id)] = seen;
    endfunction

    // The frame's own SOF stamp, from the log or from its two-step capture
    function bit own_stamp(longint k, output tb_time_t stamp);
      if (sof_log_time.exists(k)) begin
        stamp = sof_log_time[k];
        return 1;
      end
      if (capture_time.exists(k)) begin
        stamp = capture_time[k];
        return 1;
      end
      return 0;
    endfunction

    // correctionField carries the sub-nanosecond part of the stamp
    function longint expected_correction(tb_time_t stamp);
      return ((stamp.nf % NfPerNs) >> 28) << 12;
    endfunction

    // -------------------------------------------------------------------------
    // Decode of the pcap by tshark
    // -------------------------------------------------------------------------

    task automatic check_pcap(string pcap_path);
      string  table_path;
      int     status;
      int     fd;
      int     row;
      longint field      [12];
      int     got;
      if (pcap_fd == 0) begin
        check(0, "no pcap file was opened: give +pcap=FILE");
        return;
      end
      $fclose(pcap_fd);
      pcap_fd = 0;
      table_path = {pcap_path, ".fields"};
      status = $system($sformatf("scripts/ptp_fields.sh %s %s", pcap_path, table_path));
      check(status == 0, $sformatf("tshark decode of %s failed with status %0d", pcap_path, status
            ));
      if (status != 0) return;
      fd = $fopen(table_path, "r");
      check(fd != 0, $sformatf("cannot read %s", table_path));
      if (fd == 0) return;
      row = 0;
      while (1) begin
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d",
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            field[6],
            field[7],
            field[8],
            field[9],
            field[10],
            field[11]
        );
        if (got != 12) break;
        if (row >= tx_frames.size()) begin
          check(0, $sformatf(
                "tshark decoded frame %0d, the bench wrote %0d", field[0], tx_frames.size()));
          break;
        end
        check(field[0] == row + 1, $sformatf("tshark row %0d is frame %0d", row + 1, field[0]));
        check_row(tx_frames[row], field);
        row++;
      end
      check(got == -1, $sformatf("unparsed line %0d in %s", row + 1, table_path));
      $fclose(fd);
      decoded_rows = row;
      check(row == tx_frames.size(), $sformatf(
            "tshark decoded %0d frames, the bench wrote %0d", row, tx_frames.size()));
    endtask

    function void check_row(tb_ptp_tx_t entry, input longint field[12]);
      string    what;
      tb_time_t capture_time;
      what = $sformatf("pcap frame %0d (port %0d, frame %08h)", field[0], entry.port,
                       entry.sof.frame_id);

      // The capture time is the true line time, to the nanosecond. A pcap
      // record header keeps only the low 32 bits of the seconds.
      capture_time = tb_make(field[1], field[2], 0);
      check(
          field[1] == (entry.sof.line_time.sec & 64'hFFFF_FFFF) &&
              field[2] == entry.sof.line_time.nf / NfPerNs,
          $sformatf(
          "%s: capture time %s, written %s", what, tb_str(capture_time), tb_str(entry.sof.line_time)
          ));

      // tshark reads the nanoseconds as signed, and has originTimestamp only
      // for Sync and Delay_Req
      if (field[9] != -1) field[9] &= 64'hFFFF_FFFF;
      if (entry.ptp_v2 && !(entry.msg_type inside {0, 1}) && field[8] == -1) begin
        field[8] = entry.seen_origin_sec;
        field[9] = entry.seen_origin_ns;
      end

      // Version 2 messages decode to what the frame holds at the MAC
      if (entry.ptp_v2) begin
        check(
            field[8] == entry.seen_origin_sec && field[9] == entry.seen_origin_ns &&
              field[10] == entry.seen_correction,
            $sformatf(
            "%s: tshark reads origin %0d.%09d correction %0d, the frame holds %0d.%09d %0d",
            what,
            field[8],
            field[9],
            field[10],
            entry.seen_origin_sec,
            entry.seen_origin_ns,
            entry.seen_correction
            ));
      end else if (!entry.truncated) begin
        check(field[3] == -1 || field[4] != 2, $sformatf(
              "%s: tshark decodes PTPv2 type %0d where the bench sent none", what, field[3]));
      end
      if (entry.seen_checksum >= 0) begin
        check(field[11] == entry.seen_checksum, $sformatf(
              "%s: tshark reads UDP checksum %04h, the frame holds %04h",
              what,
              field[11],
              entry.seen_checksum
              ));
        if (entry.sof.uncertain)
          check(field[11] == entry.sent_checksum || field[11] == 0, $sformatf(
                "%s: UDP checksum %04h, sent %04h", what, field[11], entry.sent_checksum));
        else if (!entry.info.clear_checksum)
          check(field[11] == entry.sent_checksum, $sformatf(
                "%s: UDP checksum %04h changed from %04h", what, field[11], entry.sent_checksum));
        else
          check(field[11] == 0, $sformatf("%s: UDP Sync checksum %04h, expected 0", what, field[11]
                ));
      end

      if (entry.truncated) truncated_frames++;
      if (entry.ptp_v2 && !entry.info.one_step) begin
        check(
            field[8] == entry.sent_origin_sec && field[9] == entry.sent_origin_ns &&
              field[10] == entry.sent_correction,
            $sformatf(
            "%s: origin %0d.%09d correction %0d changed from %0d.%09d %0d",
            what,
            field[8],
            field[9],
            field[10],
            entry.sent_origin_sec,
            entry.sent_origin_ns,
            entry.sent_correction
            ));
      end
      if (entry.info.one_step && !entry.sof.uncertain) begin
        check_field_bytes(entry, what);
        if (!entry.truncated) check_one_step(entry, field, what);
      end
      if (entry.info.one_step && entry.sof.uncertain) check_whole_or_unchanged(entry, field, what);
    endfunction

    // A one-step Sync that met a reset or an enable change on its way leaves
    // either as sent or rewritten whole with its own SOF time, checksum
    // included
    function void check_whole_or_unchanged(tb_ptp_tx_t entry, longint field[12], string what);
      bit       unchanged;
      longint   k;
      tb_time_t carried;
      tb_time_t stamp;
      real      error_ns;
      if (entry.truncated || !entry.ptp_v2) return;
      unchanged = field[8] == entry.sent_origin_sec && field[9] == entry.sent_origin_ns &&
          field[10] == entry.sent_correction;
      if (entry.sent_checksum >= 0) unchanged = unchanged && field[11] == entry.sent_checksum;
      if (unchanged) begin
        in_flight_unchanged++;
        if (entry.sof.core_reset) core_reset_unchanged++;
        check(!(strict_core_reset && entry.sof.before_core_reset && entry.sof.enabled), $sformatf(
              "%s: Sync whose SOF was taken before the core reset fell passed unchanged", what));
        return;
      end
      in_flight_rewritten++;
      if (entry.sof.core_reset) core_reset_rewritten++;
      check(entry.sent_checksum < 0 || field[11] == 0, $sformatf(
            "%s: Sync in flight rewritten in part, UDP checksum %04h kept (sent %04h)",
            what,
            field[11],
            entry.sent_checksum
            ));
      check(field[9] < 1_000_000_000 && field[10] >= 0 && field[10] <= 'hF000 &&
            field[10] % 4096 == 0, $sformatf(
            "%s: Sync in flight rewritten in part: origin %0d.%09d correction %0d, sent %0d.%09d %0d",
            what,
            field[8],
            field[9],
            field[10],
            entry.sent_origin_sec,
            entry.sent_origin_ns,
            entry.sent_correction
            ));
      carried = tb_make(field[8], field[9] % 1_000_000_000, field[10] << 16);
      k = frame_key(entry.port, entry.sof.frame_id);
      if (own_stamp(k, stamp)) begin
        check(field[8] == stamp.sec && field[9] == stamp.nf / NfPerNs &&
              field[10] == expected_correction(stamp), $sformatf(
              "%s: Sync in flight carries %0d.%09d correction %0d, its own stamp is %s",
              what,
              field[8],
              field[9],
              field[10],
              tb_str(
                  stamp
              )
              ));
      end else if (entry.sof.locked && entry.sof.time_valid) begin
        error_ns = tb_diff_ns(carried, entry.sof.line_time);
        check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
              "%s: Sync in flight carries %s, %.3f ns from its own SOF line time %s (sent %0d.%09d %0d)",
              what,
              tb_str(
                  carried
              ),
              error_ns,
              tb_str(
                  entry.sof.line_time
              ),
              entry.sent_origin_sec,
              entry.sent_origin_ns,
              entry.sent_correction
              ));
      end
    endfunction

    // The rewritten bytes straight from the frame, also where it ends early
    function void check_field_bytes(tb_ptp_tx_t entry, string what);
      longint k;
      tb_time_t logged;
      bit [7:0] expected[$];
      k = frame_key(entry.port, entry.sof.frame_id);
      if (!own_stamp(k, logged)) return;
      for (int i = 7; i >= 0; i--) expected.push_back(8'(expected_correction(logged) >> (8 * i)));
      for (int i = 5; i >= 0; i--) expected.push_back(8'(logged.sec >> (8 * i)));
      for (int i = 3; i >= 0; i--) expected.push_back(8'((logged.nf / NfPerNs) >> (8 * i)));
      foreach (entry.seen_fields[i]) begin
        if (entry.seen_fields[i] != expected[i]) begin
          check(0, $sformatf(
                "%s: rewritten byte %0d of correctionField and originTimestamp is %02h, expected %02h from the log's %s (%0d of 18 bytes in the frame)",
                what,
                i,
                entry.seen_fields[i],
                expected[i],
                tb_str(
                    logged
                ),
                entry.seen_fields.size()
                ));
          return;
        end
      end
      check(1, "");
      field_bytes_checked++;
    endfunction

    // A one-step Sync carries its own SOF stamp, as logged, and the true line time
    function void check_one_step(tb_ptp_tx_t entry, longint field[12], string what);
      longint   k;
      tb_time_t carried;
      tb_time_t logged;
      tb_time_t offset;
      int       abs_epoch;
      real      error_ns;
      carried = tb_make(field[8], field[9], field[10] << 16);
      check(field[9] < 1_000_000_000, $sformatf(
            "%s: originTimestamp nanoseconds %0d", what, field[9]));
      k = frame_key(entry.port, entry.sof.frame_id);
      if (own_stamp(k, logged)) begin
        if (sof_log_time.exists(k)) one_step_logged++;
        else one_step_captured++;
        check(
            field[8] == logged.sec && field[9] == logged.nf / NfPerNs &&
              field[10] == expected_correction(
            logged), $sformatf(
            "%s: one-step fields %0d.%09d correction %0d, its own stamp is %s sub-ns %0d",
            what,
            field[8],
            field[9],
            field[10],
            tb_str(
                logged
            ),
            (logged.nf % NfPerNs) >> 28
            ));
        if (carried.nf < 25 * NfPerNs || carried.nf > NfPerSec - 25 * NfPerNs) begin
          rollover_syncs++;
          if ((carried.nf < 25 * NfPerNs ? carried.sec : carried.sec + 1) % 1024 == 0) wrap_syncs++;
        end
      end else begin
        // A SOF missing from the log is accounted for by the gap records
        one_step_unlogged++;
      end

      // Against the true line time, once the port is locked
      if (!entry.sof.time_valid || !entry.sof.locked) return;
      if (sof_log_unlocked.exists(k) && sof_log_unlocked[k]) return;
      abs_epoch = sof_log_epoch.exists(k) ? sof_log_epoch[k] : entry.sof.epoch;
      if (!phc.epoch_offset(entry.sof.epoch, abs_epoch, offset)) return;
      error_ns = tb_diff_ns(carried, tb_add(entry.sof.line_time, offset));
      one_step_checked++;
      if ((error_ns < 0 ? -error_ns : error_ns) > (worst_one_step_ns < 0 ? -worst_one_step_ns :
                                                    worst_one_step_ns))
        worst_one_step_ns = error_ns;
      check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
            "%s: one-step time %s is %.3f ns from the line time %s",
            what,
            tb_str(
                carried
            ),
            error_ns,
            tb_str(
                entry.sof.line_time
            )
            ));
    endfunction

    // -------------------------------------------------------------------------
    // RX
    // -------------------------------------------------------------------------

    // First beat of a frame sampled by the design
    function void rx_sof(int port, input bit [7:0] bytes[$], input realtime t);
      tb_rx_frame_t frame;
      tb_time_t     ideal;
      tb_capture_e  state;
      frame.port = port;
      frame.t = t;
      frame.time_valid = phc.ideal_at(t, ideal);
      frame.line_time = tb_add_nf(ideal, -longint'(ingress_ns(port) * NfPerNsReal));
      frame.epoch = phc.epoch;
      frame.near_step = phc.near_step(t);
      ptp_parse(bytes, frame.info);
      frame.enabled = sb.port_enabled(port) && !in_core_reset;
      state = sb.capture_state(port, t);
      frame.event_expected = has_rx && frame.info.rx_event && sb.capture_on[port] &&
          state != CaptureOff && !in_core_reset;
      frame.uncertain = (t - sb.enabled_at[port]) < EnableSettleNs ||
          (in_core_reset && t - core_reset_at < CoreResetSettleNs);
      frame.event_uncertain = state == CaptureEither ||
          (in_core_reset && t - core_reset_at < CoreResetSettleNs);
      frame.sideband_expected = frame.enabled && time_state(port, t) == TimeSet;
      frame.sideband_uncertain = frame.enabled && time_state(port, t) == TimeUnknown;
      frame.matched = 0;
      frame.stamp_seen = 0;
      rx_frames_sent++;
      if (frame.event_expected) begin
        longint k;
        k = (longint'(port) << 16) | frame.info.sequence_id;
        check(!rx_event_of.exists(k) || rx_frames[rx_event_of[k]].matched, $sformatf(
              "bench reused RX sequenceId %0d on port %0d", frame.info.sequence_id, port));
        rx_event_of[k] = rx_frames.size();
        rx_events_expected++;
      end
      rx_in_flight[port].push_back(rx_frames.size());
      rx_frames.push_back(frame);
    endfunction

    // Last beat at the client: the sideband against the true line time
    function void rx_last(int port, elt_rx_stamp_t stamp);
      int       i;
      tb_time_t seen;
      tb_time_t offset;
      int       abs_epoch;
      real      error_ns;
      if (rx_in_flight[port].size() == 0) begin
        check(0, $sformatf("RX port %0d: last beat at the client with no frame sent", port));
        return;
      end
      i = rx_in_flight[port].pop_front();
      if (!has_rx || !rx_checks) return;
      if (!stamp.valid && !rx_frames[i].enabled) rx_unstamped_frames++;
      check(stamp.valid == rx_frames[i].sideband_expected || rx_frames[i].uncertain ||
                rx_frames[i].sideband_uncertain, $sformatf(
            "RX port %0d: sideband valid %0b on the last beat, port enabled %0b at the SOF, time set %0b",
            port,
            stamp.valid,
            rx_frames[i].enabled,
            rx_frames[i].sideband_expected
            ));
      if (!stamp.valid) return;
      seen = tb_make(stamp.sec, stamp.ns, longint'(stamp.subns) << 28);
      abs_epoch = sb.epoch_nearest(rx_frames[i].epoch, stamp.epoch);
      rx_frames[i].stamp_seen = 1;
      rx_frames[i].stamp = seen;
      rx_frames[i].stamp_epoch = abs_epoch;

      // The time of a port that is not locked is not checked, epoch included
      if (!stamp.locked) return;
      if (abs_epoch != rx_frames[i].epoch) begin
        check(rx_frames[i].near_step && (abs_epoch - rx_frames[i].epoch) inside {-1, 1}, $sformatf(
              "RX port %0d: sideband epoch %0d, the model had %0d",
              port,
              abs_epoch,
              rx_frames[i].epoch
              ));
      end
      if ((!port_locked[port] && !rx_lock_checked[port]) || !rx_frames[i].time_valid) return;
      if (!phc.epoch_offset(rx_frames[i].epoch, abs_epoch, offset)) return;
      error_ns = tb_diff_ns(seen, tb_add(rx_frames[i].line_time, offset));
      rx_stamps_checked++;
      if ((error_ns < 0 ? -error_ns : error_ns) > (worst_rx_stamp_ns < 0 ? -worst_rx_stamp_ns :
                                                    worst_rx_stamp_ns))
        worst_rx_stamp_ns = error_ns;
      if (trace_stamps) $display("RXSTAMP %0d %.4f %s", port, error_ns, tb_str(seen));
      check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
            "RX port %0d: sideband %s is %.3f ns from the line time %s",
            port,
            tb_str(
                seen
            ),
            error_ns,
            tb_str(
                rx_frames[i].line_time
            )
            ));
    endfunction

    // An RX PTP record: one event, with the frame's own sideband stamp
    function void match_rx(tb_record_t rec, int abs_epoch);
      longint   k;
      int       i;
      tb_time_t offset;
      real      error_ns;
      rx_records++;
      check(rec.payload[27:24] == 0, $sformatf(
            "RX PTP record payload %08h has reserved bits set", rec.payload));
      k = (longint'(rec.port) << 16) | rec.payload[15:0];
      if (!rx_event_of.exists(k)) begin
        check(0, $sformatf(
              "RX PTP record port %0d type %0d domain %0d sequenceId %0d at %s is not in the model",
              rec.port,
              rec.payload[31:28],
              rec.payload[23:16],
              rec.payload[15:0],
              tb_str(
                  rec.time_value
              )
              ));
        return;
      end
      i = rx_event_of[k];
      if (rx_frames[i].matched) begin
        check(0, $sformatf(
              "RX PTP record port %0d sequenceId %0d appears twice", rec.port, rec.payload[15:0]));
        return;
      end
      rx_frames[i].matched = 1;
      check(
          rec.payload[31:28] == 4'(rx_frames[i].info.msg_type) &&
            rec.payload[23:16] == 8'(rx_frames[i].info.domain),
          $sformatf(
          "RX PTP record port %0d sequenceId %0d: type %0d domain %0d, sent %0d %0d",
          rec.port,
          rec.payload[15:0],
          rec.payload[31:28],
          rec.payload[23:16],
          rx_frames[i].info.msg_type,
          rx_frames[i].info.domain
          ));
      if (rx_frames[i].stamp_seen) begin
        check(abs_epoch == rx_frames[i].stamp_epoch && tb_diff_ns(rec.time_value, rx_frames[i].stamp
              ) == 0.0, $sformatf(
              "RX PTP record port %0d sequenceId %0d at %s epoch %0d, its sideband had %s epoch %0d",
              rec.port,
              rec.payload[15:0],
              tb_str(
                  rec.time_value
              ),
              abs_epoch,
              tb_str(
                  rx_frames[i].stamp
              ),
              rx_frames[i].stamp_epoch
              ));
        rx_records_exact++;
      end
      if (abs_epoch != rx_frames[i].epoch) begin
        check(rx_frames[i].near_step && (abs_epoch - rx_frames[i].epoch) inside {-1, 1}, $sformatf(
              "RX PTP record port %0d sequenceId %0d has epoch %0d, the model had %0d",
              rec.port,
              rec.payload[15:0],
              abs_epoch,
              rx_frames[i].epoch
              ));
      end
      if (rec.unlocked) begin
        rx_unlocked_records++;
        return;
      end
      if (!rx_frames[i].time_valid || !phc.epoch_offset(rx_frames[i].epoch, abs_epoch, offset))
        return;
      error_ns = tb_diff_ns(rec.time_value, tb_add(rx_frames[i].line_time, offset));
      check(error_ns <= 1.5 && error_ns >= -1.5, $sformatf(
            "RX PTP record port %0d sequenceId %0d stamp %s is %.3f ns from the line time",
            rec.port,
            rec.payload[15:0],
            tb_str(
                rec.time_value
            ),
            error_ns
            ));
    endfunction

    function int rx_unmatched();
      int n = 0;
      foreach (rx_frames[i]) if (rx_frames[i].event_expected && !rx_frames[i].matched) n++;
      return n;
    endfunction

    function int rx_unmatched_uncertain();
      int n = 0;
      foreach (rx_frames[i])
      if (rx_frames[i].event_expected && !rx_frames[i].matched && rx_frames[i].event_uncertain) n++;
      return n;
    endfunction

    function void report_rx_unmatched(int limit);
      int n = 0;
      foreach (rx_frames[i]) begin
        if (rx_frames[i].event_expected && !rx_frames[i].matched && n < limit) begin
          $display("  missing: port %0d RX PTP sequenceId %0d at %t", rx_frames[i].port,
                   rx_frames[i].info.sequence_id, rx_frames[i].t);
          n++;
        end
      end
    endfunction
  endclass
