// Every change at a synchronizer input flips at most one bit
module elt_sync_bit_gray_props #(
    parameter int unsigned Width = 1
) (
    input logic             rst_n,
    input logic [Width-1:0] d
);
  logic             held;
  logic [Width-1:0] d_last;

  fv_step_delay #(
      .Width(Width + 1)
  ) u_last (
      .d({rst_n, d}),
      .q({held, d_last})
  );

  always @* begin
    if (held && rst_n) assert ($countones(d ^ d_last) <= 1);
  end
endmodule

bind elt_sync_bit elt_sync_bit_gray_props #(
    .Width(Width)
) u_gray (
    .rst_n(rst_n),
    .d    (d)
);
