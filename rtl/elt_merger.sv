// Audit merger
//
// Every port has a TX stream and, with RX stamping, an RX stream, which cross into the
// core clock through one register file per port. The port's reader keeps both stream
// heads and merges them into one port source, and a precedence matrix over the four
// sources releases the smallest head once no holding port's frontier is below it, one
// record per core cycle. Records are then extended, compacted and written to the log
// buffer, with gap, exclusion and inclusion records where the ports call for them.
module elt_merger
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter elt_cfg_t Cfg = DefaultCfg
) (
    input logic clk,
    input logic rst_n,

    // Port side (each in its own port clock)
    input logic          [Cfg.NumPorts-1:0]      port_clk,
    input logic          [Cfg.NumPorts-1:0]      event_rst_n,
    input elt_tx_event_t [Cfg.NumPorts-1:0][1:0] tx_event,
    input elt_capture_t  [Cfg.NumPorts-1:0]      tx_frontier,
    input elt_rx_event_t [Cfg.NumPorts-1:0]      rx_event,
    input elt_capture_t  [Cfg.NumPorts-1:0]      rx_frontier,

    // Port state (core clock)
    input logic [Cfg.NumPorts-1:0] port_acquired,
    input logic [Cfg.NumPorts-1:0] port_locked,
    input logic [Cfg.NumPorts-1:0] port_timeout,
    input logic [Cfg.NumPorts-1:0] port_in_reset,
    input logic [Cfg.NumPorts-1:0] port_enable,

    // PHC
    input logic [EpochWidth-1:0] phc_epoch,
    input logic [  SecWidth-1:0] phc_sec,
    input logic [  SecWidth-1:0] prev_sec_offset,
    input logic                  step_pending,

    // Records to the log buffer
    output elt_log_rec_t log_rec,
    input  logic         log_ready,

    // Two-step completions
    output elt_ts_cpl_t ts_cpl,

    // Status
    output logic [  Cfg.NumPorts-1:0] port_included,
    output logic [2*Cfg.NumPorts-1:0] stream_included,
    output logic [              31:0] lost_count,
    output logic                      gap_written
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned Streams = Cfg.HasRx ? 2 * NumPorts : NumPorts;
  localparam int unsigned PortStreams = Cfg.HasRx ? 2 : 1;
  localparam int unsigned StreamDepth = StreamRows;
  localparam int unsigned LevelWidth = $clog2(StreamDepth) + 1;

  // Core reset in each port clock
  logic            [  NumPorts-1:0]                   ptr_rst_n;
  logic            [  NumPorts-1:0]                   writer_rst_n;
  logic            [   Streams-1:0][EntryLossWidth:0] stream_lost;

  // Port sources
  logic            [  NumPorts-1:0]                   succ_offer;
  elt_merger_rec_t [  NumPorts-1:0]                   succ;
  logic            [  NumPorts-1:0]                   succ_take;
  logic            [  NumPorts-1:0]                   succ_lost;
  logic            [  NumPorts-1:0]                   reader_lost;
  logic            [  NumPorts-1:0]                   source_head_valid;
  logic            [  NumPorts-1:0]                   source_pop;
  logic            [  NumPorts-1:0]                   frontier_valid;
  elt_capture_t    [  NumPorts-1:0]                   frontier;
  logic            [  NumPorts-1:0]                   gating;
  logic            [  NumPorts-1:0]                   holding;

  logic                                               last_valid;
  elt_capture_t                                       last_key;
  logic                                               release_enable;
  logic                                               pop_valid;
  elt_merger_rec_t                                    pop_rec;

  // Port state
  logic            [  NumPorts-1:0]                   port_ok_q;
  elt_reason_e     [  NumPorts-1:0]                   reason_q;
  logic            [  NumPorts-1:0]                   acquired_q;
  logic                                               step_pending_q;
  logic            [EpochWidth-1:0]                   epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ok_q      <= '0;
      acquired_q     <= '0;
      reason_q       <= {NumPorts{ReasonTimeout}};
      step_pending_q <= 1'b0;
      epoch_q        <= '0;
    end else begin
      step_pending_q <= step_pending;
      epoch_q        <= phc_epoch;
      acquired_q     <= port_acquired;
      for (int p = 0; p < NumPorts; p++) begin
        port_ok_q[p] <= port_acquired[p] && port_enable[p] && !port_timeout[p] && !port_in_reset[p];
        if (port_timeout[p]) begin
          reason_q[p] <= ReasonTimeout;
        end else if (port_in_reset[p]) begin
          reason_q[p] <= ReasonPortReset;
        end else begin
          reason_q[p] <= ReasonAcquired;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    elt_sync_reset u_ptr_reset (
        .clk      (port_clk[p]),
        .rst_n_in (rst_n),
        .rst_n_out(ptr_rst_n[p])
    );

    elt_sync_reset u_writer_reset (
        .clk      (port_clk[p]),
        .rst_n_in (rst_n && event_rst_n[p]),
        .rst_n_out(writer_rst_n[p])
    );

    // Port side
    logic            [            1:0]                 tx_valid;
    elt_capture_t    [            1:0]                 tx_stamp;
    elt_tx_payload_t [            1:0]                 tx_payload;
    elt_rx_payload_t                                   rx_payload;
    logic            [PortStreams-1:0]                 wr_en;
    logic                                              wr_flush;
    elt_entry_t      [PortStreams-1:0]                 wr_data;
    logic            [PortStreams-1:0]                 wr_full;
    logic            [PortStreams-1:0][LevelWidth-1:0] wr_level;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign tx_valid[lane]               = tx_event[p][lane].valid;
      assign tx_stamp[lane]               = tx_event[p][lane].stamp;
      assign tx_payload[lane].kind        = tx_event[p][lane].kind[1:0];
      assign tx_payload[lane].locked      = tx_event[p][lane].locked;
      assign tx_payload[lane].speculative = tx_event[p][lane].speculative;
      assign tx_payload[lane].two_step    = tx_event[p][lane].two_step;
      assign tx_payload[lane].frame_id    = tx_event[p][lane].frame_id;
    end

    assign rx_payload.locked      = rx_event[p].locked;
    assign rx_payload.msg_type    = rx_event[p].ptp.msg_type;
    assign rx_payload.domain      = rx_event[p].ptp.domain;
    assign rx_payload.sequence_id = rx_event[p].ptp.sequence_id;

    elt_merger_writer #(
        .HasRx    (Cfg.HasRx),
        .FifoDepth(StreamDepth)
    ) u_writer (
        .clk        (port_clk[p]),
        .rst_n      (ptr_rst_n[p]),
        .port_reset (!writer_rst_n[p]),
        .tx_valid   (tx_valid),
        .tx_stamp   (tx_stamp),
        .tx_payload (tx_payload),
        .tx_frontier(tx_frontier[p]),
        .rx_valid   (rx_event[p].valid),
        .rx_stamp   (rx_event[p].stamp),
        .rx_payload (rx_payload),
        .rx_frontier(rx_frontier[p]),
        .wr_en      (wr_en),
        .wr_flush   (wr_flush),
        .wr_data    (wr_data),
        .wr_full    (wr_full),
        .wr_level   (wr_level)
    );

    // Event FIFO
    logic       [PortStreams-1:0] rd_valid;
    logic       [PortStreams-1:0] rd_more;
    logic       [PortStreams-1:0] rd_pop;
    logic                         rd_req;
    logic                         rd_req_stream;
    logic                         rd_data_valid;
    logic                         rd_data_stream;
    elt_entry_t [PortStreams-1:0] rd_data;

    elt_async_fifo #(
        .data_t (elt_entry_t),
        .Depth  (StreamDepth),
        .Streams(PortStreams)
    ) u_fifo (
        .wr_clk        (port_clk[p]),
        .wr_ptr_rst_n  (ptr_rst_n[p]),
        .wr_rst_n      (writer_rst_n[p] || wr_flush),
        .wr_en         (wr_en),
        .wr_data       (wr_data),
        .wr_full       (wr_full),
        .wr_level      (wr_level),
        .rd_clk        (clk),
        .rd_rst_n      (rst_n),
        .rd_valid      (rd_valid),
        .rd_more       (rd_more),
        .rd_pop        (rd_pop),
        .rd_req        (rd_req),
        .rd_req_stream (rd_req_stream),
        .rd_data_valid (rd_data_valid),
        .rd_data_stream(rd_data_stream),
        .rd_data       (rd_data)
    );

    // Read side and port source
    logic [1:0][EntryLossWidth:0] port_lost;

    elt_merger_reader #(
        .HasRx(Cfg.HasRx)
    ) u_reader (
        .clk           (clk),
        .rst_n         (rst_n),
        .rd_valid      (rd_valid),
        .rd_more       (rd_more),
        .rd_pop        (rd_pop),
        .rd_req        (rd_req),
        .rd_req_stream (rd_req_stream),
        .rd_data_valid (rd_data_valid),
        .rd_data_stream(rd_data_stream),
        .rd_data       (rd_data),
        .cur_epoch     (epoch_q),
        .step_pending  (step_pending_q),
        .port_ok       (port_ok_q[p]),
        .port_acquired (acquired_q[p]),
        .exclude_reason(reason_q[p]),
        .last_valid    (last_valid),
        .last_key      (last_key),
        .succ_offer    (succ_offer[p]),
        .succ          (succ[p]),
        .succ_take     (succ_take[p]),
        .head_valid    (source_head_valid[p]),
        .head_pop      (source_pop[p]),
        .frontier_valid(frontier_valid[p]),
        .frontier      (frontier[p]),
        .gating        (gating[p]),
        .holding       (holding[p]),
        .succ_lost     (succ_lost[p]),
        .stream_lost   (port_lost),
        .lost_seen     (reader_lost[p])
    );

    assign stream_lost[p] = port_lost[StreamTx];

    if (Cfg.HasRx) begin : g_rx_lost
      assign stream_lost[NumPorts+p] = port_lost[StreamRx];
    end else begin : g_no_rx_lost
      logic unused_rx_lost;

      assign unused_rx_lost = ^port_lost[StreamRx];
    end
  end

  // Without RX stamping the RX inputs are tied off at the port and read by nothing here
  if (!Cfg.HasRx) begin : g_no_rx
    logic unused_rx;
    assign unused_rx = ^{rx_event, rx_frontier};
  end

  // Ordered release
  elt_merger_release #(
      .Sources(NumPorts)
  ) u_release (
      .clk           (clk),
      .rst_n         (rst_n),
      .succ_offer    (succ_offer),
      .succ          (succ),
      .succ_take     (succ_take),
      .frontier_valid(frontier_valid),
      .frontier      (frontier),
      .gating        (gating),
      .holding       (holding),
      .port_locked   (port_locked),
      .head_valid    (source_head_valid),
      .head_pop      (source_pop),
      .release_enable(release_enable),
      .pop_valid     (pop_valid),
      .pop_rec       (pop_rec)
  );

  // Records to the log
  elt_merger_output #(
      .Streams(Streams),
      .Sources(NumPorts)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .pop_valid      (pop_valid),
      .pop_rec        (pop_rec),
      .release_enable (release_enable),
      .last_valid     (last_valid),
      .last_key       (last_key),
      .stream_lost    (stream_lost),
      .source_lost    (succ_lost),
      .reader_lost    (reader_lost),
      .phc_epoch      (phc_epoch),
      .phc_sec        (phc_sec),
      .prev_sec_offset(prev_sec_offset),
      .step_pending   (step_pending_q),
      .log_rec        (log_rec),
      .log_ready      (log_ready),
      .ts_cpl         (ts_cpl),
      .lost_count     (lost_count),
      .gap_written    (gap_written)
  );

  // Status: both streams of a port are included together
  assign port_included                 = gating;
  assign stream_included[NumPorts-1:0] = gating;

  if (Cfg.HasRx) begin : g_rx_status
    assign stream_included[2*NumPorts-1:NumPorts] = gating;
  end else begin : g_no_rx_status
    assign stream_included[2*NumPorts-1:NumPorts] = '0;
  end

`ifndef SYNTHESIS
  // Log and status checks
  a_log_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(log_rec.valid));

  a_ts_cpl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ts_cpl.valid));

  a_streams_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    !Cfg.HasRx || stream_included[2*NumPorts-1:NumPorts] == stream_included[NumPorts-1:0]);
`endif

endmodule
