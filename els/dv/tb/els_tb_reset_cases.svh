// ============================================================================
// els_tb_reset_cases.svh : reset and first-cycle cases
// ============================================================================

function automatic bit reset_case(string name);
  case (name)
    default: return 1'b0;
  endcase
endfunction

function automatic void reset_case_knobs(string name);
  case (name)
    default: ;
  endcase
endfunction

task automatic run_reset_case(string name);
  case (name)
    default: els_fail($sformatf("no reset case %s", name));
  endcase
endtask
