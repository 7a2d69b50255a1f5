// Latency sample crossing of one port: a four-entry register file FIFO from
// the port clock into the core clock
//
// Both pointers are cleared by the core reset only, as for the event FIFOs,
// so a port reset never makes the two sides disagree. A sample that finds the
// FIFO full is counted on the port side, and the count is sent later as an
// entry of its own, in a cycle with room and no sample.
module elt_hist_crossing
  import elt_hist_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned LossWidth = 16
) (
    // Port side
    input logic             port_clk,
    input logic             ptr_rst_n,
    input elt_hist_sample_t sample,

    // Core side: data the cycle after rd_en
    input  logic            clk,
    input  logic            rst_n,
    input  logic            rd_en,
    output logic            not_empty,
    output elt_hist_entry_t rd_data
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = AddrWidth + 1;
  localparam int unsigned EntryWidth = $bits(elt_hist_entry_t);

  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Pointers
  ptr_t                            rd_bin_q;
  ptr_t                            rd_gray_q;

  // Write side
  ptr_t                            wr_bin_q;
  ptr_t                            wr_gray_q;
  ptr_t                            rd_gray_at_wr;
  logic                            full;
  logic                            write;
  logic            [LossWidth-1:0] loss_q;
  elt_hist_entry_t                 wr_entry;

  assign full = wr_gray_q == (rd_gray_at_wr ^ {2'b11, {(PtrWidth - 2) {1'b0}}});

  always_comb begin
    write    = 1'b0;
    wr_entry = sample.entry;
    if (sample.valid) begin
      write = !full;
    end else if (loss_q != '0) begin
      write          = !full;
      wr_entry.code  = HistLost;
      wr_entry.value = HistLatencyWidth'(loss_q);
    end
  end

  always_ff @(posedge port_clk or negedge ptr_rst_n) begin
    if (!ptr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      loss_q    <= '0;
    end else begin
      if (write) begin
        wr_bin_q  <= wr_bin_q + 1'b1;
        wr_gray_q <= bin_to_gray(wr_bin_q + 1'b1);
      end
      if (sample.valid && full) begin
        if (loss_q != '1) begin
          loss_q <= loss_q + 1'b1;
        end
      end else if (write && !sample.valid) begin
        loss_q <= '0;
      end
    end
  end

  elt_sync_bit #(
      .Width (PtrWidth),
      .Stages(2)
  ) u_rd_sync (
      .clk  (port_clk),
      .rst_n(ptr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_at_wr)
  );

  // Entries
  elt_regfile #(
      .Words(Depth),
      .Width(EntryWidth)
  ) u_entries (
      .wr_clk (port_clk),
      .wr_en  (write),
      .wr_addr(wr_bin_q[AddrWidth-1:0]),
      .wr_data(wr_entry),
      .wr_mask('1),
      .rd_clk (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_bin_q[AddrWidth-1:0]),
      .rd_data(rd_data)
  );

  // Read side
  ptr_t wr_gray_at_rd;

  elt_sync_bit #(
      .Width (PtrWidth),
      .Stages(2)
  ) u_wr_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_at_rd)
  );

  assign not_empty = rd_gray_q != wr_gray_at_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_en) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= bin_to_gray(rd_bin_q + 1'b1);
    end
  end

`ifndef SYNTHESIS
  if (Depth < 4 || (1 << AddrWidth) != Depth) begin : g_bad_depth
    $error("elt_hist_crossing needs a power-of-two depth of at least 4");
  end

  if (LossWidth > HistLatencyWidth) begin : g_bad_loss
    $error("loss count wider than an entry's value");
  end

  a_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> not_empty)
  else $error("latency crossing read while empty");

  a_write_not_full :
  assert property (@(posedge port_clk) disable iff (!ptr_rst_n) write |-> !full)
  else $error("latency crossing written while full");

  // From a random start the pointer reset is only known once a clock edge
  // has seen it, so the step check waits for that
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge port_clk) begin
    if (!ptr_rst_n) reset_seen <= 1'b1;
  end

  a_gray_one_bit :
  assert property (@(posedge port_clk) disable iff (!ptr_rst_n || !reset_seen) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("latency crossing write pointer moved by more than one Gray step");

  a_loss_sent_whole :
  assert property (@(posedge port_clk) disable iff (!ptr_rst_n)
    write && wr_entry.code == HistLost |-> wr_entry.value != '0)
  else $error("empty loss entry written");
`endif

endmodule
