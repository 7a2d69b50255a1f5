// Proof harness of the release matrix: two sources, keys drawn from four bits
module fv_merger_release
  import elt_pkg::*;
  import elt_merger_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      succ_offer,
    input logic [1:0][3:0] succ_code,
    input logic [1:0]      succ_data,
    input logic [1:0]      frontier_valid,
    input logic [1:0][3:0] frontier_code,
    input logic [1:0]      gating,
    input logic [1:0]      port_locked,
    input logic            release_enable
);
  localparam int unsigned Sources = 2;
  localparam int unsigned ProgressBound = 5;

  // A key code is the epoch parity above three bits of nanoseconds. Everything else
  // of the capture is held at zero, so the codes are ordered as the keys are.
  function automatic elt_capture_t code_key(logic [3:0] code);
    elt_capture_t key;
    key       = '0;
    key.epoch = EpochWidth'(code[3]);
    key.ns    = NsWidth'(code[2:0]);
    return key;
  endfunction

  elt_merger_rec_t [Sources-1:0] succ;
  elt_capture_t    [Sources-1:0] frontier;

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      succ[i]         = '0;
      succ[i].kind    = KindTxSof;
      succ[i].key     = code_key(succ_code[i]);
      succ[i].payload = PayloadWidth'(succ_data[i]);
      frontier[i]     = code_key(frontier_code[i]);
    end
  end

  logic            [Sources-1:0] succ_take;
  logic            [Sources-1:0] head_valid;
  logic            [Sources-1:0] head_pop;
  logic                          pop_valid;
  elt_merger_rec_t               pop_rec;

  elt_merger_release #(
      .Sources(Sources)
  ) u_release (
      .clk           (clk),
      .rst_n         (rst_n),
      .succ_offer    (succ_offer),
      .succ          (succ),
      .succ_take     (succ_take),
      .frontier_valid(frontier_valid),
      .frontier      (frontier),
      .gating        (gating),
      .holding       (gating),
      .port_locked   (port_locked),
      .head_valid    (head_valid),
      .head_pop      (head_pop),
      .release_enable(release_enable),
      .pop_valid     (pop_valid),
      .pop_rec       (pop_rec)
  );

  elt_merger_release_props #(
      .Sources      (Sources),
      .ProgressBound(ProgressBound)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .succ_offer    (succ_offer),
      .succ          (succ),
      .succ_take     (succ_take),
      .frontier_valid(frontier_valid),
      .frontier      (frontier),
      .gating        (gating),
      .head_valid    (head_valid),
      .head_pop      (head_pop),
      .release_enable(release_enable),
      .pop_valid     (pop_valid),
      .pop_rec       (pop_rec)
  );

  // The clock toggles in every step and inputs change only at its rising edge.
  // The reset holds for the first steps and is then released for good.
  localparam int unsigned ResetSteps = 4;
  localparam int unsigned InputWidth = $bits(
      {
        rst_n,
        succ_offer,
        succ_code,
        succ_data,
        frontier_valid,
        frontier_code,
        gating,
        port_locked,
        release_enable
      }
  );

  logic [InputWidth-1:0] inputs;
  logic [InputWidth-1:0] inputs_last;
  logic                  clk_last;
  logic                  rst_last;
  logic [ResetSteps-1:0] early;

  assign inputs = {
    rst_n,
    succ_offer,
    succ_code,
    succ_data,
    frontier_valid,
    frontier_code,
    gating,
    port_locked,
    release_enable
  };

  fv_step_delay #(
      .Width(InputWidth + 1 + ResetSteps)
  ) u_last (
      .d({inputs, clk, early[ResetSteps-2:0], 1'b1}),
      .q({inputs_last, clk_last, early})
  );

  assign rst_last = inputs_last[InputWidth-1];

  always @* begin
    assume (clk != clk_last);
    if (!(clk && !clk_last)) assume (inputs == inputs_last);
    if (!early[ResetSteps-1]) begin
      assume (!rst_n);
    end else begin
      assume (!rst_last || rst_n);
    end
  end
endmodule
