// Free inputs of a harness as a synchronous driver gives them
module fv_clocked_inputs #(
    parameter int unsigned Width = 1,
    parameter int unsigned ResetSteps = 4,
    parameter bit FreeClock = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] inputs,
    output logic             started
);
  logic [     Width-1:0] inputs_last;
  logic                  clk_last;
  logic                  rst_last;
  logic [ResetSteps-1:0] early;

  fv_step_delay #(
      .Width(Width + 2 + ResetSteps)
  ) u_last (
      .d({inputs, rst_n, clk, early[ResetSteps-2:0], 1'b1}),
      .q({inputs_last, rst_last, clk_last, early})
  );

  assign started = early[ResetSteps-1];

  // The reset holds while the clock toggles in the first steps and is then
  // released for good. With a free clock the clock may pause after that.
  always @* begin
    if (!FreeClock || !started) assume (clk != clk_last);
    if (!(clk && !clk_last)) assume (inputs == inputs_last && rst_n == rst_last);
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (!rst_last || rst_n);
    end
  end
endmodule
