// PHC testbench with the slew's start and its job between ramp steps timed exactly
module tb_phc_text;
  tb_phc bench ();
endmodule
