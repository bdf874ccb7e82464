// ============================================================================
// els_litmus_cover.sv : allowed litmus outcomes seen by the testbench
// ============================================================================

module els_litmus_cover #(
  parameter int unsigned HARTS = 2
) (
  input logic                    clk_i,
  input int unsigned             litmus_cover_count,
  input logic        [ 2:0]      litmus_cover_test,
  input logic                    litmus_cover_fenced,
  input logic        [11:0][1:0] litmus_cover_values,
  input int unsigned             litmus_cover_readers
);

  // Test codes of els_litmus.svh
  localparam logic [2:0] TEST_MP = 3'd0;
  localparam logic [2:0] TEST_SB = 3'd1;
  localparam logic [2:0] TEST_LB = 3'd2;
  localparam logic [2:0] TEST_CORR = 3'd3;
  localparam logic [2:0] TEST_COWR = 3'd4;
  localparam logic [2:0] TEST_2PLUS2W = 3'd5;
  localparam logic [2:0] TEST_IRIW = 3'd6;

  // ==========================================================================
  // One outcome per change of the count
  // ==========================================================================
  int unsigned             counted_q;
  logic                    seen;
  logic        [11:0][1:0] values;
  logic        [ 3:0]      pair;
  logic        [ 7:0]      quad;
  logic        [ 6:0]      fenced_seen;
  logic        [ 6:0]      unfenced_seen;

  // The litmus tasks record an outcome at a rising edge, so the count is
  // compared at the falling edge to stay clear of that race.
  initial counted_q = 0;

  always @(negedge clk_i) counted_q <= litmus_cover_count;

  assign seen   = litmus_cover_count != counted_q;
  assign values = litmus_cover_values;
  assign pair   = {values[0], values[1]};
  assign quad   = {values[0], values[1], values[2], values[3]};

  always_comb begin
    for (int test = 0; test < 7; test++) begin
      fenced_seen[test]   = seen && litmus_cover_test == 3'(test) && litmus_cover_fenced;
      unfenced_seen[test] = seen && litmus_cover_test == 3'(test) && !litmus_cover_fenced;
    end
  end

  // The ten non-decreasing sequences of three reads, matched on any reader
  logic [9:0] corr_seen;

  always_comb begin
    int sequence_index;
    corr_seen      = '0;
    sequence_index = 0;
    for (int first = 0; first < 3; first++) begin
      for (int second = first; second < 3; second++) begin
        for (int third = second; third < 3; third++) begin
          for (int reader = 0; reader < 3; reader++) begin
            if (reader < int'(litmus_cover_readers) &&
                values[3*reader] == 2'(first) && values[3*reader+1] == 2'(second) &&
                values[3*reader+2] == 2'(third)) begin
              corr_seen[sequence_index] = 1'b1;
            end
          end
          sequence_index++;
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  default clocking cover_clock @(negedge clk_i);
  endclocking

  // message passing, y then x on the reader
  c_mp_fenced_y0_x0 :
  cover property (fenced_seen[TEST_MP] && pair == {2'd0, 2'd0});
  c_mp_fenced_y0_x1 :
  cover property (fenced_seen[TEST_MP] && pair == {2'd0, 2'd1});
  c_mp_fenced_y1_x1 :
  cover property (fenced_seen[TEST_MP] && pair == {2'd1, 2'd1});
  c_mp_unfenced_y0_x0 :
  cover property (unfenced_seen[TEST_MP] && pair == {2'd0, 2'd0});
  c_mp_unfenced_y0_x1 :
  cover property (unfenced_seen[TEST_MP] && pair == {2'd0, 2'd1});
  c_mp_unfenced_y1_x0 :
  cover property (unfenced_seen[TEST_MP] && pair == {2'd1, 2'd0});
  c_mp_unfenced_y1_x1 :
  cover property (unfenced_seen[TEST_MP] && pair == {2'd1, 2'd1});

  // store buffering, y on hart 0 and x on hart 1
  c_sb_fenced_y0_x1 :
  cover property (fenced_seen[TEST_SB] && pair == {2'd0, 2'd1});
  c_sb_fenced_y1_x0 :
  cover property (fenced_seen[TEST_SB] && pair == {2'd1, 2'd0});
  c_sb_fenced_y1_x1 :
  cover property (fenced_seen[TEST_SB] && pair == {2'd1, 2'd1});
  c_sb_unfenced_y0_x0 :
  cover property (unfenced_seen[TEST_SB] && pair == {2'd0, 2'd0});
  c_sb_unfenced_y0_x1 :
  cover property (unfenced_seen[TEST_SB] && pair == {2'd0, 2'd1});
  c_sb_unfenced_y1_x0 :
  cover property (unfenced_seen[TEST_SB] && pair == {2'd1, 2'd0});
  c_sb_unfenced_y1_x1 :
  cover property (unfenced_seen[TEST_SB] && pair == {2'd1, 2'd1});

  // load buffering, x on hart 0 and y on hart 1
  c_lb_fenced_x0_y0 :
  cover property (fenced_seen[TEST_LB] && pair == {2'd0, 2'd0});
  c_lb_fenced_x0_y1 :
  cover property (fenced_seen[TEST_LB] && pair == {2'd0, 2'd1});
  c_lb_fenced_x1_y0 :
  cover property (fenced_seen[TEST_LB] && pair == {2'd1, 2'd0});
  c_lb_unfenced_x0_y0 :
  cover property (unfenced_seen[TEST_LB] && pair == {2'd0, 2'd0});
  c_lb_unfenced_x0_y1 :
  cover property (unfenced_seen[TEST_LB] && pair == {2'd0, 2'd1});
  c_lb_unfenced_x1_y0 :
  cover property (unfenced_seen[TEST_LB] && pair == {2'd1, 2'd0});

  // coherence of read-read, the three reads of one reader
  c_corr_fenced_0_0_0 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[0]);
  c_corr_fenced_0_0_1 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[1]);
  c_corr_fenced_0_0_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[2]);
  c_corr_fenced_0_1_1 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[3]);
  c_corr_fenced_0_1_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[4]);
  c_corr_fenced_0_2_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[5]);
  c_corr_fenced_1_1_1 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[6]);
  c_corr_fenced_1_1_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[7]);
  c_corr_fenced_1_2_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[8]);
  c_corr_fenced_2_2_2 :
  cover property (fenced_seen[TEST_CORR] && corr_seen[9]);
  c_corr_unfenced_0_0_0 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[0]);
  c_corr_unfenced_0_0_1 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[1]);
  c_corr_unfenced_0_0_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[2]);
  c_corr_unfenced_0_1_1 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[3]);
  c_corr_unfenced_0_1_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[4]);
  c_corr_unfenced_0_2_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[5]);
  c_corr_unfenced_1_1_1 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[6]);
  c_corr_unfenced_1_1_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[7]);
  c_corr_unfenced_1_2_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[8]);
  c_corr_unfenced_2_2_2 :
  cover property (unfenced_seen[TEST_CORR] && corr_seen[9]);

  // coherence of write-read, the read and the final value
  c_cowr_fenced_read1_final1 :
  cover property (fenced_seen[TEST_COWR] && pair == {2'd1, 2'd1});
  c_cowr_fenced_read1_final2 :
  cover property (fenced_seen[TEST_COWR] && pair == {2'd1, 2'd2});
  c_cowr_fenced_read2_final2 :
  cover property (fenced_seen[TEST_COWR] && pair == {2'd2, 2'd2});
  c_cowr_unfenced_read1_final1 :
  cover property (unfenced_seen[TEST_COWR] && pair == {2'd1, 2'd1});
  c_cowr_unfenced_read1_final2 :
  cover property (unfenced_seen[TEST_COWR] && pair == {2'd1, 2'd2});
  c_cowr_unfenced_read2_final2 :
  cover property (unfenced_seen[TEST_COWR] && pair == {2'd2, 2'd2});

  // two writers of two locations, the final values
  c_2plus2w_fenced_x1_y2 :
  cover property (fenced_seen[TEST_2PLUS2W] && pair == {2'd1, 2'd2});
  c_2plus2w_fenced_x2_y1 :
  cover property (fenced_seen[TEST_2PLUS2W] && pair == {2'd2, 2'd1});
  c_2plus2w_fenced_x2_y2 :
  cover property (fenced_seen[TEST_2PLUS2W] && pair == {2'd2, 2'd2});
  c_2plus2w_unfenced_x1_y2 :
  cover property (unfenced_seen[TEST_2PLUS2W] && pair == {2'd1, 2'd2});
  c_2plus2w_unfenced_x2_y1 :
  cover property (unfenced_seen[TEST_2PLUS2W] && pair == {2'd2, 2'd1});
  c_2plus2w_unfenced_x2_y2 :
  cover property (unfenced_seen[TEST_2PLUS2W] && pair == {2'd2, 2'd2});

  // independent reads of independent writes, four harts
  if (HARTS >= 4) begin : g_four_harts
    c_iriw_fenced_x0_y0_y0_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd0, 2'd0});
    c_iriw_fenced_x0_y0_y0_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd0, 2'd1});
    c_iriw_fenced_x0_y0_y1_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd1, 2'd0});
    c_iriw_fenced_x0_y0_y1_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd1, 2'd1});
    c_iriw_fenced_x0_y1_y0_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd0, 2'd0});
    c_iriw_fenced_x0_y1_y0_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd0, 2'd1});
    c_iriw_fenced_x0_y1_y1_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd1, 2'd0});
    c_iriw_fenced_x0_y1_y1_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd1, 2'd1});
    c_iriw_fenced_x1_y0_y0_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd0, 2'd0});
    c_iriw_fenced_x1_y0_y0_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd0, 2'd1});
    c_iriw_fenced_x1_y0_y1_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd1, 2'd1});
    c_iriw_fenced_x1_y1_y0_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd0, 2'd0});
    c_iriw_fenced_x1_y1_y0_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd0, 2'd1});
    c_iriw_fenced_x1_y1_y1_x0_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd1, 2'd0});
    c_iriw_fenced_x1_y1_y1_x1_small :
    cover property (fenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd1, 2'd1});
    c_iriw_unfenced_x0_y0_y0_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd0, 2'd0});
    c_iriw_unfenced_x0_y0_y0_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd0, 2'd1});
    c_iriw_unfenced_x0_y0_y1_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd1, 2'd0});
    c_iriw_unfenced_x0_y0_y1_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd0, 2'd1, 2'd1});
    c_iriw_unfenced_x0_y1_y0_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd0, 2'd0});
    c_iriw_unfenced_x0_y1_y0_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd0, 2'd1});
    c_iriw_unfenced_x0_y1_y1_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd1, 2'd0});
    c_iriw_unfenced_x0_y1_y1_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd0, 2'd1, 2'd1, 2'd1});
    c_iriw_unfenced_x1_y0_y0_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd0, 2'd0});
    c_iriw_unfenced_x1_y0_y0_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd0, 2'd1});
    c_iriw_unfenced_x1_y0_y1_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd1, 2'd0});
    c_iriw_unfenced_x1_y0_y1_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd0, 2'd1, 2'd1});
    c_iriw_unfenced_x1_y1_y0_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd0, 2'd0});
    c_iriw_unfenced_x1_y1_y0_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd0, 2'd1});
    c_iriw_unfenced_x1_y1_y1_x0_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd1, 2'd0});
    c_iriw_unfenced_x1_y1_y1_x1_small :
    cover property (unfenced_seen[TEST_IRIW] && quad == {2'd1, 2'd1, 2'd1, 2'd1});
  end

endmodule : els_litmus_cover
