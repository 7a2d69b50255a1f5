// Toggle synchronizer: one pulse in the source clock gives one pulse in the destination clock
//
// A reset of one side alone can add or drop one pulse, because the toggle
// levels on the two sides no longer match.
module elt_sync_pulse #(
  parameter int unsigned Stages = 2
) (
  input  logic src_clk,
  input  logic src_rst_n,
  input  logic src_pulse,
  input  logic dst_clk,
  input  logic dst_rst_n,
  output logic dst_pulse
);

  // Source toggle
  logic src_toggle_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  // Destination edge detect
  logic dst_toggle;
  logic dst_toggle_q;

  elt_sync_bit #(
    .Width (1),
    .Stages(Stages)
  ) u_toggle_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (src_toggle_q),
    .q    (dst_toggle)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse = dst_toggle ^ dst_toggle_q;

`ifndef SYNTHESIS
  // Round trip, for the spacing check only
  logic src_echo;

  elt_sync_bit #(
    .Width (1),
    .Stages(Stages)
  ) u_echo_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d    (dst_toggle_q),
    .q    (src_echo)
  );

  a_pulse_spacing :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !dst_rst_n)
    src_pulse |-> src_toggle_q == src_echo)
  else $error("src_pulse given before the previous pulse returned");
`endif

endmodule
