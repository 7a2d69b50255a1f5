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

  assign plan_commit = plan_stage[Stages-1] & plan_busy & ~step_cmd_valid & ~in_reset[plan_port];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy        <= 1'b0;
      plan_port        <= '0;
      plan_stage       <= '0;
      plan_csec        <= '0;
      plan_cns         <= '0;
      plan_epoch       <= '0;
      plan_cap_quarter <= '0;
      buf_result_due   <= 1'b0;
    end else begin
      plan_stage     <= step_cmd_valid ? '0 : {plan_stage[Stages-2:0], plan_start};
      buf_result_due <= step_cmd_valid;

      if (plan_start) begin
        plan_busy        <= 1'b1;
        plan_port        <= start_port;
        plan_csec        <= start_add_sec;
        plan_cns         <= start_add_ns;
        plan_epoch       <= start_epoch;
        plan_cap_quarter <= phc_sec[LowSecWidth-1-:2];
      end

      if (plan_commit || step_cmd_valid) begin
        plan_busy <= 1'b0;
      end
    end
  end

  // Buffer. A plan only starts with the buffer idle, and a PHC step takes
  // it over from a plan at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_buf   <= '0;
      result_top <= 1'b0;
    end else begin
      if (step_cmd_valid) begin
        step_buf.apply_sec                  <= step_cmd.apply_sec[PtApplySecWidth-1:0];
        step_buf.apply_ns                   <= step_cmd.apply_ns;
        step_buf.new_epoch                  <= step_cmd.new_epoch;
        step_buf.new_high_sec               <= step_cmd.new_high_sec;
        step_buf.result_sec                 <= step_cmd.apply_sec + cmd_csec;
        {result_top, step_buf.result_ns}    <= (NsWidth + 1)'(step_cmd.apply_ns)
                                             + (NsWidth + 1)'(cmd_cns);
      end else if (plan_start) begin
        step_buf.apply_sec    <= PtApplySecWidth'(start_sec + LowSecWidth'(start_wrap));
        step_buf.result_sec   <= start_sec + LowSecWidth'(start_wrap) + start_add_sec;
        step_buf.apply_ns     <= start_t_ns;
        step_buf.new_epoch    <= start_epoch;
        step_buf.new_high_sec <= phc_sec[SecWidth-1-:HighSecWidth];
      end else if (plan_stage[0]) begin
        {result_top, step_buf.result_ns} <= (NsWidth + 1)'(step_buf.apply_ns)
                                          + (NsWidth + 1)'(plan_cns);
      end else if (buf_result_due || plan_stage[1]) begin
        result_top          <= 1'b0;
        step_buf.result_sec <= step_buf.result_sec + LowSecWidth'(result_wrap);
        if (result_wrap) begin
          step_buf.result_ns <= result_over[NsWidth-1:0];
        end
      end else if (plan_stage[2]) begin
        // Result in another 1,024 s block than the PHC at the marker
        if (high_up) begin
          step_buf.new_high_sec <= step_buf.new_high_sec ^ high_ones;
        end else if (high_down) begin
          step_buf.new_high_sec <= step_buf.new_high_sec ^ high_zeros;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The result words go down at least two handshakes after the step is loaded
  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> !buf_result_due)
  else $error("port-only step planned over a PHC step result");
`endif
endmodule
