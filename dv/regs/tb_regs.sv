// Register block test: the default, minimal and extended builds side by side
module tb_regs;
  import elt_pkg::*;

  logic        default_done;
  logic        minimal_done;
  logic        extended_done;
  int unsigned default_passed;
  int unsigned default_failed;
  int unsigned minimal_passed;
  int unsigned minimal_failed;
  int unsigned extended_passed;
  int unsigned extended_failed;

  regs_env #(
    .Cfg (DefaultCfg),
    .Name("default"),
    .Seed(1)
  ) u_default (
    .done  (default_done),
    .passed(default_passed),
    .failed(default_failed)
  );

  regs_env #(
    .Cfg (MinimalCfg),
    .Name("minimal"),
    .Seed(2)
  ) u_minimal (
    .done  (minimal_done),
    .passed(minimal_passed),
    .failed(minimal_failed)
  );

  regs_env #(
    .Cfg (ExtendedCfg),
    .Name("extended"),
    .Seed(3)
  ) u_extended (
    .done  (extended_done),
    .passed(extended_passed),
    .failed(extended_failed)
  );

  initial begin
    int unsigned passed;
    int unsigned failed;
    wait (default_done === 1'b1 && minimal_done === 1'b1 && extended_done === 1'b1);
    passed = default_passed + minimal_passed + extended_passed;
    failed = default_failed + minimal_failed + extended_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regs: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_regs: timed out");
  end
endmodule
