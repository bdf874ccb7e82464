// ============================================================================
// ebr_csr_checker.sv : register port handshake assertions
// ============================================================================

module ebr_csr_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input csr_request_t      csr_ebr_request_i,
  input logic              csr_ready_q,
  input csr_response_t     csr_response_q,
  input collector_config_t csr_config_q
);

  // ==========================================================================
  // Handshake terms
  // ==========================================================================
  logic read_accept;
  logic write_accept;
  logic mapped;

  assign read_accept  = csr_ebr_request_i.valid && csr_ready_q && !csr_ebr_request_i.write;
  assign write_accept = csr_ebr_request_i.valid && csr_ready_q && csr_ebr_request_i.write;

  // Decoded here from the register map, apart from the unit
  always_comb begin
    unique case (csr_ebr_request_i.address)
      12'h000, 12'h008, 12'h010,
      12'h100, 12'h108, 12'h110, 12'h118, 12'h120,
      12'h128, 12'h130, 12'h138, 12'h140:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    csr_ebr_request_i.valid
  ) && (!csr_ebr_request_i.valid || !$isunknown(
    {csr_ebr_request_i.write, csr_ebr_request_i.address}
  )));

  // ==========================================================================
  // Ready
  // ==========================================================================
  a_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_ready_q);

  // Checked from the edge after reset is seen, because a reset that starts
  // low at time zero gives the flops no falling edge to act on.
  a_reset_values :
  assert property (@(posedge clk_i) !rst_ni |=> csr_ready_q && !csr_response_q.valid);

  // ==========================================================================
  // Response
  // ==========================================================================
  a_read_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_accept |=> csr_response_q.valid);

  a_write_no_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_accept |=> !csr_response_q.valid);

  a_response_only_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_accept |=> !csr_response_q.valid);

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_response_q.valid |-> !$isunknown(
    csr_response_q.data
  ));

  a_unmapped_read_zero :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    read_accept && !mapped |=> csr_response_q.data == '0
  )
  else $error("unmapped read returned %h", $sampled(csr_response_q.data));

  // ==========================================================================
  // Configuration
  // ==========================================================================
  a_config_held :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !(write_accept && csr_ebr_request_i.address inside {12'h000, 12'h008, 12'h010})
    |=> $stable(
    csr_config_q
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_read_after_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_accept ##1 read_accept);

  c_back_to_back_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_accept ##1 read_accept);

  c_unmapped_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_accept && !mapped);

endmodule : ebr_csr_checker

bind ebr_csr ebr_csr_checker u_csr_checker (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .csr_ebr_request_i(csr_ebr_request_i),
  .csr_ready_q      (csr_ready_q),
  .csr_response_q   (csr_response_q),
  .csr_config_q     (csr_config_q)
);
