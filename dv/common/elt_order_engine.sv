`timescale 1ns / 1fs
// Order engine: speculative frames on the TX client and their decisions
module elt_order_engine
  import elt_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    output elt_axis_tx_t  tx_client,
    input  logic          tx_client_ready,
    output elt_decision_t decision,
    input  logic          mac_sof_next
);

  typedef struct {
    int unsigned frame_id;
    bit          is_abort;
    longint      due;
    bit          at_sof;
  } pending_t;

  pending_t            pending         [ $];
  int unsigned         next_id;
  int                  beat_index;
  int                  frame_beats;
  int                  gap_left;
  bit                  offering;
  bit                  in_frame;
  longint              cycle;
  elt_tx_user_t        frame_user;
  logic         [63:0] frame_data      [64];
  bit                  ptp_frame;
  logic         [ 7:0] last_keep;
  int                  bubble_left;
  int unsigned         ptp_sequence;
  int                  ptp_frames_sent;
  int                  frames_sent;
  int                  decisions_sent;
  int                  at_sof_sent;

  initial begin
    tx_client = '0;
    decision = '0;
    next_id = 1;
    offering = 0;
    in_frame = 0;
    cycle = 0;
    ptp_frame = 0;
    bubble_left = 0;
    ptp_sequence = 32'(Port) << 12;
  end

  function automatic int pick(int low, int high);
    return (high > low) ? low + int'($urandom % (high - low + 1)) : low;
  endfunction

  // Frame body: an IPv4 TCP frame, so the one-step engine leaves it alone
  function automatic elt_axis_tx_t make_beat(int index);
    elt_axis_tx_t beat;
    beat = '0;
    beat.tvalid = 1'b1;
    beat.tdata = frame_data[index];
    beat.tkeep = '1;
    beat.tlast = (index == frame_beats - 1);
    if (ptp_frame) begin
      if (beat.tlast) beat.tkeep = last_keep;
    end else begin
      if (index == 1) beat.tdata[47:32] = 16'h0008;
      if (index == 2) beat.tdata[63:56] = 8'h06;
      if (beat.tlast && frame_beats > 8) beat.tkeep = 8'hFF >> ($urandom % 8);
    end
    if (index == 0) beat.tuser = frame_user;
    return beat;
  endfunction

  function automatic void new_frame();
    frame_beats = pick(elt_tb_pkg::beats_min, elt_tb_pkg::beats_max);
    frame_user.frame_id = (32'(Port + 1) << 28) | next_id;
    next_id++;
    frame_user.speculative = (pick(0, 99) < elt_tb_pkg::speculative_pct);
    frame_user.two_step = (pick(0, 99) < (elt_tb_pkg::two_step_port_pct[Port] >= 0 ?
                                          elt_tb_pkg::two_step_port_pct[Port] :
                                          elt_tb_pkg::two_step_pct));
    frame_user.trigger = '0;
    if (elt_tb_pkg::hist != null && elt_tb_pkg::hist.on)
      elt_tb_pkg::hist.choose(Port, frame_user.frame_id, frame_user.trigger);
    beat_index = 0;
    ptp_frame = elt_tb_pkg::ptp_tx_pct > 0 && pick(0, 99) < elt_tb_pkg::ptp_tx_pct;
    if (ptp_frame) new_ptp_frame();
    else for (int i = 0; i < frame_beats; i++) frame_data[i] = {$urandom, $urandom};
  endfunction

  // PTP messages are not orders: never speculative, and a two-step Sync asks
  // for a two-step capture
  function automatic void new_ptp_frame();
    elt_tb_pkg::tb_ptp_recipe_t recipe;
    bit [7:0] bytes[$];
    recipe = elt_tb_pkg::ptp_tx_recipe(ptp_sequence);
    ptp_sequence++;
    ptp_frames_sent++;
    elt_tb_pkg::ptp_build(recipe, Port, bytes);
    frame_user.speculative = 1'b0;
    frame_user.two_step = recipe.msg_type == elt_tb_pkg::PtpSync && (recipe.two_step || recipe.capture);
    frame_beats = (bytes.size() + 7) / 8;
    for (int i = 0; i < frame_beats; i++) begin
      frame_data[i] = '0;
      for (int b = 0; b < 8; b++)
      if (i * 8 + b < bytes.size()) frame_data[i][b*8+:8] = bytes[i*8+b];
    end
    last_keep = 8'hFF >> (frame_beats * 8 - bytes.size());
  endfunction

  // Frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      elt_tb_pkg::flush_port_beats(Port);
      // A frame waits through the reset, so that its first beat is offered
      // in the first cycle after the reset ends.
      if (!in_frame || beat_index != 0) begin
        new_frame();
        in_frame = 1;
      end
      offering = elt_tb_pkg::traffic_on[Port];
      tx_client <= offering ? make_beat(0) : '0;
      gap_left = 0;
      bubble_left = 0;
    end else begin
      cycle++;
      if (tx_client.tvalid && tx_client_ready) begin
        elt_tb_pkg::tb_beat_t seen;
        seen.data = tx_client.tdata;
        seen.keep = tx_client.tkeep;
        seen.last = tx_client.tlast;
        seen.user = (beat_index == 0) ? tx_client.tuser : '0;
        elt_tb_pkg::tx_beat(Port, 1'b0, seen);
        if (beat_index == 0) frames_sent++;
        if (beat_index == 0 && elt_tb_pkg::hist != null && elt_tb_pkg::hist.on)
          elt_tb_pkg::hist.accepted(Port, tx_client.tuser, $realtime);
        if (beat_index == 0 && tx_client.tuser.speculative) begin
          pending_t entry;
          entry.frame_id = tx_client.tuser.frame_id;
          entry.is_abort = (pick(0, 99) < elt_tb_pkg::abort_pct);
          entry.due = cycle + pick(4, elt_tb_pkg::decision_delay_max);
          entry.at_sof = (pick(0, 99) < elt_tb_pkg::sof_decision_pct);
          pending.push_back(entry);
        end
        beat_index++;
        if (!tx_client.tlast && elt_tb_pkg::tx_bubble_pct > 0 && pick(
                0, 99
            ) < elt_tb_pkg::tx_bubble_pct)
          bubble_left = pick(1, 2);
        if (tx_client.tlast) begin
          in_frame   = 0;
          beat_index = 0;
          offering   = 0;
          gap_left   = pick(elt_tb_pkg::gap_min[Port], elt_tb_pkg::gap_max[Port]);
        end
      end
      if (!offering && gap_left > 0) begin
        gap_left--;
      end
      if (!offering && gap_left == 0 && elt_tb_pkg::traffic_on[Port]) begin
        if (!in_frame) begin
          new_frame();
          in_frame = 1;
        end
        offering = 1;
      end
      if (offering && bubble_left > 0) begin
        bubble_left--;
        tx_client <= '0;
      end else if (offering) begin
        tx_client <= make_beat(beat_index);
      end else begin
        tx_client <= '0;
      end
      if (offering && tx_client.tvalid && !tx_client_ready) tx_client <= tx_client;
    end
  end

  // Decisions change at the falling edge, so that one can be placed in the
  // cycle the MAC takes the next frame's first beat.
  always @(negedge clk) begin
    int chosen;
    decision = '0;
    chosen   = -1;
    if (rst_n) begin
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && chosen < 0) begin
          if (!pending[i].at_sof || mac_sof_next || !elt_tb_pkg::traffic_on[Port]) chosen = i;
        end
      end
      if (chosen >= 0) begin
        decision.valid = 1'b1;
        decision.is_abort = pending[chosen].is_abort;
        decision.frame_id = pending[chosen].frame_id;
        if (pending[chosen].at_sof) at_sof_sent++;
        decisions_sent++;
        pending.delete(chosen);
      end
    end
  end

  // Decision events at the edge that samples them
  always @(posedge clk) begin
    if (rst_n && decision.valid) begin
      elt_tb_pkg::sb.add_event(Port, decision.is_abort ? KindAbort : KindCommit, decision.frame_id,
                               1'b0, $realtime);
    end
  end

  function automatic bit idle();
    return !offering && pending.size() == 0;
  endfunction

endmodule
