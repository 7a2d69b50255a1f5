// Step buffer and planner of port-only steps for the port time core
//
// A PHC step is copied into the buffer with its delta turned into a positive
// add modulo 1,024 s, and the stepped time at T is formed in the two cycles
// after. A port-only step is planned over five cycles from the marker's mirror
// time and the add that takes its error out, with T the marker time plus the
// step lead and the high seconds those of the PHC at T.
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
  output logic         [    NsWidth-1:0] plan_cns
);

  localparam int unsigned SumWidth = NsWidth + 2;
  localparam logic [NsWidth:0] LeadNs = (NsWidth + 1)'(StepLeadNs);

  assign cmd_csec = step_cmd.add_sec;
  assign cmd_cns  = step_cmd.add_ns;

  // T plus the add, shared by PHC steps and the planner, and brought back
  // under a second in the cycle after
  logic [ LowSecWidth-1:0] sum_sec;
  logic [     NsWidth:0]   sum_ns;
  logic [ SumWidth-1:0]    sum_over;
  logic                    sum_wrap;
  logic [ LowSecWidth-1:0] norm_sec;
  logic [     NsWidth-1:0] norm_ns;
  logic                    buf_result_due;

  always_comb begin
    sum_over = SumWidth'(sum_ns) - SumWidth'(NsPerSec);
    sum_wrap = !sum_over[SumWidth-1];
    norm_ns  = sum_wrap ? sum_over[NsWidth-1:0] : sum_ns[NsWidth-1:0];
    norm_sec = sum_sec + LowSecWidth'(sum_wrap);
  end

  // Planner for port-only steps: T is the marker's local time plus the step
  // lead, and the high seconds are those of the PHC at T
  logic [ LowSecWidth-1:0] plan_t_sec;
  logic [       NsWidth:0] plan_t_ns;
  logic [  EpochWidth-1:0] plan_epoch;
  logic [HighSecWidth-1:0] plan_high;
  logic [             1:0] plan_cap_quarter;
  logic [             1:0] plan_result_quarter;
  logic [             4:0] plan_stage;

  assign plan_result_quarter = sum_sec[LowSecWidth-1-:2];
  assign plan_commit = plan_stage[4] & plan_busy & ~step_cmd_valid & ~in_reset[plan_port];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy        <= 1'b0;
      plan_port        <= '0;
      plan_stage       <= '0;
      plan_t_sec       <= '0;
      plan_t_ns        <= '0;
      plan_csec        <= '0;
      plan_cns         <= '0;
      plan_epoch       <= '0;
      plan_high        <= '0;
      plan_cap_quarter <= '0;
      sum_sec          <= '0;
      sum_ns           <= '0;
      buf_result_due   <= 1'b0;
    end else begin
      plan_stage     <= step_cmd_valid ? '0 : {plan_stage[3:0], plan_start};
      buf_result_due <= step_cmd_valid;

      if (plan_start) begin
        plan_busy        <= 1'b1;
        plan_port        <= start_port;
        plan_t_sec       <= start_sec;
        plan_t_ns        <= (NsWidth + 1)'(start_ns) + LeadNs;
        plan_csec        <= start_add_sec;
        plan_cns         <= start_add_ns;
        plan_epoch       <= start_epoch;
        plan_high        <= phc_sec[SecWidth-1-:HighSecWidth];
        plan_cap_quarter <= phc_sec[LowSecWidth-1-:2];
      end

      // T into range
      if (plan_stage[0]) begin
        if (plan_t_ns >= (NsWidth + 1)'(NsPerSec)) begin
          plan_t_ns  <= plan_t_ns - (NsWidth + 1)'(NsPerSec);
          plan_t_sec <= plan_t_sec + LowSecWidth'(1);
        end
      end

      // T plus delta, then under a second
      if (step_cmd_valid) begin
        sum_sec <= step_cmd.apply_sec + cmd_csec;
        sum_ns  <= (NsWidth + 1)'(step_cmd.apply_ns) + (NsWidth + 1)'(cmd_cns);
      end else if (plan_stage[1]) begin
        sum_sec <= plan_t_sec + plan_csec;
        sum_ns  <= plan_t_ns + (NsWidth + 1)'(plan_cns);
      end else if (plan_stage[2]) begin
        sum_sec <= norm_sec;
        sum_ns  <= (NsWidth + 1)'(norm_ns);
      end

      // High seconds of the result, moved when it is in another 1,024 s
      // block than the PHC at the marker
      if (plan_stage[3]) begin
        if (plan_cap_quarter == 2'b11 && plan_result_quarter == 2'b00) begin
          plan_high <= plan_high + HighSecWidth'(1);
        end else if (plan_cap_quarter == 2'b00 && plan_result_quarter == 2'b11) begin
          plan_high <= plan_high - HighSecWidth'(1);
        end
      end

      if (plan_stage[4] || step_cmd_valid) begin
        plan_busy <= 1'b0;
      end
    end
  end

  // The result of a PHC step is filled in a cycle after the rest, long
  // before its words go down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_buf <= '0;
    end else begin
      if (step_cmd_valid) begin
        step_buf.apply_sec    <= step_cmd.apply_sec;
        step_buf.apply_ns     <= step_cmd.apply_ns;
        step_buf.new_epoch    <= step_cmd.new_epoch;
        step_buf.new_high_sec <= step_cmd.new_high_sec;
      end else if (plan_commit) begin
        step_buf.apply_sec    <= plan_t_sec;
        step_buf.apply_ns     <= plan_t_ns[NsWidth-1:0];
        step_buf.result_sec   <= sum_sec;
        step_buf.result_ns    <= sum_ns[NsWidth-1:0];
        step_buf.new_epoch    <= plan_epoch;
        step_buf.new_high_sec <= plan_high;
      end else if (buf_result_due) begin
        step_buf.result_sec <= norm_sec;
        step_buf.result_ns  <= norm_ns;
      end
    end
  end

`ifndef SYNTHESIS
  // The result words go down at least two handshakes after the step is loaded
  assert property (@(posedge clk) disable iff (!rst_n) plan_commit |-> !buf_result_due)
  else $error("port-only step committed over a PHC step result");
`endif
endmodule
