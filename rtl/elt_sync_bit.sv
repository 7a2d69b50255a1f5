// Multi-flop bit synchronizer
module elt_sync_bit #(
  parameter int unsigned Width = 1,
  parameter int unsigned Stages = 2,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] d,
  output logic [Width-1:0] q
);

  // Even stages hold the complement. The library's flip-flops have only an
  // inverted output, so the first stage takes a source register's output and
  // each stage feeds the next with no gate between them, which also keeps the
  // settling time whole. An inverter on q usually folds into its reader.
  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Stages; i++) begin
        stage_q[i] <= i[0] ? ResetValue : ~ResetValue;
      end
    end else begin
      stage_q[0] <= ~d;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_q[i] <= ~stage_q[i-1];
      end
    end
  end

  if (Stages[0]) begin : g_inverted_last
    assign q = ~stage_q[Stages-1];
  end else begin : g_true_last
    assign q = stage_q[Stages-1];
  end

`ifndef SYNTHESIS
  if (Stages < 2) begin : g_bad_stages
    $error("elt_sync_bit needs at least two stages");
  end
`endif

endmodule
