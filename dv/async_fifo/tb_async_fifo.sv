// Register-file FIFO test: two streams of 32 rows, and one stream of 4
module tb_async_fifo;
  timeunit 1ps; timeprecision 1ps;

  bit done_32;
  bit done_4;
  int passes_32;
  int passes_4;
  int fails_32;
  int fails_4;

  async_fifo_harness #(
    .Depth  (32),
    .Streams(2)
  ) u_two_streams (
    .done  (done_32),
    .passes(passes_32),
    .fails (fails_32)
  );

  async_fifo_harness #(
    .Depth  (4),
    .Streams(1)
  ) u_one_stream (
    .done  (done_4),
    .passes(passes_4),
    .fails (fails_4)
  );

  initial begin
    wait (done_32 && done_4);
    $display("%0d passed, %0d failed", passes_32 + passes_4, fails_32 + fails_4);
    if (fails_32 + fails_4 != 0) begin
      $fatal(1, "async FIFO test failed");
    end
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "async FIFO test timed out");
  end

endmodule
