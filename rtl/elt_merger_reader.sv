// Read side of a port's TX and RX event streams, with their pre-merge
//
// Both streams share the read port of the port's register file, so one entry reaches us
// a cycle, the cycle after its row was requested. We keep a head and a next possible time
// per stream and request each stream's next row ahead, choosing the stream whose head will
// be empty, else the one the pre-merge will take first. Marks move the next time, loss
// entries are counted, and events from a dead epoch or for a closed port are dropped here,
// before they meet a comparator. After a restart the next time is rebuilt from live entries
// before the pre-merge may include the port.
module elt_merger_reader
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter bit HasRx = 1'b1,
    localparam int unsigned Streams = HasRx ? 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // FIFO read side
    input  logic       [Streams-1:0] rd_valid,
    input  logic       [Streams-1:0] rd_more,
    output logic       [Streams-1:0] rd_pop,
    output logic                     rd_req,
    output logic                     rd_req_stream,
    input  logic                     rd_data_valid,
    input  logic                     rd_data_stream,
    input  elt_entry_t [Streams-1:0] rd_data,

    // Epoch window and port state, registered
    input logic        [EpochWidth-1:0] cur_epoch,
    input logic                         step_pending,
    input logic                         port_ok,
    input logic                         port_acquired,
    input elt_reason_e                  exclude_reason,

    // Last released record
    input logic         last_valid,
    input elt_capture_t last_key,

    // Port source
    output logic            succ_offer,
    output elt_merger_rec_t succ,
    input  logic            succ_take,
    input  logic            head_valid,
    input  logic            head_pop,
    output logic            frontier_valid,
    output elt_capture_t    frontier,
    output logic            gating,
    output logic            holding,
    output logic            succ_lost,

    output logic [1:0][EntryLossWidth:0] stream_lost,
    output logic                         lost_seen
);

  // Stream arrays are two wide in every build, and the RX entry stays empty without RX.
  // Each stream's row comes on its own wires, so registers that belong to one stream load
  // straight from them, and only the decoded fields pass through a stream select.
  logic       [1:0] fifo_valid;
  logic       [1:0] fifo_more;
  logic       [1:0] pop;
  logic             stream;
  elt_entry_t [1:0] row;

  assign fifo_valid[StreamTx] = rd_valid[StreamTx];
  assign fifo_more[StreamTx]  = rd_more[StreamTx];
  assign rd_pop[StreamTx]     = pop[StreamTx];
  assign row[StreamTx]        = rd_data[StreamTx];

  if (HasRx) begin : g_rx_fifo
    assign fifo_valid[StreamRx] = rd_valid[StreamRx];
    assign fifo_more[StreamRx]  = rd_more[StreamRx];
    assign rd_pop[StreamRx]     = pop[StreamRx];
    assign row[StreamRx]        = rd_data[StreamRx];
    assign stream               = rd_data_stream;
  end else begin : g_no_rx_fifo
    logic unused_stream;

    assign fifo_valid[StreamRx] = 1'b0;
    assign fifo_more[StreamRx]  = 1'b0;
    assign row[StreamRx]        = '0;
    assign stream               = 1'b0;
    assign unused_stream        = ^{rd_data_stream, pop[StreamRx]};
  end

  // Stream state
  logic            [1:0] head_valid_q;
  logic            [1:0] base_valid_q;
  logic            [1:0] guard_q;
  logic                  join_wait_q;
  logic            [1:0] restart_seen_q;
  elt_capture_t    [1:0] next_q;
  elt_tx_payload_t       tx_payload_q;
  elt_rx_payload_t       rx_payload_q;
  logic                  alternate_q;

  // Pre-merge
  logic                  open;
  logic                  hold;
  logic                  tx_first;
  logic            [1:0] head_take;
  logic            [1:0] head_live;
  logic            [1:0] head_drop;
  logic            [1:0] head_free;
  logic            [1:0] restart_waiting;
  elt_merger_rec_t [1:0] head;

  for (genvar s = 0; s < 2; s++) begin : g_head_state
    assign head_live[s]       = epoch_live(next_q[s].epoch, cur_epoch, step_pending);
    assign head_drop[s]       = head_valid_q[s] && (!head_live[s] || !open);
    assign head_free[s]       = !head_valid_q[s] || head_take[s] || head_drop[s];
    assign restart_waiting[s] = restart_seen_q[s] && open;
  end

  always_comb begin
    head[StreamTx]                = '0;
    head[StreamTx].kind           = elt_kind_e'({1'b0, tx_payload_q.kind});
    head[StreamTx].unlocked       = !tx_payload_q.locked;
    head[StreamTx].speculative    = tx_payload_q.speculative;
    head[StreamTx].two_step       = tx_payload_q.two_step;
    head[StreamTx].key            = next_q[StreamTx];
    head[StreamTx].payload        = tx_payload_q.frame_id;

    head[StreamRx]                = '0;
    head[StreamRx].kind           = KindRxPtp;
    head[StreamRx].unlocked       = !rx_payload_q.locked;
    head[StreamRx].key            = next_q[StreamRx];
    head[StreamRx].payload[31:28] = rx_payload_q.msg_type;
    head[StreamRx].payload[23:16] = rx_payload_q.domain;
    head[StreamRx].payload[15:0]  = rx_payload_q.sequence_id;
  end

  // Entry on the read data
  elt_entry_tag_e  entry_tag;
  logic            entry_live;
  logic            entry_behind;
  logic            entry_two_step;
  logic            entry_used;
  logic            entry_free;
  logic            entry_restart_open;
  logic            take_event;
  logic            hold_event;
  logic            drop_event;
  logic            take_mark;
  logic            take_loss;
  logic            next_load;
  elt_tx_payload_t entry_tx_payload;

  assign entry_tx_payload = elt_tx_payload_t'(row[StreamTx].payload[TxPayloadWidth-1:0]);
  assign entry_tag = row[stream].tag;
  assign entry_live = epoch_live(row[stream].capture.epoch, cur_epoch, step_pending);
  assign entry_two_step = stream == 1'(StreamTx) && entry_tx_payload.two_step;
  assign entry_used = rd_data_valid && !hold;
  assign entry_free = head_free[stream];
  assign entry_restart_open = entry_tag == TagRestart && open;

  // A watermark below the next time is read but not used, so that a stream's next time
  // never goes back. Without a base every live entry is used, because the old next time
  // may be restarted local time, which does not compare with PHC time.
  logic [1:0] row_behind;

  for (genvar s = 0; s < 2; s++) begin : g_behind
    assign row_behind[s] = capture_before(row[s].capture, next_q[s]);
  end

  assign entry_behind = base_valid_q[stream] && entry_tag == TagMark && row_behind[stream];

  assign take_event = entry_used && entry_free && entry_tag == TagEvent && open &&
                      entry_live && base_valid_q[stream];
  assign drop_event = entry_used && entry_free && entry_tag == TagEvent && !take_event &&
                      !hold_event;
  assign take_mark = entry_used && entry_free && !entry_restart_open &&
                     (entry_tag == TagMark || entry_tag == TagRestart);
  assign take_loss = entry_used && entry_tag == TagLoss;

  assign next_load = entry_live && (take_event || drop_event || hold_event ||
                                    (take_mark && entry_tag == TagMark && !entry_behind));

  for (genvar s = 0; s < 2; s++) begin : g_pop
    assign pop[s] = stream == 1'(s) && (take_event || drop_event || take_mark || take_loss);
  end

  // Row requests. A stream whose head will be empty comes first, the two taking turns when
  // both are, and otherwise the stream the pre-merge takes first gets its next row ready.
  logic [1:0] useful;
  logic [1:0] needy;
  logic       pick_rx;

  for (genvar s = 0; s < 2; s++) begin : g_request
    logic filled;

    assign filled    = take_event && stream == 1'(s);
    assign useful[s] = (pop[s] ? fifo_more[s] : fifo_valid[s]) && !restart_waiting[s] && !hold;
    assign needy[s]  = useful[s] && head_free[s] && !filled;
  end

  always_comb begin
    if (needy[StreamTx] && needy[StreamRx]) begin
      pick_rx = alternate_q;
    end else if (needy[StreamTx] || needy[StreamRx]) begin
      pick_rx = needy[StreamRx];
    end else begin
      pick_rx = useful[StreamRx] && (!tx_first || !useful[StreamTx]);
    end
  end

  assign rd_req        = useful[StreamTx] || useful[StreamRx];
  assign rd_req_stream = pick_rx;

  // Stream bases. A closed port that is not acquired drops them, and so does a restart,
  // so an old life's time or the restart's local time never stands as the frontier of an
  // open port. A base is taken again from the first live entry used while the port is
  // acquired. After a restart the stream is also guarded until its FIFO has been seen empty
  // while the port was acquired, because entries written before the port-only step carry
  // local time. Acquisition follows that step by the marker's crossing and the error
  // sequence, longer than such an entry takes to show in the FIFO.
  logic [1:0] base_drop;
  logic [1:0] base_set;
  logic       unbased;

  for (genvar s = 0; s < 2; s++) begin : g_base
    assign base_drop[s] = !open && (!port_acquired ||
                                    (take_mark && entry_tag == TagRestart && stream == 1'(s)));
    assign base_set[s] = next_load && stream == 1'(s) && port_acquired && !guard_q[s] &&
                         !base_valid_q[s];
  end

  assign unbased = !base_valid_q[StreamTx] || (HasRx && !base_valid_q[StreamRx]);

  // A live event that comes while the port is about to be included waits in its FIFO
  // rather than being dropped, until the pre-merge has seen both bases, so that an event
  // stamped after the acquisition is logged.
  assign hold_event = entry_used && entry_free && entry_tag == TagEvent && entry_live &&
                      !open && port_ok && !step_pending && !guard_q[stream] &&
                      (unbased || join_wait_q);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q   <= '0;
      base_valid_q   <= '0;
      guard_q        <= '0;
      join_wait_q    <= 1'b0;
      restart_seen_q <= '0;
      alternate_q    <= 1'b0;
    end else begin
      if (needy[StreamTx] && needy[StreamRx]) begin
        alternate_q <= !alternate_q;
      end

      join_wait_q <= base_set != '0 && !open;

      for (int s = 0; s < 2; s++) begin
        if (take_event && stream == 1'(s)) begin
          head_valid_q[s] <= 1'b1;
        end else if (head_free[s]) begin
          head_valid_q[s] <= 1'b0;
        end

        if (base_drop[s]) begin
          base_valid_q[s] <= 1'b0;
        end else if (base_set[s]) begin
          base_valid_q[s] <= 1'b1;
        end

        if (take_mark && entry_tag == TagRestart && stream == 1'(s)) begin
          guard_q[s] <= 1'b1;
        end else if (port_acquired && !fifo_valid[s]) begin
          guard_q[s] <= 1'b0;
        end

        if (pop[s]) begin
          restart_seen_q[s] <= 1'b0;
        end else if (rd_data_valid && stream == 1'(s) && entry_restart_open) begin
          restart_seen_q[s] <= 1'b1;
        end
      end
    end
  end

  // Next times and head payloads behind clock gates, with no reset: the valid bits
  // cover them
  for (genvar s = 0; s < Streams; s++) begin : g_next
    logic         next_clk;
    elt_capture_t next_stream_q;

    elt_clock_gate u_next_gate (
        .clk        (clk),
        .enable     (next_load && stream == 1'(s)),
        .test_enable(1'b0),
        .gated_clk  (next_clk)
    );

    always_ff @(posedge next_clk) begin
      next_stream_q <= row[s].capture;
    end

    assign next_q[s] = next_stream_q;
  end

  if (!HasRx) begin : g_no_rx_next
    assign next_q[StreamRx] = '0;
  end

  logic tx_payload_clk;

  elt_clock_gate u_tx_payload_gate (
      .clk        (clk),
      .enable     (take_event && stream == 1'(StreamTx)),
      .test_enable(1'b0),
      .gated_clk  (tx_payload_clk)
  );

  always_ff @(posedge tx_payload_clk) begin
    tx_payload_q <= entry_tx_payload;
  end

  // A build without RX gets no RX head registers. Their clock gate would
  // never open, and synthesis keeps such registers with an undriven clock.
  if (HasRx) begin : g_rx_payload
    logic rx_payload_clk;

    elt_clock_gate u_rx_payload_gate (
        .clk        (clk),
        .enable     (take_event && stream == 1'(StreamRx)),
        .test_enable(1'b0),
        .gated_clk  (rx_payload_clk)
    );

    always_ff @(posedge rx_payload_clk) begin
      rx_payload_q <= elt_rx_payload_t'(row[StreamRx].payload[RxPayloadWidth-1:0]);
    end
  end else begin : g_no_rx_payload
    assign rx_payload_q = '0;
  end

  // Losses seen by each stream. A two-step capture is dropped without a count, because
  // it was never going to the log and the gap records count log records only. The terms
  // are registered before they are added up, which keeps the read path out of the
  // output's loss adder. The loss count is a data register, qualified by its flag.
  logic                      loss_take_q;
  logic                      loss_stream_q;
  logic                      entry_lost_q;
  logic [               1:0] head_lost_q;
  logic [EntryLossWidth-1:0] loss_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_take_q   <= 1'b0;
      loss_stream_q <= 1'b0;
      entry_lost_q  <= 1'b0;
      head_lost_q   <= '0;
    end else begin
      loss_take_q   <= take_loss;
      loss_stream_q <= stream;
      entry_lost_q  <= drop_event && !entry_two_step;
      for (int s = 0; s < 2; s++) begin
        head_lost_q[s] <= head_drop[s] && !head[s].two_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    loss_count_q <= row[stream].capture[EntryLossWidth-1:0];
  end

  for (genvar s = 0; s < 2; s++) begin : g_lost
    logic here;

    assign here = loss_stream_q == 1'(s);
    assign stream_lost[s] =
        (loss_take_q && here ? {1'b0, loss_count_q} : '0) +
        (EntryLossWidth + 1)'(head_lost_q[s]) +
        (EntryLossWidth + 1)'(entry_lost_q && here);
  end

  assign lost_seen = loss_take_q || entry_lost_q || head_lost_q != '0;

  // Port source
  elt_merger_premerge #(
      .HasRx(HasRx)
  ) u_premerge (
      .clk               (clk),
      .rst_n             (rst_n),
      .tx_fifo_valid     (fifo_valid[StreamTx]),
      .tx_restart_waiting(restart_waiting[StreamTx]),
      .tx_head_valid     (head_valid_q[StreamTx]),
      .tx_head_live      (head_live[StreamTx]),
      .tx_head           (head[StreamTx]),
      .tx_frontier_valid (base_valid_q[StreamTx]),
      .tx_frontier       (next_q[StreamTx]),
      .tx_take           (head_take[StreamTx]),
      .rx_fifo_valid     (fifo_valid[StreamRx]),
      .rx_restart_waiting(restart_waiting[StreamRx]),
      .rx_head_valid     (head_valid_q[StreamRx]),
      .rx_head_live      (head_live[StreamRx]),
      .rx_head           (head[StreamRx]),
      .rx_frontier_valid (base_valid_q[StreamRx]),
      .rx_frontier       (next_q[StreamRx]),
      .rx_take           (head_take[StreamRx]),
      .open              (open),
      .hold              (hold),
      .tx_first          (tx_first),
      .port_ok           (port_ok),
      .port_acquired     (port_acquired),
      .exclude_reason    (exclude_reason),
      .step_pending      (step_pending),
      .last_valid        (last_valid),
      .last_key          (last_key),
      .succ_offer        (succ_offer),
      .succ              (succ),
      .succ_take         (succ_take),
      .head_valid        (head_valid),
      .head_pop          (head_pop),
      .frontier_valid    (frontier_valid),
      .frontier          (frontier),
      .gating            (gating),
      .holding           (holding),
      .succ_lost         (succ_lost)
  );

`ifndef SYNTHESIS
  // Handshakes
  a_pop_needs_data :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> rd_data_valid);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> !$isunknown(entry_tag));

  for (genvar s = 0; s < 2; s++) begin : g_check
    a_head_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_take[s] |-> head_valid_q[s] && head_live[s]);

    a_head_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_q[s] && !head_free[s] |=> head_valid_q[s] && $stable(
        head[s]
    ));

    a_restart_kept_open :
    assert property (@(posedge clk) disable iff (!rst_n) restart_waiting[s] |-> !pop[s]);

    // A restart is read long before the port can be acquired again, so an open port always
    // has its bases
    a_restart_not_acquired :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_mark && entry_tag == TagRestart && stream == 1'(s) |-> !port_acquired);

    if (s == StreamTx || HasRx) begin : g_open_base
      a_open_has_base :
      assert property (@(posedge clk) disable iff (!rst_n) open |-> base_valid_q[s]);
    end

    // Within an epoch the next time of an open stream only moves forward, and it never
    // moves into a dead epoch
    a_next_not_back :
    assert property (@(posedge clk) disable iff (!rst_n) open && base_valid_q[s] && $past(
        open && base_valid_q[s]
    ) && next_q[s].epoch == $past(
        next_q[s].epoch
    ) |-> !capture_before(
        next_q[s], $past(next_q[s])
    ));

    a_next_live :
    assert property (@(posedge clk) disable iff (!rst_n) open && base_valid_q[s] && $past(
        open && base_valid_q[s]
    ) && next_q[s] != $past(
        next_q[s]
    ) |-> epoch_live(
        next_q[s].epoch, $past(cur_epoch), $past(step_pending)
    ));
  end
`endif

endmodule
