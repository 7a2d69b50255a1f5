// Step buffer and planner of port-only steps for the port time core
//
// A PHC step is copied into the buffer, and the stepped time at T is formed in
// the two cycles after. A port-only step is planned in the buffer itself over
// four cycles from the marker's mirror time and the add that takes its error
// out, with T the marker time plus the step lead and the high seconds those of
// the PHC at T.
module elt_port_time_planner
  import elt_pkg::*;
#(
  parameter int unsigned NumPorts    = 4,
  parameter int unsigned PortIdWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
  input logic clk,
  input logic rst_n,

  // Port-only step request
  input logic                   plan_start,
  input logic [PortIdWidth-1:0] start_port,
  input logic [LowSecWidth-1:0] start_sec,
  input logic [    NsWidth-1:0] start_ns,
  input logic [LowSecWidth-1:0] start_add_sec,
  input logic [    NsWidth-1:0] start_add_ns,
  input logic [ EpochWidth-1:0] start_epoch,

  // PHC seconds and steps. Only the high seconds and the top two bits of
  // the low seconds are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic          [SecWidth-1:0] phc_sec,
  /* verilator lint_on UNUSEDSIGNAL */
  input elt_step_cmd_t                step_cmd,
  input logic                         step_cmd_valid,
  input logic          [NumPorts-1:0] in_reset,

  // Planner state and the buffer
  output logic                           plan_busy,
  output logic         [PortIdWidth-1:0] plan_port,
  output logic                           plan_commit,
  output elt_pt_step_t                   step_buf,
  output logic         [LowSecWidth-1:0] cmd_csec,
  output logic         [    NsWidth-1:0] cmd_cns,
  output logic         [LowSecWidth-1:0] plan_csec,
  output logic         [    NsWidth-1:0] plan_cns,
  output logic         [ EpochWidth-1:0] plan_epoch
);

  localparam int unsigned SumWidth = NsWidth + 2;
  localparam int unsigned Stages = 3;
  localparam logic [NsWidth-1:0] LeadWrapNs = NsPerSec - StepLeadNs;

  assign cmd_csec = step_cmd.add_sec;
  assign cmd_cns  = step_cmd.add_ns;

  // Stepped time in the buffer, brought back under a second in the cycle
  // after its sum
  logic                   result_top;
  logic [   SumWidth-1:0] result_over;
  logic                   result_wrap;
  logic                   buf_result_due;

  always_comb begin
    result_over = SumWidth'({result_top, step_buf.result_ns}) - SumWidth'(NsPerSec);
    result_wrap = !result_over[SumWidth-1];
  end

  // T of a port-only step, the marker time plus the lead
  logic             start_wrap;
  logic [NsWidth-1:0] start_t_ns;

  always_comb begin
    start_wrap = start_ns >= LeadWrapNs;
    start_t_ns = start_wrap ? start_ns - LeadWrapNs : start_ns + StepLeadNs;
  end

  // High seconds one up or down, with the select at the last gate
  logic [HighSecWidth-1:0] high_ones;
  logic [HighSecWidth-1:0] high_zeros;
  logic                    high_up;
  logic                    high_down;
  logic [             1:0] plan_cap_quarter;
  logic [             1:0] result_quarter;

  function automatic logic [HighSecWidth-1:0] ones_below(input logic [HighSecWidth-1:0] value);
    logic [HighSecWidth-1:0] ones;
    ones[0] = 1'b1;
    for (int unsigned i = 1; i < HighSecWidth; i++) begin
      ones[i] = ones[i-1] & value[i-1];
    end
    return ones;
  endfunction

  always_comb begin
    high_ones  = ones_below(step_buf.new_high_sec);
    high_zeros = ones_below(~step_buf.new_high_sec);
    result_quarter = step_buf.result_sec[LowSecWidth-1-:2];
    high_up   = plan_cap_quarter == 2'b11 && result_quarter == 2'b00;
    high_down = plan_cap_quarter == 2'b00 && result_quarter == 2'b11;
  end

  // Planner stages: the sum, under a second, the high seconds
  logic [Stages-1:0] plan_stage;
  logic              plan_drop;

  // A reset of the plan's port drops the plan and frees the planner at once.
  // Holding off the commit alone would leave the planner busy with no stage
  // running, and no port-only step could start until the next PHC step.
  assign plan_drop   = plan_busy & in_reset[plan_port];
  assign plan_commit = plan_stage[Stages-1] & plan_busy & ~step_cmd_valid & ~plan_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy      <= 1'b0;
      plan_port      <= '0;
      plan_stage     <= '0;
      buf_result_due <= 1'b0;
    end else begin
      plan_stage     <= (step_cmd_valid || plan_drop) ? '0 : {plan_stage[Stages-2:0], plan_start};
      buf_result_due <= step_cmd_valid;

      if (plan_start) begin
        plan_busy <= 1'b1;
        plan_port <= start_port;
      end

      if (plan_commit || plan_drop || step_cmd_valid) begin
        plan_busy <= 1'b0;
      end
    end
  end

  // Plan operands, data read only while the plan or its step is live
  logic plan_clk;

  elt_clock_gate u_plan_gate (
    .clk        (clk),
    .enable     (plan_start),
    .test_enable(1'b0),
    .gated_clk  (plan_clk)
  );

  always_ff @(posedge plan_clk) begin
    plan_csec        <= start_add_sec;
    plan_cns         <= start_add_ns;
    plan_epoch       <= start_epoch;
    plan_cap_quarter <= phc_sec[LowSecWidth-1-:2];
  end

  // Buffer. A plan only starts with the buffer idle, and a PHC step takes
  // it over from a plan at once. The buffer is data, written in clock-gated
  // groups by the first of these that holds.
  logic take_cmd;
  logic take_plan;
  logic take_sum;
  logic take_wrap;
  logic take_high;

  always_comb begin
    take_cmd  = step_cmd_valid;
    take_plan = !take_cmd && plan_start;
    take_sum  = !take_cmd && !plan_start && plan_stage[0];
    take_wrap = !take_cmd && !plan_start && !plan_stage[0] && (buf_result_due || plan_stage[1]);
    take_high = !take_cmd && !plan_start && !plan_stage[0] && !(buf_result_due || plan_stage[1])
             && plan_stage[2] && (high_up || high_down);
  end

  logic                       apply_clk;
  logic                       high_clk;
  logic                       result_sec_clk;
  logic                       result_ns_clk;
  logic [PtApplySecWidth-1:0] buf_apply_sec;
  logic [        NsWidth-1:0] buf_apply_ns;
  logic [     EpochWidth-1:0] buf_new_epoch;
  logic [   HighSecWidth-1:0] buf_high_sec;
  logic [    LowSecWidth-1:0] buf_result_sec;
  logic [        NsWidth-1:0] buf_result_ns;
  logic [          NsWidth:0] cmd_result_sum;
  logic [          NsWidth:0] plan_result_sum;

  assign step_buf = '{
          new_high_sec: buf_high_sec,
          new_epoch: buf_new_epoch,
          result_sec: buf_result_sec,
          result_ns: buf_result_ns,
          apply_sec: buf_apply_sec,
          apply_ns: buf_apply_ns
      };

  assign cmd_result_sum  = (NsWidth + 1)'(step_cmd.apply_ns) + (NsWidth + 1)'(cmd_cns);
  assign plan_result_sum = (NsWidth + 1)'(buf_apply_ns) + (NsWidth + 1)'(plan_cns);

  elt_clock_gate u_apply_gate (
    .clk        (clk),
    .enable     (take_cmd | take_plan),
    .test_enable(1'b0),
    .gated_clk  (apply_clk)
  );

  elt_clock_gate u_high_gate (
    .clk        (clk),
    .enable     (take_cmd | take_plan | take_high),
    .test_enable(1'b0),
    .gated_clk  (high_clk)
  );

  elt_clock_gate u_result_sec_gate (
    .clk        (clk),
    .enable     (take_cmd | take_plan | take_wrap),
    .test_enable(1'b0),
    .gated_clk  (result_sec_clk)
  );

  elt_clock_gate u_result_ns_gate (
    .clk        (clk),
    .enable     (take_cmd | take_sum | (take_wrap & result_wrap)),
    .test_enable(1'b0),
    .gated_clk  (result_ns_clk)
  );

  always_ff @(posedge apply_clk) begin
    if (take_cmd) begin
      buf_apply_sec <= step_cmd.apply_sec[PtApplySecWidth-1:0];
      buf_apply_ns  <= step_cmd.apply_ns;
      buf_new_epoch <= step_cmd.new_epoch;
    end else begin
      buf_apply_sec <= PtApplySecWidth'(start_sec + LowSecWidth'(start_wrap));
      buf_apply_ns  <= start_t_ns;
      buf_new_epoch <= start_epoch;
    end
  end

  // Result in another 1,024 s block than the PHC at the marker
  always_ff @(posedge high_clk) begin
    if (take_cmd) begin
      buf_high_sec <= step_cmd.new_high_sec;
    end else if (take_plan) begin
      buf_high_sec <= phc_sec[SecWidth-1-:HighSecWidth];
    end else if (high_up) begin
      buf_high_sec <= buf_high_sec ^ high_ones;
    end else begin
      buf_high_sec <= buf_high_sec ^ high_zeros;
    end
  end

  always_ff @(posedge result_sec_clk) begin
    if (take_cmd) begin
      buf_result_sec <= step_cmd.apply_sec + cmd_csec;
    end else if (take_plan) begin
      buf_result_sec <= start_sec + LowSecWidth'(start_wrap) + start_add_sec;
    end else begin
      buf_result_sec <= buf_result_sec + LowSecWidth'(result_wrap);
    end
  end

  always_ff @(posedge result_ns_clk) begin
    if (take_cmd) begin
      buf_result_ns <= cmd_result_sum[NsWidth-1:0];
    end else if (take_sum) begin
      buf_result_ns <= plan_result_sum[NsWidth-1:0];
    end else begin
      buf_result_ns <= result_over[NsWidth-1:0];
    end
  end

  // The sum's top bit waits for the wrap in the cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_top <= 1'b0;
    end else if (take_cmd) begin
      result_top <= cmd_result_sum[NsWidth];
    end else if (take_sum) begin
      result_top <= plan_result_sum[NsWidth];
    end else if (take_wrap) begin
      result_top <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Every plan ends in its commit, a drop or a PHC step, so the planner is
  // never busy past its last stage
  assert property (@(posedge clk) disable iff (!rst_n) plan_busy [* Stages] |=> !plan_busy)
  else $error("planner busy past its last stage, port %0d", plan_port);

  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> !plan_busy)
  else $error("port-only step planned while the planner is busy");

  // The result words go down at least two handshakes after the step is loaded
  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> !buf_result_due)
  else $error("port-only step planned over a PHC step result");
`endif
endmodule
