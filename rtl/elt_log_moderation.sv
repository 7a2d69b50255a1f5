// Interrupt moderation of the log DMA, by pointer advance and by timer
module elt_log_moderation #(
  parameter int unsigned FlushLead = 64
) (
  input logic clk,
  input logic rst_n,

  input logic        writeback_done,
  input logic [31:0] writeback_value,
  input logic [15:0] mod_count,
  input logic [31:0] mod_timer,

  output logic dma_irq,
  output logic flush_request
);

  localparam int unsigned QwordBytesLog2 = 3;

  // Pointers in qwords, the unit of MOD_COUNT
  logic [31:QwordBytesLog2] done_ptr;
  logic [31:QwordBytesLog2] signalled_ptr;
  logic [31:0] age;

  logic pending;
  logic [31:QwordBytesLog2] advance;

  // Write-back values are whole qwords
  logic unused_low_bits;
  assign unused_low_bits = ^writeback_value[QwordBytesLog2-1:0];
  logic count_fire;
  logic timer_fire;
  logic fire;

  // The age runs from the first write-back not yet signalled, whatever the timer
  // setting, so a timer enabled later still counts from that write-back.
  assign pending = done_ptr != signalled_ptr;
  assign advance = done_ptr - signalled_ptr;
  assign count_fire = pending && (mod_count != '0) &&
      (advance >= (32 - QwordBytesLog2)'(mod_count));
  assign timer_fire = pending && (mod_timer != '0) && (age >= mod_timer);
  assign fire = count_fire || timer_fire;

  // Pointers, each clocked only when it moves and in reset
  logic done_clk;
  logic signalled_clk;

  elt_clock_gate u_done_gate (
    .clk        (clk),
    .enable     (writeback_done || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (done_clk)
  );

  elt_clock_gate u_signalled_gate (
    .clk        (clk),
    .enable     (fire || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (signalled_clk)
  );

  always_ff @(posedge done_clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ptr <= '0;
    end else begin
      done_ptr <= writeback_value[31:QwordBytesLog2];
    end
  end

  always_ff @(posedge signalled_clk or negedge rst_n) begin
    if (!rst_n) begin
      signalled_ptr <= '0;
    end else begin
      signalled_ptr <= writeback_done ? writeback_value[31:QwordBytesLog2] : done_ptr;
    end
  end

  // Age and outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      dma_irq <= 1'b0;
      flush_request <= 1'b0;
    end else begin
      if (!pending) begin
        age <= 32'd1;
      end else if (age != '1) begin
        age <= age + 1'b1;
      end

      dma_irq <= fire;
      flush_request <= pending && !fire && (mod_timer - age == FlushLead);
    end
  end

`ifndef SYNTHESIS
  property p_irq_single_cycle;
    @(posedge clk) disable iff (!rst_n) dma_irq |=> !dma_irq;
  endproperty
  a_irq_single_cycle :
  assert property (p_irq_single_cycle);

`endif

endmodule
