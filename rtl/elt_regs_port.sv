// Register block of one port: settings, load pacing and status edges
module elt_regs_port
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter int unsigned WordWidth = 4,
  parameter int unsigned LoadSpacing = 8
) (
  input logic clk,
  input logic rst_n,

  // Register writes, already decoded to this port
  input logic                    write,
  input logic [   WordWidth-1:0] word,
  input logic [ApbDataWidth-1:0] wdata,
  input logic [ApbDataWidth-1:0] byte_mask,

  // Settings to the port
  output elt_port_cfg_t port_cfg,
  output logic          port_cfg_load,

  // Port state
  input  logic locked,
  input  logic timeout,
  output logic locked_rise,
  output logic locked_fall,
  output logic timeout_rise,

  // Completion FIFO overflow clear, a W1C of TS_STATUS
  output logic ts_overflow_clear
);

  localparam int unsigned HoldoffWidth = $clog2(LoadSpacing);
  localparam int unsigned Lanes = ApbDataWidth / 8;

  localparam logic [WordWidth-1:0] PortCtrlWord = 4'd0;
  localparam logic [WordWidth-1:0] EgressLatWord = 4'd1;
  localparam logic [WordWidth-1:0] IngressLatWord = 4'd2;
  localparam logic [WordWidth-1:0] TsStatusWord = 4'd5;

  localparam int unsigned OverflowBit = 8;

  logic                    enable_q;
  logic [LatencyWidth-1:0] egress_q;
  logic [LatencyWidth-1:0] ingress;
  logic                    latency_open;
  logic [ApbDataWidth-1:0] egress_word;
  logic [       Lanes-1:0] write_lanes;
  logic                    cfg_write;

  // Byte lanes of this write, from the byte mask
  for (genvar b = 0; b < Lanes; b++) begin : g_lane
    assign write_lanes[b] = write & byte_mask[8*b];
  end

  assign latency_open = !enable_q;

  // Enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (write && word == PortCtrlWord && byte_mask[0]) begin
      enable_q <= wdata[0];
    end
  end

  // Latencies, writable only while the port is disabled
  elt_regs_field #(
    .Width(LatencyWidth)
  ) u_egress (
    .clk  (clk),
    .rst_n(rst_n),
    .write(write_lanes & {Lanes{word == EgressLatWord && latency_open}}),
    .data (wdata),
    .value(egress_word)
  );

  assign egress_q = egress_word[LatencyWidth-1:0];

  logic unused_egress_high;
  assign unused_egress_high = ^egress_word[ApbDataWidth-1:LatencyWidth];

  if (Cfg.HasRx) begin : g_ingress
    logic [ApbDataWidth-1:0] ingress_word;

    elt_regs_field #(
      .Width(LatencyWidth)
    ) u_ingress (
      .clk  (clk),
      .rst_n(rst_n),
      .write(write_lanes & {Lanes{word == IngressLatWord && latency_open}}),
      .data (wdata),
      .value(ingress_word)
    );

    assign ingress = ingress_word[LatencyWidth-1:0];

    logic unused_ingress_high;
    assign unused_ingress_high = ^ingress_word[ApbDataWidth-1:LatencyWidth];
  end else begin : g_no_ingress
    assign ingress = '0;
  end

  assign cfg_write = write && (
      (word == PortCtrlWord) ||
      (word == EgressLatWord && !enable_q) ||
      (word == IngressLatWord && !enable_q && Cfg.HasRx));

  // Load pacing
  //
  // Load pulses come at most once per LoadSpacing cycles, because the
  // handshake register behind them needs that long to cross. A write inside
  // the hold-off leaves a pending pulse that carries the newest settings.
  logic                    load_q;
  logic                    load_pending_q;
  logic [HoldoffWidth-1:0] holdoff_q;
  logic                    load_wanted;
  logic                    load_now;

  assign load_wanted = cfg_write | load_pending_q;
  assign load_now = load_wanted & (holdoff_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      load_pending_q <= 1'b0;
      holdoff_q <= '0;
    end else begin
      load_q <= load_now;
      load_pending_q <= load_wanted & ~load_now;
      if (load_now) begin
        holdoff_q <= HoldoffWidth'(LoadSpacing - 1);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end
    end
  end

  assign port_cfg = '{enable: enable_q, egress: egress_q, ingress: ingress};
  assign port_cfg_load = load_q;

  // Lock and timeout edges
  logic locked_q;
  logic timeout_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q  <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      locked_q  <= locked;
      timeout_q <= timeout;
    end
  end

  assign locked_rise  = locked & ~locked_q;
  assign locked_fall  = ~locked & locked_q;
  assign timeout_rise = timeout & ~timeout_q;

  // Completion FIFO overflow clear
  logic overflow_clear;

  assign overflow_clear = write & (word == TsStatusWord) & byte_mask[OverflowBit] &
      wdata[OverflowBit];

  assign ts_overflow_clear = overflow_clear;

`ifndef SYNTHESIS
  property p_load_spacing;
    @(posedge clk) disable iff (!rst_n) load_q |=> !load_q [* (LoadSpacing - 1)];
  endproperty
  assert property (p_load_spacing);

  property p_no_lost_load;
    @(posedge clk) disable iff (!rst_n) cfg_write |=> load_q || load_pending_q;
  endproperty
  assert property (p_no_lost_load);

  property p_latency_held_while_enabled;
    @(posedge clk) disable iff (!rst_n) enable_q |=> $stable(
        egress_q
    ) && $stable(
        ingress
    );
  endproperty
  assert property (p_latency_held_while_enabled);
`endif

endmodule
