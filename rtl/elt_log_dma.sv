// Log buffer and AXI4 write master filling the host ring
//
// Records are packed into 256-bit words of a 16 KB buffer and sent to the host ring by a
// 128-bit AXI4 write master. The packer and the DMA reader share the buffer's single RAM
// port, with the packer first. Buffer space comes back only when the bursts that carried
// it are answered OKAY, and the producer pointer is written back behind them.
module elt_log_dma
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axi_req_t = elt_axi_req_t,
  parameter type axi_rsp_t = elt_axi_rsp_t
) (
  input logic clk,
  input logic rst_n,

  // Records from the merger
  input  elt_log_rec_t log_rec,
  output logic         log_ready,

  // Host memory
  output axi_req_t axi_req,
  input  axi_rsp_t axi_rsp,

  // Ring settings
  input logic                    dma_enable,
  input logic                    dma_restart,
  input logic [AxiAddrWidth-1:0] ring_base,
  input logic [             4:0] ring_log2,
  input logic [            31:0] ring_read_ptr,
  input logic [AxiAddrWidth-1:0] writeback_addr,
  input logic [            15:0] mod_count,
  input logic [            31:0] mod_timer,

  // Status
  output logic                    dma_running,
  output logic                    dma_halted,
  output logic [             1:0] dma_error_resp,
  output logic [AxiAddrWidth-1:0] dma_fail_addr,
  output logic [            31:0] ring_write_ptr,
  output logic                    dma_irq,
  output logic                    dma_error
);

  localparam int unsigned PosWidth = 29;
  localparam int unsigned RamWords = 512;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  // Qword positions: full width towards the host, and inside the buffer wide
  // enough to order two positions one buffer apart. The reader needs only
  // the RAM address and the qword in the word.
  localparam int unsigned BufferPosWidth = RamAddrWidth + 4;
  localparam int unsigned ReadPosWidth = RamAddrWidth + 2;
  localparam int unsigned WordWidth = 256;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned IdleFlush = 64;
  localparam int unsigned FlushLead = 64;
  localparam logic [2:0] BeatSize = 3'd4;
  // Normal non-cacheable, non-bufferable: the response must come from the memory
  localparam logic [3:0] WriteCache = 4'b0010;

  logic [PosWidth-1:0] ack_pos;
  logic [BufferPosWidth-1:0] ram_pos;
  logic flush_request;
  logic flush_done;

  logic packer_write;
  logic [RamAddrWidth-1:0] packer_addr;
  logic [WordWidth-1:0] packer_data;
  logic reader_read;
  logic [RamAddrWidth-1:0] reader_addr;
  logic [WordWidth-1:0] ram_rdata;

  logic burst_pending;
  logic [CountWidth-1:0] burst_count;
  logic burst_writeback;
  logic burst_take;
  logic restart_apply;
  logic [31:0] writeback_value;
  logic writeback_done;

  logic aw_valid;
  logic [AxiAddrWidth-1:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic [AxiDataWidth-1:0] w_data;
  logic [AxiStrbWidth-1:0] w_strb;
  logic w_last;
  logic b_ready;

  // Packer
  elt_log_packer #(
    .PosWidth (BufferPosWidth),
    .RamWords (RamWords),
    .IdleFlush(IdleFlush)
  ) u_packer (
    .clk           (clk),
    .rst_n         (rst_n),
    .log_rec       (log_rec),
    .log_ready     (log_ready),
    .ack_pos       (ack_pos[BufferPosWidth-1:0]),
    .flush_request (flush_request),
    .ram_write     (packer_write),
    .ram_write_addr(packer_addr),
    .ram_write_data(packer_data),
    .ram_pos       (ram_pos),
    .flush_done    (flush_done)
  );

  // Log buffer
  elt_ram_sp #(
    .Words(RamWords),
    .Width(WordWidth)
  ) u_ram (
    .clk   (clk),
    .enable(packer_write || reader_read),
    .write (packer_write),
    .addr  (packer_write ? packer_addr : reader_addr),
    .wdata (packer_data),
    .rdata (ram_rdata)
  );

  // Burst issue and responses
  elt_log_engine #(
    .PosWidth      (PosWidth),
    .BufferPosWidth(BufferPosWidth),
    .MaxOutstanding(MaxOutstanding)
  ) u_engine (
    .clk            (clk),
    .rst_n          (rst_n),
    .ram_pos        (ram_pos),
    .flush_done     (flush_done),
    .ack_pos        (ack_pos),
    .dma_enable     (dma_enable),
    .dma_restart    (dma_restart),
    .ring_base      (ring_base),
    .ring_log2      (ring_log2),
    .ring_read_ptr  (ring_read_ptr),
    .writeback_addr (writeback_addr),
    .aw_valid       (aw_valid),
    .aw_ready       (axi_rsp.aw_ready),
    .aw_addr        (aw_addr),
    .aw_len         (aw_len),
    .b_valid        (axi_rsp.b_valid),
    .b_resp         (axi_rsp.b_resp),
    .b_ready        (b_ready),
    .burst_pending  (burst_pending),
    .burst_count    (burst_count),
    .burst_writeback(burst_writeback),
    .burst_take     (burst_take),
    .restart_apply  (restart_apply),
    .writeback_value(writeback_value),
    .writeback_done (writeback_done),
    .dma_running    (dma_running),
    .dma_halted     (dma_halted),
    .dma_error_resp (dma_error_resp),
    .dma_fail_addr  (dma_fail_addr),
    .dma_error      (dma_error)
  );

  // Read-ahead and write data
  elt_log_reader #(
    .PosWidth(ReadPosWidth),
    .RamWords(RamWords)
  ) u_reader (
    .clk            (clk),
    .rst_n          (rst_n),
    .burst_pending  (burst_pending),
    .burst_count    (burst_count),
    .burst_writeback(burst_writeback),
    .burst_take     (burst_take),
    .restart_apply  (restart_apply),
    .restart_pos    (ack_pos[ReadPosWidth-1:0]),
    .writeback_value(writeback_value),
    .writeback_lane (writeback_addr[3:2]),
    .ram_busy       (packer_write),
    .ram_read       (reader_read),
    .ram_read_addr  (reader_addr),
    .ram_rdata      (ram_rdata),
    .w_valid        (w_valid),
    .w_ready        (axi_rsp.w_ready),
    .w_data         (w_data),
    .w_strb         (w_strb),
    .w_last         (w_last)
  );

  // Interrupt moderation
  elt_log_moderation #(
    .FlushLead(FlushLead)
  ) u_moderation (
    .clk            (clk),
    .rst_n          (rst_n),
    .writeback_done (writeback_done),
    .writeback_value(writeback_value),
    .mod_count      (mod_count),
    .mod_timer      (mod_timer),
    .dma_irq        (dma_irq),
    .flush_request  (flush_request)
  );

  assign ring_write_ptr = {ack_pos, 3'b000};

  // AXI request
  always_comb begin
    axi_req = '0;
    axi_req.aw.id = '0;
    axi_req.aw.addr = aw_addr;
    axi_req.aw.len = aw_len;
    axi_req.aw.size = BeatSize;
    axi_req.aw.burst = AxiBurstIncr;
    axi_req.aw.cache = WriteCache;
    axi_req.aw.prot = '0;
    axi_req.aw_valid = aw_valid;
    axi_req.w.data = w_data;
    axi_req.w.strb = w_strb;
    axi_req.w.last = w_last;
    axi_req.w_valid = w_valid;
    axi_req.b_ready = b_ready;
  end

`ifndef SYNTHESIS
  if (Cfg.AxiDataWidth != AxiDataWidth || Cfg.AxiAddrWidth != AxiAddrWidth) begin : g_bad_bus
    $error("elt_log_dma supports only the package's AXI widths");
  end

  // One ID only
  property p_b_id;
    @(posedge clk) disable iff (!rst_n) axi_rsp.b_valid |-> axi_rsp.b_id == '0;
  endproperty
  a_b_id :
  assert property (p_b_id);

  // Handshake stability
  property p_aw_stable;
    @(posedge clk) disable iff (!rst_n) aw_valid && !axi_rsp.aw_ready |=> aw_valid && $stable(
        aw_addr
    ) && $stable(
        aw_len
    );
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge clk) disable iff (!rst_n) w_valid && !axi_rsp.w_ready |=> w_valid && $stable(
        w_data
    ) && $stable(
        w_strb
    ) && $stable(
        w_last
    );
  endproperty
  a_w_stable :
  assert property (p_w_stable);

  // Bursts stay inside one 4 KB page
  property p_aw_page;
    @(posedge clk) disable iff (!rst_n)
      aw_valid |-> ({1'b0, aw_addr[11:0]} + {1'b0, aw_len, 4'b0000} + 13'd16) <= 13'd4096;
  endproperty
  a_aw_page :
  assert property (p_aw_page);

  property p_aw_aligned;
    @(posedge clk) disable iff (!rst_n) aw_valid |-> aw_addr[3:0] == '0 && aw_len < 8'd64;
  endproperty
  a_aw_aligned :
  assert property (p_aw_aligned);

  property p_w_strobed;
    @(posedge clk) disable iff (!rst_n) w_valid |-> w_strb != '0;
  endproperty
  a_w_strobed :
  assert property (p_w_strobed);

  // WLAST on the last beat of every burst, in issue order
  // Bursts are counted when AW is first presented, because W may run ahead of it
  logic [7:0] track_len[MaxOutstanding];
  logic [4:0] track_aw;
  logic [4:0] track_w;
  logic [7:0] track_beat;
  logic track_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_aw <= '0;
      track_w <= '0;
      track_beat <= '0;
      track_seen <= 1'b0;
    end else begin
      if (aw_valid && !track_seen) begin
        track_len[track_aw[3:0]] <= aw_len;
        track_aw <= track_aw + 1'b1;
      end
      track_seen <= aw_valid && !axi_rsp.aw_ready;
      if (w_valid && axi_rsp.w_ready) begin
        if (w_last) begin
          track_w <= track_w + 1'b1;
          track_beat <= '0;
        end else begin
          track_beat <= track_beat + 1'b1;
        end
      end
    end
  end

  property p_wlast_placed;
    @(posedge clk) disable iff (!rst_n)
      w_valid && axi_rsp.w_ready && (track_w != track_aw) |->
        w_last == (track_beat == track_len[track_w[3:0]]);
  endproperty
  a_wlast_placed :
  assert property (p_wlast_placed);

  // Write-back only of data already answered
  property p_writeback_behind_ack;
    @(posedge clk) disable iff (!rst_n)
      aw_valid && aw_addr == {writeback_addr[AxiAddrWidth-1:4], 4'b0000} |->
        (ring_write_ptr - writeback_value) < 32'h8000_0000;
  endproperty
  a_writeback_behind_ack :
  assert property (p_writeback_behind_ack);
`endif

endmodule
