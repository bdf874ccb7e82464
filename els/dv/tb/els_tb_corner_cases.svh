// ============================================================================
// els_tb_corner_cases.svh : corner cases for the cover points
// ============================================================================

function automatic bit corner_case(string name);
  case (name)
    default: return 1'b0;
  endcase
endfunction

function automatic void corner_case_knobs(string name);
  case (name)
    default: ;
  endcase
endfunction

task automatic run_corner_case(string name);
  case (name)
    default: els_fail($sformatf("no corner case %s", name));
  endcase
endtask
