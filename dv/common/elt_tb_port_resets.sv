// Port unit resets as the port wires them: the stream gate from the port
// reset alone, the events from either reset, frame tracking from both
module elt_tb_port_resets #(
    parameter int unsigned StreamStages = 2
) (
    input  bit   clk,
    input  logic port_rst_n,
    input  logic core_rst_n,
    output logic stream_rst_n,
    output logic event_rst_n,
    output logic track_rst_n
);

  elt_sync_reset #(
    .Stages    (StreamStages),
    .SyncAssert(1'b0)
  ) u_stream_reset (
    .clk      (clk),
    .rst_n_in (port_rst_n),
    .rst_n_out(stream_rst_n)
  );

  elt_sync_reset #(
    .SyncAssert(1'b1)
  ) u_event_reset (
    .clk      (clk),
    .rst_n_in (port_rst_n & core_rst_n),
    .rst_n_out(event_rst_n)
  );

  elt_sync_reset #(
    .SyncAssert(1'b0)
  ) u_track_reset (
    .clk      (clk),
    .rst_n_in (port_rst_n | core_rst_n),
    .rst_n_out(track_rst_n)
  );

endmodule
