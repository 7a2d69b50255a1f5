// Cycle watchdog of a bench with a clock clk and a budget CycleBudget
  longint unsigned clock_cycles = 0;

  always @(posedge clk) begin
    clock_cycles++;
    if (clock_cycles > CycleBudget) begin
      $fatal(1, "%m: still running after %0d cycles", CycleBudget);
    end
  end
