// ============================================================================
// els_tb_coverage_cases.svh : coverage closure cases
// ============================================================================

function automatic bit coverage_case(string name);
  case (name)
    default: return 1'b0;
  endcase
endfunction

function automatic void coverage_case_knobs(string name);
  case (name)
    default: ;
  endcase
endfunction

task automatic run_coverage_case(string name);
  case (name)
    default: els_fail($sformatf("no coverage case %s", name));
  endcase
endtask
