`timescale 1ns / 1fs
// MAC TX side: backpressure, frame starts and their true line times
module elt_mac_tx_sink
  import elt_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  elt_axis_tx_t tx_mac,
    output logic         tx_mac_ready,
    output logic         sof_next
);

  bit in_frame;
  int ifg_left;
  bit ifg_long;
  int sofs;
  int two_step_sofs;
  int beat_in_frame;
  int stall_left;

  initial begin
    tx_mac_ready = 1'b0;
    in_frame = 0;
    ifg_left = 0;
    ifg_long = 0;
    beat_in_frame = 0;
    stall_left = 0;
  end

  assign sof_next = tx_mac.tvalid && tx_mac_ready && !in_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame = 0;
      ifg_left = 0;
      beat_in_frame = 0;
      stall_left = 0;
      tx_mac_ready <= 1'b0;
    end else begin
      if (tx_mac.tvalid && tx_mac_ready) begin
        elt_tb_pkg::tb_beat_t seen;
        seen.data = tx_mac.tdata;
        seen.keep = tx_mac.tkeep;
        seen.last = tx_mac.tlast;
        seen.user = in_frame ? '0 : tx_mac.tuser;
        if (!in_frame)
          elt_tb_pkg::ptp.tx_sof(Port, tx_mac.tuser.frame_id, tx_mac.tuser.two_step, $realtime);
        elt_tb_pkg::tx_beat(Port, 1'b1, seen);
        if (!in_frame) begin
          sofs++;
          if (tx_mac.tuser.two_step) begin
            two_step_sofs++;
            elt_tb_pkg::two_step_sof(Port, tx_mac.tuser.frame_id, $realtime);
          end else begin
            elt_tb_pkg::sb.add_event(Port, KindTxSof, tx_mac.tuser.frame_id,
                                     tx_mac.tuser.speculative, $realtime);
          end
        end
        in_frame = !tx_mac.tlast;
        beat_in_frame = in_frame ? beat_in_frame + 1 : 0;
        if (in_frame && elt_tb_pkg::tx_stall_beats[Port][beat_in_frame[3:0]] && beat_in_frame < 16)
          stall_left = 1 + int'($urandom % 2);
        // Preamble and gap of a minimum-size frame: 2 and 3 cycles in turn
        if (tx_mac.tlast && elt_tb_pkg::ifg_mode[Port]) begin
          ifg_long = !ifg_long;
          ifg_left = ifg_long ? 3 : 2;
        end
      end
      if (ifg_left > 0) begin
        ifg_left--;
        tx_mac_ready <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        tx_mac_ready <= 1'b0;
      end else begin
        tx_mac_ready <= (int'($urandom % 100) >= elt_tb_pkg::ready_low_pct[Port]);
      end
    end
  end

endmodule
