// Burst issue, response tracking and pointer write-back of the log DMA
//
// A planning stage registers the limits of the next burst (1 KB, the next 4 KB boundary of
// the ring, which includes the ring end, the space the host has left and the data buffered),
// and the AW register takes the least of them in the next cycle. Bursts are contiguous in the byte stream,
// so each queue entry holds only a length in qwords. The producer pointer adds the length
// on an OKAY response, and the first error freezes it and halts issue.
module elt_log_engine
  import elt_pkg::*;
#(
  parameter int unsigned PosWidth = 29,
  parameter int unsigned BufferPosWidth = 13,
  parameter int unsigned MaxOutstanding = 16,
  localparam int unsigned CountWidth = 8
) (
  input logic clk,
  input logic rst_n,

  // Packer
  input  logic [BufferPosWidth-1:0] ram_pos,
  input  logic                      flush_done,
  output logic [      PosWidth-1:0] ack_pos,

  // Ring settings
  input logic                    dma_enable,
  input logic                    dma_restart,
  input logic [AxiAddrWidth-1:0] ring_base,
  input logic [             4:0] ring_log2,
  input logic [            31:0] ring_read_ptr,
  input logic [AxiAddrWidth-1:0] writeback_addr,

  // Write address and response channels
  output logic                    aw_valid,
  input  logic                    aw_ready,
  output logic [AxiAddrWidth-1:0] aw_addr,
  output logic [             7:0] aw_len,
  input  logic                    b_valid,
  input  logic [             1:0] b_resp,
  output logic                    b_ready,

  // Burst queue towards the reader
  output logic                  burst_pending,
  output logic [CountWidth-1:0] burst_count,
  output logic                  burst_writeback,
  input  logic                  burst_take,
  output logic                  restart_apply,
  output logic [          31:0] writeback_value,

  // Moderation
  output logic writeback_done,

  // Status
  output logic                    dma_running,
  output logic                    dma_halted,
  output logic [             1:0] dma_error_resp,
  output logic [AxiAddrWidth-1:0] dma_fail_addr,
  output logic                    dma_error
);

  localparam int unsigned QwordBytesLog2 = 3;
  localparam int unsigned BeatBytesLog2 = 4;
  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned PageQwords = 1 << (PageBytesLog2 - QwordBytesLog2);
  localparam int unsigned PageQwordBits = PageBytesLog2 - QwordBytesLog2;
  localparam int unsigned MaxBurstQwords = 128;
  localparam int unsigned RingLog2Min = 12;
  localparam int unsigned RingLog2Max = 30;
  localparam int unsigned QueueIndexWidth = $clog2(MaxOutstanding);
  localparam int unsigned QueuePtrWidth = QueueIndexWidth + 1;
  localparam int unsigned PageNumberWidth = AxiAddrWidth - PageBytesLog2;
  localparam int unsigned PageBeatBits = PageBytesLog2 - BeatBytesLog2;
  localparam int unsigned OffsetPageWidth = PosWidth - 1 - PageBeatBits;
  localparam int unsigned HighPageWidth = PageNumberWidth - OffsetPageWidth;

  // Pointers in qwords
  logic [PosWidth-1:0] issue_pos;
  logic [PosWidth-1:0] read_pos;
  logic [BufferPosWidth-1:0] drain_pos;
  logic drain_flag;

  // Burst queue
  logic [CountWidth-1:0] queue_count[MaxOutstanding];
  logic [QueueIndexWidth-1:0] writeback_index;
  logic [QueuePtrWidth-1:0] aw_ptr;
  logic [QueuePtrWidth-1:0] read_ptr;
  logic [QueuePtrWidth-1:0] response_ptr;
  logic [QueuePtrWidth-1:0] outstanding;
  logic queue_full;

  // Channel state
  logic halted;
  logic restart_pending;
  logic writeback_outstanding;
  logic writeback_retry;
  logic [PosWidth-1:0] writeback_sent_pos;
  logic fail_pending;
  logic fail_writeback;
  logic [1:0] fail_resp;

  // Beat-aligned host address of a stream position: the ring base page plus the offset.
  // The base's pages above the offset take the low add's carry through a mask of their
  // own trailing ones, which is ready long before the carry, because a ripple increment
  // behind the add left the AW and fail addresses under 100 ps of slack.
  function automatic logic [AxiAddrWidth-1:0] ring_address(
      input logic [PageNumberWidth-1:0] base_page, input logic [PosWidth-2:0] beat,
      input logic [PosWidth-2:0] beat_mask);
    logic [PosWidth-2:0] offset;
    logic [OffsetPageWidth:0] low_page;
    logic [HighPageWidth-1:0] high_page;
    logic [HighPageWidth-1:0] high_ones;
    offset = beat & beat_mask;
    low_page = (OffsetPageWidth + 1)'(base_page[OffsetPageWidth-1:0])
        + (OffsetPageWidth + 1)'(offset[PosWidth-2:PageBeatBits]);
    high_page = base_page[PageNumberWidth-1:OffsetPageWidth];
    high_ones[0] = 1'b1;
    for (int i = 1; i < HighPageWidth; i++) begin
      high_ones[i] = high_ones[i-1] & high_page[i-1];
    end
    high_page = high_page ^ (high_ones & {HighPageWidth{low_page[OffsetPageWidth]}});
    return {high_page, low_page[OffsetPageWidth-1:0], offset[PageBeatBits-1:0], BeatBytesLog2'(0)};
  endfunction

  function automatic logic later_than(input logic [PosWidth-1:0] a, input logic [PosWidth-1:0] b);
    logic [PosWidth-1:0] difference;
    difference = a - b;
    return !difference[PosWidth-1] && (difference != '0);
  endfunction

  // Positions inside the buffer are never more than its size apart, so their
  // low bits are enough to order them
  function automatic logic later_in_buffer(input logic [BufferPosWidth-1:0] a,
                                           input logic [BufferPosWidth-1:0] b);
    logic [BufferPosWidth-1:0] difference;
    difference = a - b;
    return !difference[BufferPosWidth-1] && (difference != '0);
  endfunction

  // Ring settings
  assign read_pos = ring_read_ptr[31:QwordBytesLog2];

  // The mask is a thermometer code of RING_LOG2, one compare per bit, which
  // also clamps the size to 4 KB and 1 GB. Only the bits that the size can
  // change are registered, so the failing address and the burst plan see no
  // decoder behind a register. The ring size is the mask plus one.
  localparam int unsigned MaskLow = RingLog2Min - QwordBytesLog2;
  localparam int unsigned MaskHigh = RingLog2Max - QwordBytesLog2 - 1;

  logic [PosWidth-1:0] ring_mask;
  logic [MaskHigh:MaskLow] mask_next;
  logic [MaskHigh:MaskLow] mask_q;

  for (genvar i = MaskLow; i <= MaskHigh; i++) begin : g_mask_bit
    assign mask_next[i] = ring_log2 > 5'(i + QwordBytesLog2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_next;
    end
  end

  assign ring_mask = {{(PosWidth - MaskHigh - 1) {1'b0}}, mask_q, {MaskLow{1'b1}}};

  // Burst plan, first stage: limits from registered pointers
  logic [PosWidth-1:0] ring_used;
  logic [PosWidth-1:0] ring_headroom;
  logic ring_full;
  logic [BufferPosWidth-1:0] issue_low;
  logic [BufferPosWidth-1:0] buffered;
  logic [PageQwordBits:0] to_page_end;
  logic drain_active;

  logic [CountWidth-1:0] space_limit;
  logic [CountWidth-1:0] buffered_limit;
  logic [CountWidth-1:0] page_limit;
  logic drain_limit;
  logic plan_fresh;
  logic loaded;
  logic [CountWidth-1:0] loaded_count;
  logic [AxiAddrWidth-1:0] plan_addr;

  assign ring_used = issue_pos - read_pos;
  // The space left is the headroom below the mask plus one, or none once the
  // issued data reaches the ring size
  assign {ring_full, ring_headroom} = {1'b0, ring_mask} - {1'b0, ring_used};
  assign issue_low = issue_pos[BufferPosWidth-1:0];
  assign buffered = ram_pos - issue_low;
  assign to_page_end = (PageQwordBits + 1)'(PageQwords) - {1'b0, issue_pos[PageQwordBits-1:0]};
  assign drain_active = drain_flag && later_in_buffer(drain_pos, issue_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      space_limit <= '0;
      buffered_limit <= '0;
      page_limit <= '0;
      drain_limit <= 1'b0;
    end else begin
      if (ring_full) begin
        space_limit <= '0;
      end else if (ring_headroom >= PosWidth'(MaxBurstQwords - 1)) begin
        space_limit <= CountWidth'(MaxBurstQwords);
      end else begin
        space_limit <= CountWidth'(ring_headroom) + 1'b1;
      end
      buffered_limit <= (buffered >= BufferPosWidth'(MaxBurstQwords)) ? CountWidth'(MaxBurstQwords)
                                                                : CountWidth'(buffered);
      page_limit <= (to_page_end >= (PageQwordBits + 1)'(MaxBurstQwords)) ?
          CountWidth'(MaxBurstQwords) : CountWidth'(to_page_end);
      drain_limit <= drain_active;
    end
  end

  // Second stage: the burst is the least of the limits. issue_pos takes a loaded burst a
  // cycle late and the limits follow it a cycle after that, so they are used only when no
  // burst was loaded in the two cycles before.
  logic [CountWidth-1:0] burst_limit;
  logic [CountWidth-1:0] cap;
  logic [CountWidth-1:0] plan_count;
  logic [7:0] plan_len;
  logic plan_ok;

  // An odd start leaves the low qword of the first beat unused
  assign burst_limit = CountWidth'(MaxBurstQwords) - CountWidth'(issue_pos[0]);

  always_comb begin
    cap = burst_limit;
    if (page_limit < cap) cap = page_limit;
    if (space_limit < cap) cap = space_limit;
    plan_count = (buffered_limit < cap) ? buffered_limit : cap;
  end

  assign plan_ok  = (plan_count != '0) && ((buffered_limit >= cap) || drain_limit);
  assign plan_len = (CountWidth'(issue_pos[0]) + plan_count - 1'b1) >> 1;

  // Address issue
  logic can_load;
  logic writeback_want;
  logic load_writeback;
  logic load_data;
  logic aw_fire;

  assign outstanding = aw_ptr - response_ptr;
  assign queue_full = outstanding == QueuePtrWidth'(MaxOutstanding);
  assign can_load = !aw_valid && dma_enable && !halted && !queue_full;
  assign writeback_want = !writeback_outstanding && (writeback_retry || ack_pos != writeback_sent_pos);
  assign load_writeback = can_load && writeback_want;
  assign load_data = can_load && !writeback_want && plan_ok && plan_fresh;
  assign aw_fire = aw_valid && aw_ready;

  // The plan address is also the AW address, so it holds still while AW is
  // valid and takes the write-back address for a write-back burst. After AW
  // it needs a cycle to follow issue_pos again, which plan_fresh allows for.
  logic plan_addr_clk;

  elt_clock_gate u_plan_addr_gate (
    .clk        (clk),
    .enable     (!aw_valid),
    .test_enable(1'b0),
    .gated_clk  (plan_addr_clk)
  );

  always_ff @(posedge plan_addr_clk) begin
    if (load_writeback) begin
      plan_addr <= {writeback_addr[AxiAddrWidth-1:BeatBytesLog2], BeatBytesLog2'(0)};
    end else begin
      plan_addr <= ring_address(ring_base[AxiAddrWidth-1:PageBytesLog2], issue_pos[PosWidth-1:1],
                                ring_mask[PosWidth-1:1]);
    end
  end

  assign aw_addr = plan_addr;

  // The count is used only in the cycle after a load, so it follows the plan
  // every cycle
  always_ff @(posedge clk) begin
    loaded_count <= plan_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_len <= '0;
      plan_fresh <= 1'b0;
      loaded <= 1'b0;
    end else begin
      if (load_writeback) begin
        aw_valid <= 1'b1;
        aw_len   <= '0;
      end else if (load_data) begin
        aw_valid <= 1'b1;
        aw_len   <= plan_len;
      end else if (aw_fire) begin
        aw_valid <= 1'b0;
      end
      loaded <= load_data;
      plan_fresh <= !(load_data || loaded || restart_apply || aw_valid);
    end
  end

  // Queue entries, one clock gate each. A write-back entry keeps no count,
  // because at most one write-back is outstanding and its index is kept
  // instead. A data burst has 1 to 128 qwords, so an entry keeps the count
  // modulo 128 and a zero stands for 128.
  localparam int unsigned EntryWidth = CountWidth - 1;

  for (genvar i = 0; i < MaxOutstanding; i++) begin : g_queue
    logic                  entry_clk;
    logic [EntryWidth-1:0] count_q;

    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (load_data && aw_ptr[QueueIndexWidth-1:0] == QueueIndexWidth'(i)),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      count_q <= plan_count[EntryWidth-1:0];
    end

    assign queue_count[i] = {count_q == '0, count_q};
  end

  assign burst_pending = read_ptr != aw_ptr;
  assign burst_count = queue_count[read_ptr[QueueIndexWidth-1:0]];
  assign burst_writeback = writeback_outstanding &&
      read_ptr[QueueIndexWidth-1:0] == writeback_index;

  // Responses
  logic b_fire;
  logic b_okay;
  logic [CountWidth-1:0] response_count;
  logic response_writeback;
  logic fail_now;

  assign b_fire = b_valid && b_ready;
  assign b_okay = !b_resp[1];
  assign response_count = queue_count[response_ptr[QueueIndexWidth-1:0]];
  assign response_writeback = writeback_outstanding &&
      response_ptr[QueueIndexWidth-1:0] == writeback_index;
  assign fail_now = b_fire && !b_okay && !halted;
  assign restart_apply = restart_pending && !aw_valid && (outstanding == '0);
  assign writeback_value = {writeback_sent_pos, QwordBytesLog2'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready <= 1'b0;
      aw_ptr <= '0;
      read_ptr <= '0;
      response_ptr <= '0;
      drain_pos <= '0;
      drain_flag <= 1'b0;
      halted <= 1'b0;
      restart_pending <= 1'b0;
      writeback_outstanding <= 1'b0;
      writeback_retry <= 1'b0;
      writeback_done <= 1'b0;
      fail_pending <= 1'b0;
      fail_writeback <= 1'b0;
      fail_resp <= '0;
    end else begin
      b_ready <= 1'b1;

      // Issue side
      if (load_writeback || load_data) begin
        aw_ptr <= aw_ptr + 1'b1;
      end
      if (load_writeback) begin
        writeback_outstanding <= 1'b1;
        writeback_retry <= 1'b0;
      end
      if (burst_take) begin
        read_ptr <= read_ptr + 1'b1;
      end

      // Response side
      writeback_done <= 1'b0;
      if (b_fire) begin
        response_ptr <= response_ptr + 1'b1;
        if (response_writeback) begin
          writeback_outstanding <= 1'b0;
          if (b_okay) begin
            writeback_done <= 1'b1;
          end else begin
            writeback_retry <= 1'b1;
          end
        end
      end

      // Halt on the first failed burst. The producer pointer stands still
      // while halted, so it gives the failing burst's address.
      fail_pending <= fail_now;
      if (fail_now) begin
        halted <= 1'b1;
        fail_writeback <= response_writeback;
        fail_resp <= b_resp;
      end

      // Restart once every response is in
      if (dma_restart && halted) begin
        restart_pending <= 1'b1;
      end
      if (restart_apply) begin
        restart_pending <= 1'b0;
        halted <= 1'b0;
      end

      // Tail drain target
      if (restart_apply) begin
        drain_flag <= 1'b1;
        if (flush_done && later_in_buffer(ram_pos, issue_low)) begin
          drain_pos <= ram_pos;
        end else if (!drain_active) begin
          drain_pos <= issue_low;
        end
      end else if (flush_done) begin
        drain_flag <= 1'b1;
        drain_pos  <= ram_pos;
      end else begin
        drain_flag <= drain_active;
      end
    end
  end

  // Issue and producer positions, each clocked only when it moves and in reset
  logic ack_move;
  logic issue_move;
  logic ack_clk;
  logic issue_clk;

  assign ack_move   = b_fire && !response_writeback && b_okay && !halted;
  assign issue_move = loaded || restart_apply;

  elt_clock_gate u_ack_gate (
    .clk        (clk),
    .enable     (ack_move || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (ack_clk)
  );

  elt_clock_gate u_issue_gate (
    .clk        (clk),
    .enable     (issue_move || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (issue_clk)
  );

  always_ff @(posedge ack_clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pos <= '0;
    end else begin
      ack_pos <= ack_pos + PosWidth'(response_count);
    end
  end

  // A restart resumes from the failing burst
  always_ff @(posedge issue_clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pos <= '0;
    end else if (restart_apply) begin
      issue_pos <= ack_pos;
    end else begin
      issue_pos <= issue_pos + PosWidth'(loaded_count);
    end
  end

  // Write-back in flight, clocked in reset
  logic writeback_clk;

  elt_clock_gate u_writeback_gate (
    .clk        (clk),
    .enable     (load_writeback || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (writeback_clk)
  );

  always_ff @(posedge writeback_clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_sent_pos <= '0;
      writeback_index <= '0;
    end else begin
      writeback_sent_pos <= ack_pos;
      writeback_index <= aw_ptr[QueueIndexWidth-1:0];
    end
  end

  // Status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_running <= 1'b0;
      dma_error   <= 1'b0;
    end else begin
      dma_running <= dma_enable && !halted;
      dma_error   <= fail_pending;
    end
  end

  // Failing burst, clocked in reset
  logic fail_clk;

  elt_clock_gate u_fail_gate (
    .clk        (clk),
    .enable     (fail_pending || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (fail_clk)
  );

  always_ff @(posedge fail_clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_error_resp <= '0;
      dma_fail_addr  <= '0;
    end else begin
      dma_error_resp <= fail_resp;
      dma_fail_addr <= fail_writeback ?
          {writeback_addr[AxiAddrWidth-1:BeatBytesLog2], BeatBytesLog2'(0)} :
          ring_address(
          ring_base[AxiAddrWidth-1:PageBytesLog2], ack_pos[PosWidth-1:1], ring_mask[PosWidth-1:1]
      );
    end
  end

  assign dma_halted = halted;

  // Low pointer and address bits are not used
  logic unused_low_bits;
  assign unused_low_bits = ^{ring_read_ptr[QwordBytesLog2-1:0], writeback_addr[BeatBytesLog2-1:0],
                             ring_base[PageBytesLog2-1:0], ring_mask[0]};

`ifndef SYNTHESIS
  property p_outstanding_bound;
    @(posedge clk) disable iff (!rst_n) outstanding <= QueuePtrWidth'(MaxOutstanding);
  endproperty
  a_outstanding_bound :
  assert property (p_outstanding_bound);

  property p_reader_inside_queue;
    @(posedge clk) disable iff (!rst_n) (read_ptr - response_ptr) <= outstanding;
  endproperty
  a_reader_inside_queue :
  assert property (p_reader_inside_queue);

  property p_take_only_pending;
    @(posedge clk) disable iff (!rst_n) burst_take |-> burst_pending;
  endproperty
  a_take_only_pending :
  assert property (p_take_only_pending);

  property p_response_expected;
    @(posedge clk) disable iff (!rst_n) b_valid |-> outstanding != '0;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  // The producer pointer never passes what was issued or what the buffer holds
  property p_ack_behind_issue;
    @(posedge clk) disable iff (!rst_n) !later_than(
        ack_pos, issue_pos
    ) && !later_in_buffer(
        issue_low, ram_pos
    );
  endproperty
  a_ack_behind_issue :
  assert property (p_ack_behind_issue);

  // A write-back carries only answered data
  property p_writeback_answered;
    @(posedge clk) disable iff (!rst_n) writeback_outstanding |-> !later_than(
        writeback_value[31:QwordBytesLog2], ack_pos
    );
  endproperty
  a_writeback_answered :
  assert property (p_writeback_answered);

  property p_no_issue_when_halted;
    @(posedge clk) disable iff (!rst_n) halted |-> !(load_data || load_writeback);
  endproperty
  a_no_issue_when_halted :
  assert property (p_no_issue_when_halted);
`endif

endmodule
