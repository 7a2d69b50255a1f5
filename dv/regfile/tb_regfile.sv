// Register file wrapper test: shapes of every macro arrangement, on two
// asynchronous clocks and on one shared clock
module tb_regfile;
  timeunit 1ns; timeprecision 1fs;

  localparam int unsigned Harnesses = 6;

  logic                        core_clk;
  logic                        port_clk;
  logic        [Harnesses-1:0] harness_done;
  int unsigned                 harness_passed[Harnesses];
  int unsigned                 harness_failed[Harnesses];
  logic                        model_done;
  int unsigned                 model_passed;
  int unsigned                 model_failed;

  regfile_clocks u_clocks (
    .core_clk(core_clk),
    .port_clk(port_clk)
  );

  // Completion FIFO shape: two narrow macros side by side, one clock
  regfile_harness #(
    .Words     (16),
    .Width     (80),
    .Name      ("16x80 one clock"),
    .HitPercent(30)
  ) u_16x80 (
    .wr_clk(core_clk),
    .rd_clk(core_clk),
    .done  (harness_done[0]),
    .passed(harness_passed[0]),
    .failed(harness_failed[0])
  );

  regfile_harness #(
    .Words     (32),
    .Width     (46),
    .Name      ("32x46 one clock"),
    .HitPercent(30)
  ) u_32x46 (
    .wr_clk(port_clk),
    .rd_clk(port_clk),
    .done  (harness_done[1]),
    .passed(harness_passed[1]),
    .failed(harness_failed[1])
  );

  // Two banks of the narrow macro
  regfile_harness #(
    .Words(64),
    .Width(40),
    .Name ("64x40")
  ) u_64x40 (
    .wr_clk(port_clk),
    .rd_clk(core_clk),
    .done  (harness_done[2]),
    .passed(harness_passed[2]),
    .failed(harness_failed[2])
  );

  regfile_harness #(
    .Words(64),
    .Width(64),
    .Name ("64x64")
  ) u_64x64 (
    .wr_clk(core_clk),
    .rd_clk(port_clk),
    .done  (harness_done[3]),
    .passed(harness_passed[3]),
    .failed(harness_failed[3])
  );

  regfile_harness #(
    .Words(128),
    .Width(64),
    .Name ("128x64")
  ) u_128x64 (
    .wr_clk(port_clk),
    .rd_clk(core_clk),
    .done  (harness_done[4]),
    .passed(harness_passed[4]),
    .failed(harness_failed[4])
  );

  // Two banks of two 128-row macros side by side
  regfile_harness #(
    .Words     (256),
    .Width     (70),
    .Name      ("256x70"),
    .Operations(8000)
  ) u_256x70 (
    .wr_clk(port_clk),
    .rd_clk(core_clk),
    .done  (harness_done[5]),
    .passed(harness_passed[5]),
    .failed(harness_failed[5])
  );

  regfile_model_check u_model_check (
    .done  (model_done),
    .passed(model_passed),
    .failed(model_failed)
  );

  initial begin
    int unsigned passed;
    int unsigned failed;
    wait (harness_done === '1 && model_done === 1'b1);
    passed = model_passed;
    failed = model_failed;
    for (int h = 0; h < Harnesses; h++) begin
      passed += harness_passed[h];
      failed += harness_failed[h];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regfile: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb_regfile: timed out");
  end

endmodule
