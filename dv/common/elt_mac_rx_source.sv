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
  bit sample_in_frame;
  bit ifg_long;
  int frame_count;
  int unsigned sequence_id;
  int edges_after_reset;
  elt_axis_rx_t mac_taken;
  bit mac_in_frame;
  bit frame_passes;
  bit take;
  bit [7:0] frame_bytes[$];

  // High with the first beat of a frame on rx_mac
  bit mac_first;

  initial begin
    rx_mac = '0;
    beat_index = 0;
    frame_beats = 0;
    gap_left = 0;
    client_in_frame = 0;
    sample_in_frame = 0;
    ifg_long = 0;
    frame_count = 0;
    sequence_id = 32'(Port) << 12;
    edges_after_reset = 0;
    mac_taken = '0;
    // Both resets are asserted at power-up, which leaves the design inside a
    // frame of unknown length until the first tlast
    mac_in_frame = 1;
    frame_passes = 0;
    take = 0;
    mac_first = 0;
  end

  // Beats the design passes: those of frames whose first beat came while the
  // stream was open, from the third edge after the port reset. Frame
  // boundaries are followed through the reset, so a frame cut by it is taken
  // to go on until the next tlast.
  function automatic bit taken_beat();
    bit open;
    bit result;
    open = edges_after_reset >= elt_tb_pkg::RxOpenEdge;
    result = 0;
    if (rx_mac.tvalid) begin
      if (open && !mac_in_frame) frame_passes = 1;
      result = open && (frame_passes || !mac_in_frame);
      mac_in_frame = !rx_mac.tlast;
    end
    return result;
  endfunction

  // Frames built whole: order traffic, PTP event messages and look-alikes
  function automatic void new_ptp_mode_frame();
    elt_tb_pkg::tb_ptp_recipe_t recipe;
    int every;
    every = elt_tb_pkg::rx_ptp_every[Port];
    frame_count++;
    if (every > 0 && frame_count % every == 0) begin
      recipe = elt_tb_pkg::ptp_rx_recipe(1, sequence_id);
      if (elt_tb_pkg::rx_event_bytes[Port] > 0)
        recipe.truncate_to = elt_tb_pkg::rx_event_bytes[Port];
      sequence_id++;
    end else if (elt_tb_pkg::rx_other_pct > 0 && int'($urandom % 100) < elt_tb_pkg::rx_other_pct)
    begin
      recipe = elt_tb_pkg::ptp_rx_recipe(0, sequence_id);
      sequence_id++;
    end else begin
      recipe = elt_tb_pkg::base_recipe(elt_tb_pkg::EncapNone, 0, 0);
      recipe.min_bytes = elt_tb_pkg::rx_ifg_mode[Port] ? 64 : 64 + 8 * int'($urandom % 17);
    end
    if (elt_tb_pkg::rx_ifg_mode[Port] && recipe.min_bytes < 64) recipe.min_bytes = 64;
    elt_tb_pkg::ptp_build(recipe, Port, frame_bytes);
    frame_beats = (frame_bytes.size() + 7) / 8;
    beat_index  = 0;
  endfunction

  function automatic elt_axis_rx_t ptp_mode_beat();
    elt_axis_rx_t beat;
    beat = '0;
    beat.tvalid = 1'b1;
    for (int b = 0; b < 8; b++) begin
      if (beat_index * 8 + b < frame_bytes.size()) begin
        beat.tdata[b*8+:8] = frame_bytes[beat_index*8+b];
        beat.tkeep[b] = 1'b1;
      end
    end
    beat.tlast = (beat_index == frame_beats - 1);
    return beat;
  endfunction

  // With the clock stopped and the source idle: the next frame's first beat
  // is sampled at the given edge once the clock runs again
  function automatic void first_beat_at(int edge_count);
    frame_beats = 0;
    if (edge_count == 1) begin
      new_ptp_mode_frame();
      rx_mac = ptp_mode_beat();
      mac_first = 1'b1;
      beat_index = 1;
      gap_left = 0;
    end else begin
      gap_left = edge_count - 2;
    end
  endfunction

  // Frames, with no ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_mac <= '0;
      frame_passes = 0;
      take = 0;
      mac_taken = '0;
      mac_first <= 1'b0;
      beat_index = 0;
      frame_beats = 0;
      gap_left = 1;
      sample_in_frame = 0;
      edges_after_reset = 0;
      // A frame whose first beat is sampled at a chosen edge after the reset
      if (elt_tb_pkg::rx_ptp_mode[Port] && elt_tb_pkg::rx_first_edge[Port] > 0 &&
          elt_tb_pkg::rx_on[Port]) begin
        if (elt_tb_pkg::rx_first_edge[Port] == 1) begin
          new_ptp_mode_frame();
          rx_mac <= ptp_mode_beat();
          mac_first <= 1'b1;
          beat_index = 1;
          gap_left   = 0;
        end else begin
          gap_left = elt_tb_pkg::rx_first_edge[Port] - 2;
        end
      end
    end else if (elt_tb_pkg::rx_ptp_mode[Port]) begin
      edges_after_reset++;
      take = taken_beat();
      mac_taken = take ? rx_mac : '0;

      // The client sees each taken beat in the same cycle
      elt_tb_pkg::check(
          rx_client.tvalid == mac_taken.tvalid && (!mac_taken.tvalid ||
                        (rx_client.tdata == mac_taken.tdata && rx_client.tkeep == mac_taken.tkeep &&
                         rx_client.tlast == mac_taken.tlast)),
          $sformatf("port %0d rx_client is not the beat taken from rx_mac", Port));
      if (take) begin
        elt_tb_pkg::tb_beat_t sent;
        sent.data = rx_mac.tdata;
        sent.keep = rx_mac.tkeep;
        sent.last = rx_mac.tlast;
        sent.user = 34'(rx_mac.tuser);
        elt_tb_pkg::rx_beat(Port, 1'b0, sent);
        if (!sample_in_frame) begin
          bit [7:0] rest[$];
          rest = frame_bytes[(beat_index-1)*8:$];
          elt_tb_pkg::ptp.rx_sof(Port, rest, $realtime);
        end
        sample_in_frame = !rx_mac.tlast;
      end
      if (frame_beats != 0 && beat_index == frame_beats) begin
        frames_sent++;
        frame_beats = 0;
        if (elt_tb_pkg::rx_ifg_mode[Port]) begin
          ifg_long = !ifg_long;
          gap_left = ifg_long ? 3 : 2;
        end else if (elt_tb_pkg::rx_tight_gaps[Port]) begin
          gap_left = int'($urandom % 2);
        end else begin
          gap_left = 1 + int'($urandom % 4);
        end
      end
      if (frame_beats == 0) begin
        if (gap_left > 0) gap_left--;
        else if (elt_tb_pkg::rx_on[Port]) new_ptp_mode_frame();
      end
      if (frame_beats != 0) begin
        rx_mac <= ptp_mode_beat();
        mac_first <= (beat_index == 0);
        beat_index++;
      end else begin
        rx_mac <= '0;
        mac_first <= 1'b0;
      end
    end else begin
      edges_after_reset++;
      take = taken_beat();
      // A MAC that runs through the port reset: the beats that pass are
      // checked by the frame-boundary monitor instead of one by one
      if (take && !elt_tb_pkg::rx_mac_free[Port]) begin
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
        mac_first <= (beat_index == 0);
        beat_index++;
        if (beat.tlast) begin
          frames_sent++;
          frame_beats = 0;
          gap_left = 1 + int'($urandom % 4);
        end
      end else begin
        rx_mac <= '0;
        mac_first <= 1'b0;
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
      if (!elt_tb_pkg::rx_mac_free[Port]) elt_tb_pkg::rx_beat(Port, 1'b1, seen);
      if (rx_client.tlast) begin
        frames_seen++;
        if (elt_tb_pkg::rx_ptp_mode[Port]) elt_tb_pkg::ptp.rx_last(Port, rx_client.stamp);
      end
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
