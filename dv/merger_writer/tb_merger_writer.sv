// Event writer test: a TX writer with two lanes and an RX writer
module tb_merger_writer;
  timeunit 1ps; timeprecision 1ps;
  import elt_merger_pkg::*;

  bit done_tx;
  bit done_rx;
  int passes_tx;
  int passes_rx;
  int fails_tx;
  int fails_rx;

  merger_writer_harness #(
      .Lanes       (2),
      .PayloadWidth(TxPayloadWidth),
      .Depth       (16),
      .FrontierLag (0)
  ) u_tx (
      .done  (done_tx),
      .passes(passes_tx),
      .fails (fails_tx)
  );

  rx_writer_harness #(
      .Depth(4)
  ) u_rx (
      .done  (done_rx),
      .passes(passes_rx),
      .fails (fails_rx)
  );

  initial begin
    wait (done_tx && done_rx);
    $display("%0d passed, %0d failed", passes_tx + passes_rx, fails_tx + fails_rx);
    if (fails_tx + fails_rx != 0) begin
      $fatal(1, "event writer test failed");
    end
    $finish;
  end

  initial begin
    #2s;
    $fatal(1, "event writer test timed out");
  end

endmodule
