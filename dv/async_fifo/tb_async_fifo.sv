// Asynchronous FIFO test at depths 16 and 4
module tb_async_fifo;
  timeunit 1ps; timeprecision 1ps;

  bit done_16;
  bit done_4;
  int passes_16;
  int passes_4;
  int fails_16;
  int fails_4;

  async_fifo_harness #(
    .Depth(16)
  ) u_depth_16 (
    .done  (done_16),
    .passes(passes_16),
    .fails (fails_16)
  );

  async_fifo_harness #(
    .Depth(4)
  ) u_depth_4 (
    .done  (done_4),
    .passes(passes_4),
    .fails (fails_4)
  );

  initial begin
    wait (done_16 && done_4);
    $display("%0d passed, %0d failed", passes_16 + passes_4, fails_16 + fails_4);
    if (fails_16 + fails_4 != 0) begin
      $fatal(1, "async FIFO test failed");
    end
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "async FIFO test timed out");
  end

endmodule
