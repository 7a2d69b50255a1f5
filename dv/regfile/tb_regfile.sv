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

  // Shapes: the completion FIFO's (two narrow macros side by side) and the
  // narrow macro alone on one clock, then two banks of the narrow macro, the
  // 64-row and 128-row macros, and two banks of two 128-row macros side by
  // side, each on the two asynchronous clocks
  localparam int unsigned ShapeWords[Harnesses] = '{16, 32, 64, 64, 128, 256};
  localparam int unsigned ShapeWidth[Harnesses] = '{80, 46, 40, 64, 64, 70};
  localparam bit OneClock[Harnesses] = '{1, 1, 0, 0, 0, 0};
  localparam bit WriteOnPort[Harnesses] = '{0, 1, 1, 0, 1, 1};
  localparam int unsigned Operations[Harnesses] = '{4000, 4000, 4000, 4000, 4000, 8000};

  for (genvar h = 0; h < Harnesses; h++) begin : g_shape
    logic wr_clk;
    logic rd_clk;

    assign wr_clk = WriteOnPort[h] ? port_clk : core_clk;
    assign rd_clk = OneClock[h] ? wr_clk : (WriteOnPort[h] ? core_clk : port_clk);

    regfile_harness #(
      .Words     (ShapeWords[h]),
      .Width     (ShapeWidth[h]),
      .Operations(Operations[h]),
      .HitPercent(OneClock[h] ? 30 : 0)
    ) u_harness (
      .wr_clk(wr_clk),
      .rd_clk(rd_clk),
      .done  (harness_done[h]),
      .passed(harness_passed[h]),
      .failed(harness_failed[h])
    );
  end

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
