// Port properties of the merger: release order and conservation of events
//
// Records are taken from log_rec as the log buffer accepts them and decoded
// from their own bytes, so an 8-byte record is placed by its delta from the
// record before it. Within one epoch no record may be below the previous one.
// Every event offered, two-step captures aside, leaves at most once,
// as a record or counted in lost_count, so the sum of the two can never pass
// the events offered. Events are counted whatever event_rst_n is, because the
// writer takes events for two port cycles into a port reset. That none is
// lost is left to the benches' scoreboards, which know which events were
// still in flight when a test ends.
module elt_merger_props
  import elt_pkg::*;
#(
    parameter int unsigned NumPorts = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic          [NumPorts-1:0]      port_clk,
    input logic          [NumPorts-1:0]      event_rst_n,
    input elt_tx_event_t [NumPorts-1:0][1:0] tx_event,
    input elt_rx_event_t [NumPorts-1:0]      rx_event,
    input elt_log_rec_t                      log_rec,
    input logic                              log_ready,
    input elt_ts_cpl_t                       ts_cpl,
    input logic          [        31:0]      lost_count
);
  localparam longint FinePerSecond = 64'd16_000_000_000;
  localparam longint SecondsMask = 64'h0000_FFFF_FFFF_FFFF;
  localparam longint SecondsHalf = 64'h0000_8000_0000_0000;

  // Records as the log takes them
  logic          taken;
  logic   [ 2:0] kind;
  logic          long_record;
  logic   [ 3:0] epoch;
  longint        seconds;
  longint        fine;
  logic          have_last;
  logic   [ 3:0] last_epoch;
  longint        last_seconds;
  longint        last_fine;
  logic   [15:0] epoch_seen;
  longint        epoch_seconds [16];
  longint        epoch_fine    [16];
  logic          in_order;
  longint        seconds_ahead;

  assign taken = log_rec.valid && log_ready;
  assign kind = log_rec.data[2:0];
  assign long_record = log_rec.data[3];

  always_comb begin
    if (long_record) begin
      epoch   = log_rec.data[11:8];
      seconds = longint'({log_rec.data[31:16], log_rec.data[63:32]});
      fine    = longint'(log_rec.data[93:64]) * 16 + longint'(log_rec.data[15:12]);
    end else begin
      epoch   = last_epoch;
      seconds = last_seconds;
      fine    = last_fine + longint'(log_rec.data[31:8]);
      if (fine >= FinePerSecond) begin
        fine    = fine - FinePerSecond;
        seconds = (seconds + 1) & SecondsMask;
      end
    end

    // Seconds compared modulo the 48-bit wrap
    seconds_ahead = (seconds - epoch_seconds[epoch]) & SecondsMask;
    if (seconds_ahead >= SecondsHalf) seconds_ahead = seconds_ahead - (SecondsMask + 1);
    in_order = !epoch_seen[epoch] || seconds_ahead > 0 ||
        (seconds_ahead == 0 && fine >= epoch_fine[epoch]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last  <= 1'b0;
      epoch_seen <= '0;
    end else if (taken) begin
      have_last              <= 1'b1;
      epoch_seen[epoch]      <= 1'b1;
      // An epoch 8 away is dead, so its number is free for the epoch that
      // reuses it after the 4-bit wrap
      epoch_seen[epoch+4'd8] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (taken) begin
      last_epoch           <= epoch;
      last_seconds         <= seconds;
      last_fine            <= fine;
      epoch_seconds[epoch] <= seconds;
      epoch_fine[epoch]    <= fine;
    end
  end

  // Events taken by the writers, and what left the merger
  longint events_in       [NumPorts];
  longint two_step_in     [NumPorts];
  longint events_total;
  longint two_step_total;
  longint records_out;
  longint completions_out;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always_ff @(posedge port_clk[p] or negedge rst_n) begin
      if (!rst_n) begin
        events_in[p]   <= 0;
        two_step_in[p] <= 0;
      end else begin
        events_in[p] <= events_in[p] +
            (tx_event[p][0].valid && !tx_event[p][0].two_step) +
            (tx_event[p][1].valid && !tx_event[p][1].two_step) + rx_event[p].valid;
        two_step_in[p] <= two_step_in[p] + (tx_event[p][0].valid && tx_event[p][0].two_step) +
            (tx_event[p][1].valid && tx_event[p][1].two_step);
      end
    end
  end

  always_comb begin
    events_total   = 0;
    two_step_total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      events_total += events_in[p];
      two_step_total += two_step_in[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_out     <= 0;
      completions_out <= 0;
    end else begin
      if (taken && kind <= 3'd3) records_out <= records_out + 1;
      if (ts_cpl.valid) completions_out <= completions_out + 1;
    end
  end

  // A random start state is only cleared by a reset, so nothing is checked
  // before a clock edge has seen the reset
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) taken && have_last |-> in_order);
  // Events offered around a core reset in mid-traffic may be counted as lost
  // after it, so the count is compared only up to the second reset
  int releases;
  always @(posedge rst_n) releases++;

  a_nothing_duplicated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || releases > 1)
                   lost_count == '1 || records_out + longint'(lost_count) <= events_total);
  a_completions_not_duplicated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) completions_out <= two_step_total);

endmodule
