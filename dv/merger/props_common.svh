// Record helpers and check forms of the merger property modules

// Records the output re-times or that the pre-merge never drops
function automatic logic retimed(elt_merger_rec_t rec);
  return rec.at_last || rec.kind == KindExcl;
endfunction

function automatic elt_capture_t later(elt_capture_t a, elt_capture_t b);
  return key_before(a, b) ? b : a;
endfunction

// A promise is what a neighbour gives. The proofs take it as given, and the
// simulator checks it like any other property.
`ifdef FORMAL
`ifndef ELT_PROPS_CHECK
`define ELT_PROPS_PROMISE(name, expr) always @* if (rst_n) name : assume (expr);
`define ELT_PROPS_CHECK(name, expr) always @(posedge clk) if (rst_n) name : assert (expr);
`endif
`else
// A random start state is only cleared by a reset, so nothing is checked
// before a clock edge has seen the reset
bit reset_seen = 1'b0;
always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

`ifndef ELT_PROPS_CHECK
`define ELT_PROPS_PROMISE(name, expr) `ELT_PROPS_CHECK(name, expr)
`define ELT_PROPS_CHECK(name, expr) \
  name : assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) expr);
`endif
`endif
