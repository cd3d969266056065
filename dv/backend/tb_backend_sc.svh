// -----------------------------------------------------------------------------
// tb_backend_sc.svh : suppressed-carrier back-end cases
// -----------------------------------------------------------------------------

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_sc(string name, tb_random rng, inout real run_ms);
  case (name)
    default: return 1'b0;
  endcase
endfunction
