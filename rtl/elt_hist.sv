// Latency histograms: per-port bins and statistics in two banks of register
// files
//
// One entry a core cycle is taken from the four port crossings in turn, its
// bin found in two stages, and its rows in the active bank updated by read,
// add and write. The write of one entry meets the read of the next at the
// same edge, so the row just written is kept and forwarded. The frozen bank's
// read port belongs to the host, and its write port to the background clear.
module elt_hist
  import elt_pkg::*;
  import elt_hist_pkg::*;
#(
    parameter elt_cfg_t Cfg = ExtendedCfg,
    parameter type apb_req_t = elt_apb_req_t
) (
    input logic clk,
    input logic rst_n,

    // Samples (port clocks)
    input logic             [Cfg.NumPorts-1:0] port_clk,
    input elt_hist_sample_t [Cfg.NumPorts-1:0] hist_sample,

    // Register window
    input  apb_req_t                    apb_req,
    input  logic                        apb_ready,
    output logic     [ApbDataWidth-1:0] read_value,
    output logic                        read_hit,
    output logic                        irq
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned Banks = 2;
  localparam int unsigned LatWidth = HistLatencyWidth;

  // Statistics row: count (or a cause counter), minimum, maximum and sum
  localparam int unsigned CountLsb = 0;
  localparam int unsigned MinLsb = CountLsb + HistCountWidth;
  localparam int unsigned MaxLsb = MinLsb + LatWidth;
  localparam int unsigned SumLsb = MaxLsb + LatWidth;
  localparam int unsigned StatWidth = SumLsb + HistSumWidth;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned StatRowWidth = HistPortWidth + SlotWidth;
  localparam int unsigned StatRows = 1 << StatRowWidth;

  // Bin rows hold two bins
  localparam int unsigned BinRowWidth = HistPortWidth + HistBinWidth - 1;
  localparam int unsigned BinRows = 1 << BinRowWidth;
  localparam int unsigned BinPairWidth = 2 * HistCountWidth;

  // The clear walks every bin row and, in its first rows, every statistics row
  localparam int unsigned ClearWidth = BinRowWidth + 1;

  localparam logic [HistBinWidth-1:0] OverflowBin = '1;

  typedef logic [StatRowWidth-1:0] stat_row_t;
  typedef logic [BinRowWidth-1:0] bin_row_t;
  typedef logic [StatWidth-1:0] stat_t;
  typedef logic [BinPairWidth-1:0] bin_pair_t;
  typedef logic [HistCountWidth-1:0] count_t;

  // Saturating add of a latency-wide amount. The carry out of the low part
  // and an all-ones check of the high part give the saturation early, so it
  // does not wait for the whole carry chain.
  function automatic count_t add_saturate(count_t value, logic [LatWidth-1:0] amount);
    logic [LatWidth:0] low;
    low = {1'b0, value[LatWidth-1:0]} + {1'b0, amount};
    if (low[LatWidth] && &value[HistCountWidth-1:LatWidth]) begin
      return '1;
    end
    return {value[HistCountWidth-1:LatWidth] + low[LatWidth], low[LatWidth-1:0]};
  endfunction

  // Register slice
  logic                                                  enable;
  logic           [    NumPorts-1:0][      LatWidth-1:0] base;
  logic           [    NumPorts-1:0][HistShiftWidth-1:0] shift;
  logic                                                  swap_cmd;
  logic                                                  clear_cmd;
  logic                                                  active_q;
  logic                                                  clearing_q;
  logic                                                  ready_q;
  logic                                                  init_q;
  logic           [             7:0]                     init_dropped_q;
  logic                                                  swap_refused;
  logic                                                  swap_done;
  logic                                                  clear_done;
  elt_hist_addr_t                                        host_addr;
  elt_hist_addr_t                                        host_addr_next;
  logic           [ApbDataWidth-1:0]                     host_word;

  elt_hist_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req       (apb_req),
      .apb_ready     (apb_ready),
      .read_value    (read_value),
      .read_hit      (read_hit),
      .irq           (irq),
      .enable        (enable),
      .base          (base),
      .shift         (shift),
      .swap_cmd      (swap_cmd),
      .clear_cmd     (clear_cmd),
      .active        (active_q),
      .clearing      (clearing_q),
      .ready         (ready_q),
      .init          (init_q),
      .init_dropped  (init_dropped_q),
      .swap_refused  (swap_refused),
      .swap_done     (swap_done),
      .clear_done    (clear_done),
      .host_addr     (host_addr),
      .host_addr_next(host_addr_next),
      .host_word     (host_word)
  );

  // Port crossings
  logic            [NumPorts-1:0] not_empty;
  logic            [NumPorts-1:0] take;
  elt_hist_entry_t [NumPorts-1:0] crossing_data;

  for (genvar p = 0; p < NumPorts; p++) begin : g_crossing
    logic ptr_rst_n;

    elt_sync_reset u_ptr_reset (
        .clk      (port_clk[p]),
        .rst_n_in (rst_n),
        .rst_n_out(ptr_rst_n)
    );

    elt_hist_crossing u_crossing (
        .port_clk (port_clk[p]),
        .ptr_rst_n(ptr_rst_n),
        .sample   (hist_sample[p]),
        .clk      (clk),
        .rst_n    (rst_n),
        .rd_en    (take[p]),
        .not_empty(not_empty[p]),
        .rd_data  (crossing_data[p])
    );
  end

  // Round-robin take, one entry a cycle
  logic [HistPortWidth-1:0] last_q;
  logic [HistPortWidth-1:0] grant;
  logic                     granted;

  always_comb begin
    grant   = last_q;
    granted = 1'b0;
    for (int unsigned i = 1; i <= NumPorts; i++) begin
      logic [HistPortWidth:0] candidate;
      candidate = (HistPortWidth + 1)'(last_q) + (HistPortWidth + 1)'(i);
      if (candidate >= (HistPortWidth + 1)'(NumPorts)) begin
        candidate = candidate - (HistPortWidth + 1)'(NumPorts);
      end
      if (!granted && not_empty[candidate[HistPortWidth-1:0]]) begin
        granted = 1'b1;
        grant   = candidate[HistPortWidth-1:0];
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_take
    assign take[p] = granted && grant == HistPortWidth'(p);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (granted) begin
      last_q <= grant;
    end
  end

  // Fetch: the entry arrives, and its offset from the port's base is formed
  logic                                fetch_valid_q;
  logic            [HistPortWidth-1:0] fetch_port_q;
  elt_hist_entry_t                     fetched;
  logic            [       LatWidth:0] offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= granted;
    end
  end

  always_ff @(posedge clk) begin
    fetch_port_q <= grant;
  end

  assign fetched = crossing_data[fetch_port_q];
  assign offset  = {1'b0, fetched.value} - {1'b0, base[fetch_port_q]};

  // Entries taken during the reset clear are counted, not binned
  logic [8:0] dropped_sum;

  assign dropped_sum = {1'b0, init_dropped_q} +
      ((fetched.code == HistLost) ? 9'(fetched.value) : 9'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_dropped_q <= '0;
    end else if (fetch_valid_q && enable && init_q) begin
      if (dropped_sum[8] || |fetched.value[LatWidth-1:8] && fetched.code == HistLost) begin
        init_dropped_q <= '1;
      end else begin
        init_dropped_q <= dropped_sum[7:0];
      end
    end
  end

  // Bin stage
  logic                               bin_valid_q;
  logic           [HistPortWidth-1:0] bin_port_q;
  elt_hist_code_e                     bin_code_q;
  logic           [     LatWidth-1:0] bin_value_q;
  logic           [     LatWidth-1:0] bin_offset_q;
  logic                               bin_below_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= fetch_valid_q && enable && !init_q;
    end
  end

  always_ff @(posedge clk) begin
    bin_port_q   <= fetch_port_q;
    bin_code_q   <= fetched.code;
    bin_value_q  <= fetched.value;
    bin_offset_q <= offset[LatWidth-1:0];
    bin_below_q  <= offset[LatWidth];
  end

  logic      [    LatWidth-1:0] steps;
  logic      [HistBinWidth-1:0] bin;
  logic                         binned;
  stat_row_t                    stat_row;
  bin_row_t                     bin_row;

  assign steps  = bin_offset_q >> shift[bin_port_q];
  assign binned = bin_code_q == HistBinned;

  always_comb begin
    if (bin_value_q == HistLatencyMax) begin
      bin = OverflowBin;
    end else if (bin_below_q) begin
      bin = '0;
    end else if (|steps[LatWidth-1:HistBinWidth] || &steps[HistBinWidth-1:1]) begin
      bin = OverflowBin;
    end else begin
      bin = steps[HistBinWidth-1:0] + 1'b1;
    end
  end

  assign stat_row = {bin_port_q, SlotWidth'(bin_code_q)};
  assign bin_row  = {bin_port_q, bin[HistBinWidth-1:1]};

  // A swap steers the entry in the bin stage to the new bank already, so the
  // old bank's last update is written a cycle before the host can read it
  logic                     active_next;

  // Update stage: the rows read for the entry, or the rows just written
  logic                     update_valid_q;
  logic                     update_bank_q;
  logic                     update_binned_q;
  logic                     update_lost_q;
  logic                     update_half_q;
  stat_row_t                update_stat_row_q;
  bin_row_t                 update_bin_row_q;
  logic      [LatWidth-1:0] update_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= bin_valid_q;
    end
  end

  // The entry in the update stage is the one whose rows are written at the
  // edge this entry's rows are read, so the match is decided here and the
  // update stage only selects
  logic stat_forward_q;
  logic bin_forward_q;
  logic same_bank;

  assign same_bank = update_valid_q && update_bank_q == active_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_forward_q <= 1'b0;
      bin_forward_q  <= 1'b0;
    end else begin
      stat_forward_q <= same_bank && update_stat_row_q == stat_row;
      bin_forward_q  <= same_bank && update_binned_q && update_bin_row_q == bin_row;
    end
  end

  always_ff @(posedge clk) begin
    update_bank_q     <= active_next;
    update_binned_q   <= binned;
    update_lost_q     <= bin_code_q == HistLost;
    update_half_q     <= bin[0];
    update_stat_row_q <= stat_row;
    update_bin_row_q  <= bin_row;
    update_value_q    <= bin_value_q;
  end

  stat_t     [Banks-1:0] stat_read;
  bin_pair_t [Banks-1:0] bin_read;
  stat_t                 written_stat_q;
  bin_pair_t             written_bin_q;
  stat_t                 stat_old;
  bin_pair_t             bin_old;

  assign stat_old = stat_forward_q ? written_stat_q : stat_read[update_bank_q];
  assign bin_old  = bin_forward_q ? written_bin_q : bin_read[update_bank_q];

  // New rows
  count_t                       old_count;
  logic      [    LatWidth-1:0] old_min;
  logic      [    LatWidth-1:0] old_max;
  logic      [HistSumWidth-1:0] sum_total;
  stat_t                        stat_new;
  bin_pair_t                    bin_new;

  assign old_count = stat_old[CountLsb+:HistCountWidth];
  assign old_min   = stat_old[MinLsb+:LatWidth];
  assign old_max   = stat_old[MaxLsb+:LatWidth];
  // The sum saturates the same way as the counters
  logic [LatWidth:0] sum_low;
  logic              sum_full;

  assign sum_low = {1'b0, stat_old[SumLsb+:LatWidth]} + {1'b0, update_value_q};
  assign sum_full = sum_low[LatWidth] && &stat_old[SumLsb+LatWidth+:HistSumWidth-LatWidth];
  assign sum_total = {
    stat_old[SumLsb+LatWidth+:HistSumWidth-LatWidth] + sum_low[LatWidth], sum_low[LatWidth-1:0]
  };

  always_comb begin
    stat_new = stat_old;
    stat_new[CountLsb+:HistCountWidth] =
        add_saturate(old_count, update_lost_q ? update_value_q : LatWidth'(1));
    if (update_binned_q) begin
      if (old_count == '0 || update_value_q < old_min) begin
        stat_new[MinLsb+:LatWidth] = update_value_q;
      end
      if (old_count == '0 || update_value_q > old_max) begin
        stat_new[MaxLsb+:LatWidth] = update_value_q;
      end
      stat_new[SumLsb+:HistSumWidth] = sum_full ? '1 : sum_total[HistSumWidth-1:0];
    end
  end

  always_comb begin
    bin_new = bin_old;
    bin_new[update_half_q*HistCountWidth+:HistCountWidth] =
        add_saturate(bin_old[update_half_q*HistCountWidth+:HistCountWidth], LatWidth'(1));
  end

  always_ff @(posedge clk) begin
    written_stat_q <= stat_new;
    written_bin_q  <= bin_new;
  end

  // Bank control
  logic [ClearWidth-1:0] clear_count_q;
  logic                  clear_last;
  logic                  swap_accept;

  // The clear shares the write data path with the updates, so it writes a
  // row only in a cycle without an update
  logic                  clear_write;

  assign clear_last  = clear_count_q[ClearWidth-1];
  assign clear_write = clearing_q && !clear_last && !update_valid_q;
  assign swap_accept = swap_cmd && !clear_cmd && !clearing_q && ready_q;
  assign active_next = swap_accept ? !active_q : active_q;
  assign swap_refused = swap_cmd && !swap_accept;
  assign swap_done    = swap_accept;
  assign clear_done   = clearing_q && clear_last && !init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      clearing_q    <= 1'b1;
      init_q        <= 1'b1;
      ready_q       <= 1'b0;
      clear_count_q <= '0;
    end else begin
      if (clearing_q) begin
        if (clear_last) begin
          clearing_q <= 1'b0;
          init_q     <= 1'b0;
          ready_q    <= 1'b1;
        end else if (clear_write) begin
          clear_count_q <= clear_count_q + 1'b1;
        end
      end else if (clear_cmd) begin
        clearing_q    <= 1'b1;
        ready_q       <= 1'b0;
        clear_count_q <= '0;
      end
      if (swap_accept) begin
        active_q <= !active_q;
        ready_q  <= 1'b0;
      end
    end
  end

  // Banks
  stat_row_t host_stat_row;
  bin_row_t  host_bin_row;

  assign host_bin_row = {host_addr_next.port, host_addr_next.index[HistBinWidth-1:1]};
  assign host_stat_row = {
    host_addr_next.port,
    host_addr_next.index >= HistIndexFirstCause ?
        SlotWidth'(host_addr_next.index - (HistIndexFirstCause - 1'b1)) : SlotWidth'(0)
  };

  stat_row_t stat_write_row;
  bin_row_t  bin_write_row;
  stat_t     stat_write;
  bin_pair_t bin_write;

  assign stat_write_row = clear_write ? clear_count_q[StatRowWidth-1:0] : update_stat_row_q;
  assign bin_write_row  = clear_write ? clear_count_q[BinRowWidth-1:0] : update_bin_row_q;
  assign stat_write     = clear_write ? '0 : stat_new;
  assign bin_write      = clear_write ? '0 : bin_new;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic clear_here;
    logic update_here;
    logic read_here;

    assign clear_here  = clear_write && (init_q || active_q != b);
    assign update_here = update_valid_q && update_bank_q == b;
    assign read_here   = active_next == b;

    elt_regfile #(
        .Words(StatRows),
        .Width(StatWidth)
    ) u_stats (
        .wr_clk (clk),
        .wr_en  ((clear_here && clear_count_q < ClearWidth'(StatRows)) || update_here),
        .wr_addr(stat_write_row),
        .wr_data(stat_write),
        .wr_mask('1),
        .rd_clk (clk),
        .rd_en  (read_here ? bin_valid_q : 1'b1),
        .rd_addr(read_here ? stat_row : host_stat_row),
        .rd_data(stat_read[b])
    );

    elt_regfile #(
        .Words(BinRows),
        .Width(BinPairWidth)
    ) u_bins (
        .wr_clk (clk),
        .wr_en  (clear_here || (update_here && update_binned_q)),
        .wr_addr(bin_write_row),
        .wr_data(bin_write),
        .wr_mask('1),
        .rd_clk (clk),
        .rd_en  (read_here ? bin_valid_q && binned : 1'b1),
        .rd_addr(read_here ? bin_row : host_bin_row),
        .rd_data(bin_read[b])
    );

`ifndef SYNTHESIS
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) !(clear_here && update_here))
    else $error("bank %0d written by the clear and an update at once", b);
`endif
  end

  // Host word
  stat_t                          host_stat;
  bin_pair_t                      host_bin;
  logic      [HistIndexWidth-1:0] index;

  assign host_stat = stat_read[host_addr.bank];
  assign host_bin  = bin_read[host_addr.bank];
  assign index     = host_addr.index;

  // The rows were chosen from the next address, whose bank the word does not
  // need, and the word is chosen from the current one, whose port is in the rows
  logic unused_address;
  assign unused_address = ^{host_addr.port, host_addr_next.bank};

  always_comb begin
    host_word = '0;
    if (index < HistIndexBinned) begin
      host_word = host_bin[index[0]*HistCountWidth+:HistCountWidth];
    end else if (index >= HistIndexFirstCause && index <= HistIndexLast) begin
      host_word = host_stat[CountLsb+:HistCountWidth];
    end else begin
      case (index - HistIndexBinned)
        7'd0: host_word = host_stat[CountLsb+:HistCountWidth];
        7'd1: host_word = ApbDataWidth'(host_stat[MinLsb+:LatWidth]);
        7'd2: host_word = ApbDataWidth'(host_stat[MaxLsb+:LatWidth]);
        7'd3: host_word = host_stat[SumLsb+:32];
        7'd4: host_word = host_stat[SumLsb+32+:32];
        default: host_word = '0;
      endcase
    end
    if (host_addr.bank == active_q || clearing_q) begin
      host_word = '0;
    end
  end

`ifndef SYNTHESIS
  if (NumPorts > (1 << HistPortWidth)) begin : g_bad_ports
    $error("elt_hist serves at most %0d ports", 1 << HistPortWidth);
  end

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
  else $error("more than one crossing read in a cycle");

  a_no_update_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_q |-> !bin_valid_q && !update_valid_q)
  else $error("sample binned during the reset clear");

  a_swap_clean :
  assert property (@(posedge clk) disable iff (!rst_n) swap_accept |-> ready_q && !clearing_q)
  else $error("swap taken onto a bank that is not clean");

  a_ready_means_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> !clearing_q)
  else $error("frozen bank ready while a clear runs");

  a_update_active :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_q |-> update_bank_q == active_q)
  else $error("update written to the frozen bank");

  a_update_known :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_q |-> !$isunknown(
      stat_new[CountLsb+:HistCountWidth]
  ))
  else $error("histogram update read an unknown row");

  a_bin_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid_q && update_binned_q |-> !$isunknown(
      bin_new
  ))
  else $error("histogram bin update read an unknown row");

  a_host_word_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_req.psel && !apb_req.penable && !apb_req.pwrite && read_hit |-> !$isunknown(
      read_value
  ))
  else $error("histogram register read returned unknown data");
`endif

endmodule
