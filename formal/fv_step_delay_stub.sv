// Port list of fv_step_delay, which the proofs read as plain Verilog
module fv_step_delay #(
    parameter int Width = 1
) (
    input  logic [Width-1:0] d,
    output logic [Width-1:0] q
);
endmodule
