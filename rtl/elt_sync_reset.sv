// Reset synchronizer, release always synchronous, assertion optionally synchronous
module elt_sync_reset #(
  parameter int unsigned Stages = 2,
  parameter bit SyncAssert = 1'b0
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);

  // Odd stages hold the complement, so that each flip-flop's inverted output
  // drives the next stage with no gate between them
  function automatic logic [Stages-1:0] odd_stages();
    logic [Stages-1:0] odd;
    for (int unsigned i = 0; i < Stages; i++) begin
      odd[i] = i[0];
    end
    return odd;
  endfunction

  localparam logic [Stages-1:0] OddStages = odd_stages();

  logic [Stages-1:0] stage_q;
  logic [Stages-1:0] stage_d;

  always_comb begin
    stage_d[0] = SyncAssert ? rst_n_in : 1'b1;
    for (int unsigned i = 1; i < Stages; i++) begin
      stage_d[i] = ~stage_q[i-1];
    end
  end

  if (SyncAssert) begin : g_sync_assert
    // No reset on these flops, because they generate it. The output is known
    // once the clock has run Stages cycles with rst_n_in low.
    always_ff @(posedge clk) begin
      stage_q <= stage_d;
    end
  end else begin : g_async_assert
    always_ff @(posedge clk or negedge rst_n_in) begin
      if (!rst_n_in) begin
        stage_q <= OddStages;
      end else begin
        stage_q <= stage_d;
      end
    end
  end

  if (Stages[0]) begin : g_true_last
    assign rst_n_out = stage_q[Stages-1];
  end else begin : g_inverted_last
    assign rst_n_out = ~stage_q[Stages-1];
  end

`ifndef SYNTHESIS
  if (Stages < 2) begin : g_bad_stages
    $error("elt_sync_reset needs at least two stages");
  end

  if (SyncAssert) begin : g_sync_assert_check
    a_assert_follows :
    assert property (@(posedge clk) !rst_n_in [* Stages + 1] |-> !rst_n_out)
    else $error("reset input held low but output not asserted");

    a_release_follows :
    assert property (@(posedge clk) rst_n_in [* Stages + 1] |-> rst_n_out)
    else $error("reset input released but output not released");
  end else begin : g_async_assert_check
    // Checked from the second edge on. From an unknown start with rst_n_in
    // already low there is no falling edge, and the first clock edge clears
    // the flops.
    a_assert_async :
    assert property (@(posedge clk) 1'b1 ##1 !rst_n_in |-> !rst_n_out)
    else $error("reset output not asserted with its input");

    // A reset pulse between two edges of a stopped clock clears the flops
    // without any edge seeing the input low, so the falls are counted
    int unsigned falls;

    initial falls = 0;
    always @(negedge rst_n_in) falls <= falls + 1;

    a_release_follows :
    assert property (@(posedge clk) (rst_n_in && $stable(falls)) [* Stages + 1] |-> rst_n_out)
    else $error("reset input released but output not released");
  end
`endif

endmodule
