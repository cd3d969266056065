// -----------------------------------------------------------------------------
// tb_backend_pm.svh : further PM back-end cases
// -----------------------------------------------------------------------------

// Returns 1 when the case is known here and sets it up.
function automatic bit configure_pm(string name, tb_random rng, inout real run_ms);
  case (name)
    default: return 1'b0;
  endcase
endfunction
