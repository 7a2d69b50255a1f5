// Audit merger
//
// Every port has a TX stream and, with RX stamping, an RX stream, each crossing into the
// core clock through its own event FIFO. The read side rebuilds each stream head, merges
// the two streams of a port into one port source, and a precedence matrix over the four
// sources releases the smallest head once no gating port's frontier is below it, one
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
  localparam int unsigned TxLevelWidth = $clog2(Cfg.TxFifoDepth) + 1;
  localparam int unsigned RxLevelWidth = $clog2(Cfg.RxFifoDepth) + 1;

  // Core reset in each port clock
  logic            [  NumPorts-1:0]                   ptr_rst_n;
  logic            [  NumPorts-1:0]                   writer_rst_n;

  // Read side of every stream
  logic            [   Streams-1:0]                   fifo_valid;
  logic            [   Streams-1:0]                   fifo_take;
  logic            [   Streams-1:0]                   restart_waiting;
  logic            [   Streams-1:0]                   head_valid;
  logic            [   Streams-1:0]                   head_live;
  elt_merger_rec_t [   Streams-1:0]                   head;
  logic            [   Streams-1:0]                   head_take;
  logic            [   Streams-1:0]                   stream_frontier_valid;
  elt_capture_t    [   Streams-1:0]                   stream_frontier;
  logic            [   Streams-1:0][EntryLossWidth:0] stream_lost;

  // Port sources
  logic            [  NumPorts-1:0]                   open;
  logic            [  NumPorts-1:0]                   hold;
  logic            [  NumPorts-1:0]                   succ_offer;
  elt_merger_rec_t [  NumPorts-1:0]                   succ;
  logic            [  NumPorts-1:0]                   succ_take;
  logic            [  NumPorts-1:0]                   succ_lost;
  logic            [  NumPorts-1:0]                   source_head_valid;
  logic            [  NumPorts-1:0]                   source_pop;
  logic            [  NumPorts-1:0]                   frontier_valid;
  elt_capture_t    [  NumPorts-1:0]                   frontier;
  logic            [  NumPorts-1:0]                   gating;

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

    // TX stream
    logic            [             1:0] tx_valid;
    elt_capture_t    [             1:0] tx_stamp;
    elt_tx_payload_t [             1:0] tx_payload;
    logic                               tx_wr_en;
    logic            [TxEntryWidth-1:0] tx_wr_data;
    logic                               tx_wr_full;
    logic            [TxLevelWidth-1:0] tx_wr_level;
    logic            [TxEntryWidth-1:0] tx_rd_data;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign tx_valid[lane]               = tx_event[p][lane].valid;
      assign tx_stamp[lane]               = tx_event[p][lane].stamp;
      assign tx_payload[lane].kind        = tx_event[p][lane].kind[1:0];
      assign tx_payload[lane].locked      = tx_event[p][lane].locked;
      assign tx_payload[lane].speculative = tx_event[p][lane].speculative;
      assign tx_payload[lane].two_step    = tx_event[p][lane].two_step;
      assign tx_payload[lane].frame_id    = tx_event[p][lane].frame_id;
    end

    elt_merger_writer #(
        .Lanes            (2),
        .EventPayloadWidth(TxPayloadWidth),
        .FifoDepth        (Cfg.TxFifoDepth),
        .HasTwoStep       (1'b1),
        .TwoStepBit       (TxTwoStepBit)
    ) u_tx_writer (
        .clk          (port_clk[p]),
        .rst_n        (ptr_rst_n[p]),
        .port_reset   (!writer_rst_n[p]),
        .event_valid  (tx_valid),
        .event_stamp  (tx_stamp),
        .event_payload(tx_payload),
        .frontier     (tx_frontier[p]),
        .wr_en        (tx_wr_en),
        .wr_data      (tx_wr_data),
        .wr_full      (tx_wr_full),
        .wr_level     (tx_wr_level)
    );

    elt_async_fifo #(
        .data_t(logic [TxEntryWidth-1:0]),
        .Depth (Cfg.TxFifoDepth)
    ) u_tx_fifo (
        .wr_clk      (port_clk[p]),
        .wr_ptr_rst_n(ptr_rst_n[p]),
        .wr_rst_n    (writer_rst_n[p]),
        .wr_en       (tx_wr_en),
        .wr_data     (tx_wr_data),
        .wr_full     (tx_wr_full),
        .wr_empty    (),
        .wr_level    (tx_wr_level),
        .rd_clk      (clk),
        .rd_rst_n    (rst_n),
        .rd_en       (fifo_take[p]),
        .rd_valid    (fifo_valid[p]),
        .rd_data     (tx_rd_data)
    );

    elt_merger_reader #(
        .EventPayloadWidth(TxPayloadWidth),
        .IsRx             (1'b0)
    ) u_tx_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .rd_valid       (fifo_valid[p]),
        .rd_data        (tx_rd_data),
        .rd_en          (fifo_take[p]),
        .open           (open[p]),
        .hold           (hold[p]),
        .restart_waiting(restart_waiting[p]),
        .cur_epoch      (epoch_q),
        .step_pending   (step_pending_q),
        .head_valid     (head_valid[p]),
        .head_live      (head_live[p]),
        .head           (head[p]),
        .head_take      (head_take[p]),
        .frontier_valid (stream_frontier_valid[p]),
        .frontier       (stream_frontier[p]),
        .lost_inc       (stream_lost[p])
    );

    // RX stream
    if (Cfg.HasRx) begin : g_rx
      localparam int unsigned S = NumPorts + p;

      elt_rx_payload_t                    rx_payload;
      logic                               rx_wr_en;
      elt_rx_entry_t                      rx_wr_data;
      logic                               rx_wr_full;
      logic            [RxLevelWidth-1:0] rx_wr_level;
      elt_rx_entry_t                      rx_rd_data;

      assign rx_payload.locked      = rx_event[p].locked;
      assign rx_payload.msg_type    = rx_event[p].ptp.msg_type;
      assign rx_payload.domain      = rx_event[p].ptp.domain;
      assign rx_payload.sequence_id = rx_event[p].ptp.sequence_id;

      elt_merger_rx_writer #(
          .FifoDepth(Cfg.RxFifoDepth)
      ) u_rx_writer (
          .clk          (port_clk[p]),
          .rst_n        (ptr_rst_n[p]),
          .port_reset   (!writer_rst_n[p]),
          .event_valid  (rx_event[p].valid),
          .event_stamp  (rx_event[p].stamp),
          .event_payload(rx_payload),
          .frontier     (rx_frontier[p]),
          .wr_en        (rx_wr_en),
          .wr_data      (rx_wr_data),
          .wr_full      (rx_wr_full),
          .wr_level     (rx_wr_level)
      );

      elt_async_fifo #(
          .data_t(elt_rx_entry_t),
          .Depth (Cfg.RxFifoDepth)
      ) u_rx_fifo (
          .wr_clk      (port_clk[p]),
          .wr_ptr_rst_n(ptr_rst_n[p]),
          .wr_rst_n    (writer_rst_n[p]),
          .wr_en       (rx_wr_en),
          .wr_data     (rx_wr_data),
          .wr_full     (rx_wr_full),
          .wr_empty    (),
          .wr_level    (rx_wr_level),
          .rd_clk      (clk),
          .rd_rst_n    (rst_n),
          .rd_en       (fifo_take[S]),
          .rd_valid    (fifo_valid[S]),
          .rd_data     (rx_rd_data)
      );

      elt_merger_rx_reader u_rx_reader (
          .clk            (clk),
          .rst_n          (rst_n),
          .rd_valid       (fifo_valid[S]),
          .rd_data        (rx_rd_data),
          .rd_en          (fifo_take[S]),
          .open           (open[p]),
          .hold           (hold[p]),
          .restart_waiting(restart_waiting[S]),
          .cur_epoch      (epoch_q),
          .step_pending   (step_pending_q),
          .head_valid     (head_valid[S]),
          .head_live      (head_live[S]),
          .head           (head[S]),
          .head_take      (head_take[S]),
          .frontier_valid (stream_frontier_valid[S]),
          .frontier       (stream_frontier[S]),
          .lost_inc       (stream_lost[S])
      );
    end

    // Port source
    localparam int unsigned R = Cfg.HasRx ? NumPorts + p : p;

    logic rx_take;

    elt_merger_premerge #(
        .HasRx(Cfg.HasRx)
    ) u_premerge (
        .clk               (clk),
        .rst_n             (rst_n),
        .tx_fifo_valid     (fifo_valid[p]),
        .tx_restart_waiting(restart_waiting[p]),
        .tx_head_valid     (head_valid[p]),
        .tx_head_live      (head_live[p]),
        .tx_head           (head[p]),
        .tx_frontier_valid (stream_frontier_valid[p]),
        .tx_frontier       (stream_frontier[p]),
        .tx_take           (head_take[p]),
        .rx_fifo_valid     (fifo_valid[R]),
        .rx_restart_waiting(restart_waiting[R]),
        .rx_head_valid     (head_valid[R]),
        .rx_head_live      (head_live[R]),
        .rx_head           (head[R]),
        .rx_frontier_valid (stream_frontier_valid[R]),
        .rx_frontier       (stream_frontier[R]),
        .rx_take           (rx_take),
        .open              (open[p]),
        .hold              (hold[p]),
        .port_ok           (port_ok_q[p]),
        .port_acquired     (acquired_q[p]),
        .exclude_reason    (reason_q[p]),
        .step_pending      (step_pending_q),
        .last_valid        (last_valid),
        .last_key          (last_key),
        .succ_offer        (succ_offer[p]),
        .succ              (succ[p]),
        .succ_take         (succ_take[p]),
        .head_valid        (source_head_valid[p]),
        .head_pop          (source_pop[p]),
        .frontier_valid    (frontier_valid[p]),
        .frontier          (frontier[p]),
        .gating            (gating[p]),
        .succ_lost         (succ_lost[p])
    );

    if (Cfg.HasRx) begin : g_rx_take
      assign head_take[R] = rx_take;
    end else begin : g_no_rx_take
      logic unused_rx_take;

      assign unused_rx_take = rx_take;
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
