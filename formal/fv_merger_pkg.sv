// Keys of the merger proofs, drawn from four bits
package fv_merger_pkg;
  import elt_pkg::*;

  // A key code is the epoch parity above three bits of nanoseconds. Everything
  // else of the capture is held at zero, so the codes are ordered as the keys are.
  function automatic elt_capture_t code_key(logic [3:0] code);
    elt_capture_t key;
    key       = '0;
    key.epoch = EpochWidth'(code[3]);
    key.ns    = NsWidth'(code[2:0]);
    return key;
  endfunction
endpackage
