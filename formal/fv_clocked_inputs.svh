// Instance of fv_clocked_inputs on a harness's free inputs, given as one concatenation
`define FV_CLOCKED_INPUTS(signals) \
  fv_clocked_inputs #( \
      .Width($bits(signals)) \
  ) u_inputs ( \
      .clk    (clk), \
      .rst_n  (rst_n), \
      .inputs (signals), \
      .started() \
  );
