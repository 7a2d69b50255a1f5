// Proof harness of the pre-merge: one port with TX and RX, keys drawn from four bits
`include "fv_clocked_inputs.svh"

module fv_merger_premerge
  import elt_pkg::*;
  import elt_merger_pkg::*;
  import fv_merger_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      fifo_valid,
    input logic [1:0]      restart_waiting,
    input logic [1:0]      head_valid,
    input logic [1:0]      head_live,
    input logic [1:0][3:0] head_code,
    input logic [1:0]      head_data,
    input logic [1:0]      stream_frontier_valid,
    input logic [1:0][3:0] stream_frontier_code,
    input logic            port_ok,
    input logic            port_acquired,
    input logic            port_timeout,
    input logic            step_pending,
    input logic            last_valid,
    input logic [3:0]      last_code,
    input logic            release_pop
);
  localparam int unsigned Tx = 0;
  localparam int unsigned Rx = 1;

  elt_merger_rec_t [1:0] head;
  elt_capture_t    [1:0] stream_frontier;
  elt_capture_t          last_key;
  elt_reason_e           exclude_reason;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      head[s]            = '0;
      head[s].kind       = (s == Tx) ? KindTxSof : KindRxPtp;
      head[s].key        = code_key(head_code[s]);
      head[s].payload    = PayloadWidth'(head_data[s]);
      stream_frontier[s] = code_key(stream_frontier_code[s]);
    end
    last_key       = code_key(last_code);
    exclude_reason = port_timeout ? ReasonTimeout : ReasonAcquired;
  end

  logic            [1:0] take;
  logic                  open;
  logic                  hold;
  logic                  succ_offer;
  elt_merger_rec_t       succ;
  logic                  succ_take;
  logic                  port_head_valid;
  logic                  port_head_pop;
  logic                  frontier_valid;
  elt_capture_t          frontier;
  logic                  gating;
  logic                  succ_lost;

  elt_merger_premerge #(
      .HasRx       (1'b1),
      .SettleCycles(2),
      .DrainCycles (3),
      .LateCycles  (1)
  ) u_premerge (
      .clk               (clk),
      .rst_n             (rst_n),
      .tx_fifo_valid     (fifo_valid[Tx]),
      .tx_restart_waiting(restart_waiting[Tx]),
      .tx_head_valid     (head_valid[Tx]),
      .tx_head_live      (head_live[Tx]),
      .tx_head           (head[Tx]),
      .tx_frontier_valid (stream_frontier_valid[Tx]),
      .tx_frontier       (stream_frontier[Tx]),
      .tx_take           (take[Tx]),
      .rx_fifo_valid     (fifo_valid[Rx]),
      .rx_restart_waiting(restart_waiting[Rx]),
      .rx_head_valid     (head_valid[Rx]),
      .rx_head_live      (head_live[Rx]),
      .rx_head           (head[Rx]),
      .rx_frontier_valid (stream_frontier_valid[Rx]),
      .rx_frontier       (stream_frontier[Rx]),
      .rx_take           (take[Rx]),
      .open              (open),
      .hold              (hold),
      .port_ok           (port_ok),
      .port_acquired     (port_acquired),
      .exclude_reason    (exclude_reason),
      .step_pending      (step_pending),
      .last_valid        (last_valid),
      .last_key          (last_key),
      .succ_offer        (succ_offer),
      .succ              (succ),
      .succ_take         (succ_take),
      .head_valid        (port_head_valid),
      .head_pop          (port_head_pop),
      .frontier_valid    (frontier_valid),
      .frontier          (frontier),
      .gating            (gating),
      .succ_lost         (succ_lost)
  );

  // Port head in the release matrix: renewed when it pops or is empty, as the matrix does
  logic            port_head_valid_q;
  elt_merger_rec_t port_head_q;

  assign port_head_valid = port_head_valid_q;
  assign port_head_pop   = release_pop && port_head_valid_q;
  assign succ_take       = succ_offer && (port_head_pop || !port_head_valid_q);

  // Keys the output has kept: every record released two or more cycles ago, until the
  // output drops its last key as too old
  logic         popped_valid_q;
  elt_capture_t popped_key_q;
  logic         kept_valid_q;
  elt_capture_t kept_key_q;
  logic         last_valid_q;
  elt_capture_t last_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_head_valid_q <= 1'b0;
      port_head_q       <= '0;
      popped_valid_q    <= 1'b0;
      popped_key_q      <= '0;
      kept_valid_q      <= 1'b0;
      kept_key_q        <= '0;
    end else begin
      if (succ_take) begin
        port_head_valid_q <= 1'b1;
        port_head_q       <= succ;
      end else if (port_head_pop) begin
        port_head_valid_q <= 1'b0;
      end
      popped_valid_q <= port_head_pop && !port_head_q.at_last;
      popped_key_q   <= port_head_q.key;
      if (popped_valid_q && !(kept_valid_q && key_before(popped_key_q, kept_key_q))) begin
        kept_valid_q <= 1'b1;
        kept_key_q   <= popped_key_q;
      end else if (last_valid_q && !last_valid) begin
        kept_valid_q <= 1'b0;
      end
    end
  end

  // Streams as the readers present them: the frontier stays valid while the port is open
  // or acquired and is valid under a head, a head holds until it is taken or dropped, and
  // the next possible time of a stream never falls while the port gates or the stream
  // still drains after the close (a new port life starts only while the port is excluded).
  // Whether a stream still drains is read from the pre-merge itself. As in the merger, a
  // port is ok only while it is acquired.
  logic [1:0] undrained;

  assign undrained = {u_premerge.rx_undrained, u_premerge.tx_undrained};

  elt_capture_t [1:0] next;
  logic         [1:0] next_valid;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      next[s]       = head_valid[s] ? head[s].key : stream_frontier[s];
      next_valid[s] = head_valid[s] || stream_frontier_valid[s];
    end
  end

  // The clock toggles in every step and inputs change only at its rising edge
  `FV_CLOCKED_INPUTS({fifo_valid, restart_waiting, head_valid, head_live, head_code, head_data,
                     stream_frontier_valid, stream_frontier_code, port_ok, port_acquired,
                     port_timeout, step_pending, last_valid, last_code, release_pop})

  // Stream and output state of the previous cycle
  logic            [1:0] frontier_valid_q;
  logic                  frontier_kept_q;
  logic            [1:0] head_valid_q;
  logic            [1:0] head_kept_q;
  elt_merger_rec_t [1:0] head_q;
  logic            [1:0] next_valid_q;
  elt_capture_t    [1:0] next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_valid_q <= '0;
      frontier_kept_q  <= 1'b0;
      head_valid_q     <= '0;
      head_kept_q      <= '0;
      head_q           <= '0;
      next_valid_q     <= '0;
      next_q           <= '0;
      last_valid_q     <= 1'b0;
      last_key_q       <= '0;
    end else begin
      frontier_valid_q <= stream_frontier_valid;
      frontier_kept_q  <= open || port_acquired;
      head_valid_q     <= head_valid;
      head_q           <= head;
      next_valid_q     <= next_valid;
      next_q           <= next;
      last_valid_q     <= last_valid;
      last_key_q       <= last_key;
      for (int s = 0; s < 2; s++) begin
        head_kept_q[s] <= head_valid[s] && !take[s] && head_live[s] && open;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        assume (!frontier_valid_q[s] || !frontier_kept_q || stream_frontier_valid[s]);
        assume (!head_valid[s] || stream_frontier_valid[s]);
        if (head_kept_q[s]) begin
          assume (head_valid[s] && head[s] == head_q[s]);
        end
        if ((gating || undrained[s]) && next_valid_q[s]) begin
          assume (next_valid[s] && !key_before(next[s], next_q[s]));
        end
      end
      assume (!port_ok || port_acquired);
      assume (!last_valid_q || last_valid || !popped_valid_q);
      if (last_valid_q && last_valid) assume (!key_before(last_key, last_key_q));
      if (kept_valid_q && !(last_valid_q && !last_valid)) begin
        assume (last_valid && !key_before(last_key, kept_key_q));
      end
    end
  end
endmodule
