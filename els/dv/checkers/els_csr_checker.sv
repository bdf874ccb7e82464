// ============================================================================
// els_csr_checker.sv : register port assertions
// ============================================================================

module els_csr_checker
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic          clk_i,
  input logic          rst_ni,
  input csr_request_t  csr_els_request_i,
  input logic          csr_ready_q,
  input csr_response_t csr_response_q,
  input config_t       csr_config_q
);

  // ==========================================================================
  // Reset window
  // ==========================================================================
  // The block still ignores its inputs at the edge on which its synchronized
  // reset rises, so the assertions start one edge later.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Handshake terms
  // ==========================================================================
  localparam logic [CSR_ADDRESS_W-1:0] CONTROL = 12'h000;
  localparam logic [CSR_ADDRESS_W-1:0] FIRST_COUNTER = 12'h100;
  localparam logic [CSR_ADDRESS_W-1:0] LAST_COUNTER = 12'h158;

  logic read_accept;
  logic write_accept;
  logic mapped;
  logic counter_address;

  assign read_accept = csr_els_request_i.valid && csr_ready_q && !csr_els_request_i.write;
  assign write_accept = csr_els_request_i.valid && csr_ready_q && csr_els_request_i.write;

  // Counters sit on every eighth byte from 0x100 to 0x158
  assign counter_address = csr_els_request_i.address >= FIRST_COUNTER &&
                           csr_els_request_i.address <= LAST_COUNTER &&
                           csr_els_request_i.address[2:0] == 3'b000;
  assign mapped = counter_address || csr_els_request_i.address == CONTROL;

  // ==========================================================================
  // Port
  // ==========================================================================
  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) !$isunknown(
    csr_els_request_i.valid
  ) && (!csr_els_request_i.valid || !$isunknown(
    {csr_els_request_i.write, csr_els_request_i.address}
  )));

  a_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) csr_ready_q);

  a_read_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) read_accept |=> csr_response_q.valid);

  a_response_only_for_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) !read_accept |=> !csr_response_q.valid);

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) csr_response_q.valid |-> !$isunknown(
    csr_response_q.data
  ));

  a_unmapped_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    read_accept && !mapped |=> csr_response_q.data == '0);

  // ==========================================================================
  // Registers
  // ==========================================================================
  a_config_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    !(write_accept && csr_els_request_i.address == CONTROL) |=> $stable(
    csr_config_q
  ));

  a_control_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    write_accept && csr_els_request_i.address == CONTROL
    |=> csr_config_q.speculation_enable == $past(
    csr_els_request_i.write_data[0]
  ) && csr_config_q.forward_enable == $past(
    csr_els_request_i.write_data[1]
  ) && csr_config_q.clear_interval == $past(
    csr_els_request_i.write_data[12:8]
  ));

  // A write loads the counter over the events of its cycle
  a_counter_write_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    write_accept && counter_address ##1 read_accept &&
    csr_els_request_i.address == $past(
    csr_els_request_i.address
  ) |=> csr_response_q.data == $past(
    csr_els_request_i.write_data, 2
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_counter_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q) read_accept && counter_address);

  c_control_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !out_of_reset_q)
    write_accept && csr_els_request_i.address == CONTROL);

endmodule : els_csr_checker

bind els_csr els_csr_checker u_checker (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .csr_els_request_i(csr_els_request_i),
  .csr_ready_q      (csr_ready_q),
  .csr_response_q   (csr_response_q),
  .csr_config_q     (csr_config_q)
);
