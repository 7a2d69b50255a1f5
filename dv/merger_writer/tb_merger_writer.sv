// Port writer test of both event streams
module tb_merger_writer;
  timeunit 1ps; timeprecision 1ps;

  bit done;
  int passes;
  int fails;

  merger_writer_harness #(
      .Depth(32)
  ) u_port (
      .done  (done),
      .passes(passes),
      .fails (fails)
  );

  initial begin
    wait (done);
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "event writer test failed");
    end
    $finish;
  end

  initial begin
    #2s;
    $fatal(1, "event writer test timed out");
  end

endmodule
