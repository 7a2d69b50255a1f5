`timescale 1ns / 1fs
// MAC RX side: frames into the block and a check of what leaves it
module elt_mac_rx_source
  import elt_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    output elt_axis_rx_t        rx_mac,
    input  elt_axis_rx_client_t rx_client
);

  int beat_index;
  int frame_beats;
  int gap_left;
  int frames_sent;
  int frames_seen;
  int stamps_checked;
  bit client_in_frame;

  initial begin
    rx_mac = '0;
    beat_index = 0;
    frame_beats = 0;
    gap_left = 0;
    client_in_frame = 0;
  end

  // Frames, with no ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_mac <= '0;
      beat_index = 0;
      frame_beats = 0;
      gap_left = 1;
    end else begin
      if (rx_mac.tvalid) begin
        elt_tb_pkg::tb_beat_t sent;
        sent.data = rx_mac.tdata;
        sent.keep = rx_mac.tkeep;
        sent.last = rx_mac.tlast;
        sent.user = 34'(rx_mac.tuser);
        elt_tb_pkg::rx_beat(Port, 1'b0, sent);
      end
      if (frame_beats == 0) begin
        if (gap_left > 0) begin
          gap_left--;
        end else if (elt_tb_pkg::rx_on[Port]) begin
          frame_beats = 8 + int'($urandom % 17);
          beat_index  = 0;
        end
      end
      if (frame_beats != 0) begin
        elt_axis_rx_t beat;
        beat = '0;
        beat.tvalid = 1'b1;
        beat.tdata = {$urandom, $urandom};
        if (beat_index == 1) beat.tdata[47:32] = 16'h0008;
        if (beat_index == 2) beat.tdata[63:56] = 8'h06;
        beat.tkeep = '1;
        beat.tlast = (beat_index == frame_beats - 1);
        rx_mac <= beat;
        beat_index++;
        if (beat.tlast) begin
          frames_sent++;
          frame_beats = 0;
          gap_left = 1 + int'($urandom % 4);
        end
      end else begin
        rx_mac <= '0;
      end
    end
  end

  // Client side: same beats, sideband on the last beat
  always @(posedge clk) begin
    if (rst_n && rx_client.tvalid) begin
      elt_tb_pkg::tb_beat_t seen;
      seen.data = rx_client.tdata;
      seen.keep = rx_client.tkeep;
      seen.last = rx_client.tlast;
      seen.user = 34'(rx_client.tuser);
      elt_tb_pkg::rx_beat(Port, 1'b1, seen);
      if (rx_client.tlast) frames_seen++;
      if (!elt_tb_pkg::has_rx) begin
        elt_tb_pkg::check(
            rx_client.stamp == '0, $sformatf(
            "port %0d RX sideband %h in a build without RX stamping", Port, rx_client.stamp));
      end else if (!rx_client.tlast) begin
        elt_tb_pkg::check(!rx_client.stamp.valid, $sformatf(
                          "port %0d RX sideband valid on a beat that is not last", Port));
      end
    end
  end

endmodule
