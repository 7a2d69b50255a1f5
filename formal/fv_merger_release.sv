// Proof harness of the release matrix: two sources, keys drawn from four bits
`include "fv_clocked_inputs.svh"

module fv_merger_release
  import elt_pkg::*;
  import elt_merger_pkg::*;
  import fv_merger_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      succ_offer,
    input logic [1:0][3:0] succ_code,
    input logic [1:0]      succ_data,
    input logic [1:0]      frontier_valid,
    input logic [1:0][3:0] frontier_code,
    input logic [1:0]      gating,
    input logic [1:0]      holding,
    input logic [1:0]      port_locked,
    input logic            release_enable
);
  localparam int unsigned Sources = 2;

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

  elt_merger_release #(.Sources(Sources)) u_release (.*);

  // The clock toggles in every step and inputs change only at its rising edge
  `FV_CLOCKED_INPUTS({succ_offer, succ_code, succ_data, frontier_valid, frontier_code, gating,
                     holding, port_locked, release_enable})
endmodule
