// Stops a gate-level run whose bench asks for another build than the netlist's
module elt_tsu_build_check
  import elt_pkg::*;
#(
    parameter elt_cfg_t Cfg = BuildCfg
) ();
  initial begin
    if (Cfg != BuildCfg) begin
      $fatal(1, "the netlist is of the build configuration only");
    end
  end
endmodule

bind elt_tsu elt_tsu_build_check #(.Cfg(Cfg)) u_build_check ();
