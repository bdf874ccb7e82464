// ============================================================================
// ebr_resolve_checker.sv : resolution arbiter assertions
// ============================================================================

module ebr_resolve_checker
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input resolution_t        [        PORTS-1:0] execute_resolve_result_r1,
  input tag_t               [        PORTS-1:0] resolve_boq_tag_r1,
  input branch_record_t     [        PORTS-1:0] boq_resolve_record_r1,
  input branch_state_e      [        PORTS-1:0] boq_resolve_state_r1,
  input logic               [        PORTS-1:0] resolve_boq_resolved_r1,
  input tag_mask_t                              boq_live_q,
  input tag_t                                   boq_head_q,
  input tag_t                                   resolve_boq_winner_r2,
  input logic                                   rob_flush,
  input recovery_t                              resolve_recovery_r2,
  input kill_t                                  resolve_kill_q,
  input logic               [          PORTS:0] resolve_winner_onehot_r2,
  input logic                                   resolve_checkpoint_read_r2,
  input cover_t             [          PORTS:0] resolve_checkpoint_covering_r2,
  input pc_t                [          PORTS:0] resolve_frontend_pc_r2,
  input logic               [          PORTS:0] resolve_frontend_compressed_r2,
  input early_candidate_t                       early_resolve_candidate_q,
  input branch_record_t                         boq_resolve_early_record_r2,
  input branch_state_e                          boq_resolve_early_state_r2,
  input marked_resolution_t [        PORTS-1:0] resolve_early_marked_r1,
  input logic                                   resolve_csr_mispredict_q,
  input logic                                   resolve_csr_early_q,
  input logic               [EVENT_COUNT_W-1:0] resolve_csr_confirmed_q,
  input logic                                   resolve_csr_undone_q
);

  localparam int unsigned EARLY_LEAF = PORTS;

  // ==========================================================================
  // Age helpers
  // ==========================================================================
  // Tags are placed on a line of 2 x TAGS positions. Of two tags less than
  // TAGS apart, the one further along the line (modulo its length) is younger.
  localparam int unsigned LINE = 2 * TAGS;

  function automatic int unsigned line_position(input tag_t tag);
    return tag.wrap ? TAGS + int'(tag.index) : int'(tag.index);
  endfunction

  function automatic logic strictly_younger(input tag_t first, input tag_t second);
    int unsigned gap;
    gap = line_position(first) + LINE - line_position(second);
    if (gap >= LINE) begin
      gap = gap - LINE;
    end
    return (gap != 0) && (gap < TAGS);
  endfunction

  function automatic int unsigned head_distance(input int unsigned index,
                                                input logic [TAG_INDEX_W-1:0] head_index);
    return (index >= int'(head_index)) ? index - int'(head_index) : index + TAGS - int'(head_index);
  endfunction

  // ==========================================================================
  // Reference R1
  // ==========================================================================
  logic [PORTS-1:0] intake_model;
  logic [PORTS-1:0] mispredict_model;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      intake_model[port] = 1'b0;
      if (execute_resolve_result_r1[port].valid && !rob_flush
          && boq_live_q[execute_resolve_result_r1[port].tag.index]
          && boq_resolve_state_r1[port] != STATE_RESOLVED) begin
        intake_model[port] = 1'b1;
      end

      if (execute_resolve_result_r1[port].taken) begin
        mispredict_model[port] = !boq_resolve_record_r1[port].current_taken
                              || (execute_resolve_result_r1[port].target
                                  != boq_resolve_record_r1[port].current_target);
      end else begin
        mispredict_model[port] = boq_resolve_record_r1[port].current_taken;
      end
    end
  end

  // ==========================================================================
  // Reference R2
  // ==========================================================================
  logic        [PORTS-1:0] model_valid_q;
  tag_t        [PORTS-1:0] model_tag_q;
  rob_t        [PORTS-1:0] model_rob_q;
  cover_t      [PORTS-1:0] model_covering_q;
  logic        [PORTS-1:0] model_taken_q;
  pc_t         [PORTS-1:0] model_target_q;

  logic        [PORTS-1:0] model_eligible;
  logic                    model_found;
  int unsigned             model_best;
  logic                    model_recovery;
  tag_mask_t               model_mask;

  // Early candidate, the leaf after the ports
  logic                    model_early_kept;
  logic                    model_early_wins;
  tag_t                    model_winner_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q <= '0;
    end else begin
      model_valid_q <= intake_model & mispredict_model;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < PORTS; port++) begin
      model_tag_q[port]      <= execute_resolve_result_r1[port].tag;
      model_rob_q[port]      <= boq_resolve_record_r1[port].rob;
      model_covering_q[port] <= boq_resolve_record_r1[port].covering;
      model_taken_q[port]    <= execute_resolve_result_r1[port].taken;
      model_target_q[port]   <= execute_resolve_result_r1[port].target;
    end
  end

  always_comb begin
    model_found = 1'b0;
    model_best  = 0;
    for (int port = 0; port < PORTS; port++) begin
      model_eligible[port] = model_valid_q[port] && boq_live_q[model_tag_q[port].index];
      if (model_eligible[port]) begin
        if (!model_found || strictly_younger(model_tag_q[model_best], model_tag_q[port])) begin
          model_best = port;
        end
        model_found = 1'b1;
      end
    end
    model_early_kept = early_resolve_candidate_q.valid
                    && boq_resolve_early_state_r2 == STATE_UNRESOLVED
                    && boq_live_q[early_resolve_candidate_q.tag.index];
    for (int port = 0; port < PORTS; port++) begin
      if (execute_resolve_result_r1[port].valid
          && execute_resolve_result_r1[port].tag == early_resolve_candidate_q.tag) begin
        model_early_kept = 1'b0;
      end
      if (model_eligible[port] && rob_older(
          model_rob_q[port], early_resolve_candidate_q.event_rob
        )) begin
        model_early_kept = 1'b0;
      end
    end

    model_early_wins = model_early_kept &&
      (!model_found || strictly_younger(model_tag_q[model_best], early_resolve_candidate_q.tag));
    model_winner_tag = model_early_wins ? early_resolve_candidate_q.tag : model_tag_q[model_best];
    model_recovery = (model_found || model_early_kept) && !rob_flush;

    for (int index = 0; index < TAGS; index++) begin
      model_mask[index] = head_distance(index, boq_head_q.index) >
        head_distance(int'(model_winner_tag.index), boq_head_q.index);
    end
  end

  // ==========================================================================
  // Recovery in progress
  // ==========================================================================
  // The model has no filter against the recovery in progress, because the
  // live check carries it. The window below opens at each recovery and stays
  // open until its branch leaves the queue or a younger tag is live again,
  // which covers every cycle in which rename is blocked for it. No kept leaf
  // may be younger than that branch inside the window.
  logic progress_open_q;
  tag_t progress_tag_q;
  logic progress_passed;

  always_comb begin
    progress_passed = !boq_live_q[progress_tag_q.index];
    for (int index = 0; index < TAGS; index++) begin
      if (boq_live_q[index] && head_distance(
          index, boq_head_q.index
        ) > head_distance(
          int'(progress_tag_q.index), boq_head_q.index
        )) begin
        progress_passed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_open_q <= 1'b0;
      progress_tag_q  <= '0;
    end else if (rob_flush) begin
      progress_open_q <= 1'b0;
    end else if (model_recovery) begin
      progress_open_q <= 1'b1;
      progress_tag_q  <= model_winner_tag;
    end else if (progress_passed) begin
      progress_open_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Statistics reference
  // ==========================================================================
  // Undone is matched by tag against the marked results of the previous
  // cycle, and confirmed against the squash mask, independently of the
  // arbiter's own leaf compare.
  logic [        PORTS-1:0] marked_wrong_q;
  tag_t [        PORTS-1:0] marked_tag_q;
  logic                     model_undone;
  logic [EVENT_COUNT_W-1:0] model_confirmed;
  logic                     model_mispredict_q;
  logic                     model_early_q;
  logic                     model_undone_q;
  logic [EVENT_COUNT_W-1:0] model_confirmed_q;

  always_comb begin
    model_undone    = 1'b0;
    model_confirmed = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (model_recovery && !model_early_wins && marked_wrong_q[port]
          && marked_tag_q[port] == model_winner_tag) begin
        model_undone = 1'b1;
      end
      if (resolve_early_marked_r1[port].valid && resolve_early_marked_r1[port].correct
          && !(model_recovery && model_mask[resolve_early_marked_r1[port].tag.index])) begin
        model_confirmed = model_confirmed + EVENT_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_wrong_q     <= '0;
      marked_tag_q       <= '0;
      model_mispredict_q <= 1'b0;
      model_early_q      <= 1'b0;
      model_undone_q     <= 1'b0;
      model_confirmed_q  <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        marked_wrong_q[port] <= resolve_early_marked_r1[port].valid
                             && !resolve_early_marked_r1[port].correct;
        marked_tag_q[port] <= resolve_early_marked_r1[port].tag;
      end
      model_mispredict_q <= model_recovery && !model_early_wins;
      model_early_q      <= model_recovery && model_early_wins;
      model_undone_q     <= model_undone;
      model_confirmed_q  <= model_confirmed;
    end
  end

  // ==========================================================================
  // Result history
  // ==========================================================================
  resolution_t [PORTS-1:0] result_d1;
  resolution_t [PORTS-1:0] result_d2;
  logic                    kill_result_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_d1 <= '0;
      result_d2 <= '0;
    end else begin
      result_d1 <= execute_resolve_result_r1;
      result_d2 <= result_d1;
    end
  end

  always_comb begin
    kill_result_match = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (result_d2[port].valid && result_d2[port].tag == resolve_kill_q.tag) begin
        kill_result_match = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Port protocol
  // ==========================================================================
  for (genvar first = 0; first < PORTS; first++) begin : g_first
    for (genvar second = first + 1; second < PORTS; second++) begin : g_second
      a_one_result_per_tag :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        !(execute_resolve_result_r1[first].valid
          && execute_resolve_result_r1[second].valid
          && execute_resolve_result_r1[first].tag == execute_resolve_result_r1[second].tag)
      )
      else
        $error(
          "two results for tag %0h in one cycle", $sampled(execute_resolve_result_r1[first].tag)
        );
    end
  end

  // ==========================================================================
  // Intake
  // ==========================================================================
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_read_tag :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      resolve_boq_tag_r1[port] == execute_resolve_result_r1[port].tag
    );
  end

  a_intake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_boq_resolved_r1 == intake_model)
  else
    $error("resolved %b, expected %b", $sampled(resolve_boq_resolved_r1), $sampled(intake_model));

  // ==========================================================================
  // Oldest select
  // ==========================================================================
  a_recovery_valid :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid == model_recovery
  )
  else
    $error(
      "recovery valid %b, expected %b",
      $sampled(
        resolve_recovery_r2.valid
      ),
      $sampled(
        model_recovery
      )
    );

  a_winner_oldest :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery |-> (resolve_recovery_r2.tag == model_winner_tag)
                    && (resolve_boq_winner_r2 == model_winner_tag)
                    && (resolve_recovery_r2.early == model_early_wins)
  )
  else
    $error(
      "winner %0h early %b, oldest candidate %0h early %b",
      $sampled(
        resolve_recovery_r2.tag
      ),
      $sampled(
        resolve_recovery_r2.early
      ),
      $sampled(
        model_winner_tag
      ),
      $sampled(
        model_early_wins
      )
    );

  a_winner_payload :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery && !model_early_wins
    |-> (resolve_recovery_r2.rob == model_rob_q[model_best])
     && (resolve_recovery_r2.taken == model_taken_q[model_best])
     && (resolve_recovery_r2.target == model_target_q[model_best])
     && (resolve_recovery_r2.covering == model_covering_q[model_best])
  );

  a_early_payload :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery && model_early_wins
    |-> (resolve_recovery_r2.rob == boq_resolve_early_record_r2.rob)
     && (resolve_recovery_r2.taken == early_resolve_candidate_q.taken)
     && (resolve_recovery_r2.target == early_resolve_candidate_q.target)
     && (resolve_recovery_r2.covering == boq_resolve_early_record_r2.covering)
     && (resolve_recovery_r2.record == early_resolve_candidate_q.record)
  );

  a_winner_onehot :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery |-> resolve_winner_onehot_r2
                       == ((PORTS + 1)'(1) << (model_early_wins ? EARLY_LEAF : model_best))
  )
  else
    $error(
      "winner leaves %b, oldest on port %0d, early %b",
      $sampled(
        resolve_winner_onehot_r2
      ),
      $sampled(
        model_best
      ),
      $sampled(
        model_early_wins
      )
    );

  a_winner_onehot_idle :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !model_found && !model_early_kept |-> resolve_winner_onehot_r2 == '0
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_marked
    a_marked_result :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      resolve_early_marked_r1[port].valid
        == (intake_model[port] && boq_resolve_state_r1[port] == STATE_MARKED)
      && (!resolve_early_marked_r1[port].valid
          || (resolve_early_marked_r1[port].correct == !mispredict_model[port]
              && resolve_early_marked_r1[port].tag == execute_resolve_result_r1[port].tag
              && resolve_early_marked_r1[port].record == boq_resolve_record_r1[port].record))
    )
    else $error("marked result on port %0d differs", port);
  end

  a_read_with_recovery :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery |-> resolve_checkpoint_read_r2
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_covering
    a_candidate_covering :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      model_valid_q[port] |-> resolve_checkpoint_covering_r2[port] == model_covering_q[port]
    );
  end

  // ==========================================================================
  // Early leaf
  // ==========================================================================
  a_early_leaf_kept :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_winner_onehot_r2[EARLY_LEAF] |-> model_early_kept
  )
  else $error("early leaf won with candidate %0h dropped", $sampled(early_resolve_candidate_q.tag));

  // A port mispredict of the same age wins, so every kept port is younger
  for (genvar port = 0; port < PORTS; port++) begin : g_early_oldest
    a_early_leaf_oldest :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      resolve_winner_onehot_r2[EARLY_LEAF] && model_eligible[port]
      |-> strictly_younger(
      model_tag_q[port], early_resolve_candidate_q.tag
    ))
    else
      $error(
        "early leaf %0h won over port %0d with tag %0h",
        $sampled(
          early_resolve_candidate_q.tag
        ),
        port,
        $sampled(
          model_tag_q[port]
        )
      );
  end

  a_early_leaf_payload :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    early_resolve_candidate_q.valid
    |-> resolve_checkpoint_covering_r2[EARLY_LEAF] == boq_resolve_early_record_r2.covering
     && resolve_frontend_pc_r2[EARLY_LEAF] == boq_resolve_early_record_r2.pc
     && resolve_frontend_compressed_r2[EARLY_LEAF] == boq_resolve_early_record_r2.compressed
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_leaf_pc
    a_port_leaf_pc :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      model_valid_q[port]
      |-> resolve_frontend_pc_r2[port] == $past(
      boq_resolve_record_r1[port].pc
    ) && resolve_frontend_compressed_r2[port] == $past(
      boq_resolve_record_r1[port].compressed
    ));
  end

  // ==========================================================================
  // Recovery in progress
  // ==========================================================================
  for (genvar port = 0; port < PORTS; port++) begin : g_progress
    a_progress_port :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      progress_open_q && !progress_passed && model_eligible[port]
      |-> !strictly_younger(
      model_tag_q[port], progress_tag_q
    ))
    else
      $error(
        "port %0d kept tag %0h, younger than the recovery of %0h",
        port,
        $sampled(
          model_tag_q[port]
        ),
        $sampled(
          progress_tag_q
        )
      );
  end

  a_progress_early :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    progress_open_q && !progress_passed && model_early_kept
    |-> !strictly_younger(
    early_resolve_candidate_q.tag, progress_tag_q
  ))
  else
    $error(
      "early candidate %0h kept, younger than the recovery of %0h",
      $sampled(
        early_resolve_candidate_q.tag
      ),
      $sampled(
        progress_tag_q
      )
    );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  a_statistics :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_csr_mispredict_q == model_mispredict_q
    && resolve_csr_early_q == model_early_q
    && resolve_csr_undone_q == model_undone_q
    && resolve_csr_confirmed_q == model_confirmed_q
  )
  else
    $error(
      "statistics %b %b %b %0d, expected %b %b %b %0d",
      $sampled(
        resolve_csr_mispredict_q
      ),
      $sampled(
        resolve_csr_early_q
      ),
      $sampled(
        resolve_csr_undone_q
      ),
      $sampled(
        resolve_csr_confirmed_q
      ),
      $sampled(
        model_mispredict_q
      ),
      $sampled(
        model_early_q
      ),
      $sampled(
        model_undone_q
      ),
      $sampled(
        model_confirmed_q
      )
    );

  // ==========================================================================
  // Squash mask
  // ==========================================================================
  a_squash_mask :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    model_recovery |-> resolve_recovery_r2.squash_mask == model_mask
  )
  else
    $error(
      "squash mask %h, expected %h", $sampled(resolve_recovery_r2.squash_mask), $sampled(model_mask)
    );

  // ==========================================================================
  // Kill
  // ==========================================================================
  a_kill_after_recovery :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_recovery_r2.valid |=> resolve_kill_q.valid
                               && resolve_kill_q.tag == $past(
    resolve_recovery_r2.tag
  ) && resolve_kill_q.rob == $past(
    resolve_recovery_r2.rob
  ) && resolve_kill_q.squash_mask == $past(
    resolve_recovery_r2.squash_mask
  ) && resolve_kill_q.early == $past(
    resolve_recovery_r2.early
  ));

  a_kill_only_after_recovery :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !resolve_recovery_r2.valid |=> !resolve_kill_q.valid
  );

  a_kill_after_result :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    resolve_kill_q.valid && !resolve_kill_q.early |-> kill_result_match
  )
  else $error("kill of tag %0h without its result two cycles before", $sampled(resolve_kill_q.tag));

  a_kill_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !resolve_kill_q.valid);

  a_no_kill_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_flush |=> !resolve_kill_q.valid);

  // ==========================================================================
  // Proof lemmas
  // ==========================================================================
  // The formal harness cuts the walker's block free and assumes this. The
  // block and the queue tail are read through the top-level scope, because
  // the arbiter has neither.
  a_block_tail_after_kill :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ebr_top.walker_block_q
    |-> ebr_top.boq_tail_q == tag_add(
    resolve_kill_q.tag, TAG_COUNT_W'(1)
  ));

endmodule : ebr_resolve_checker

bind ebr_resolve ebr_resolve_checker u_resolve_checker (
  .clk_i                         (clk_i),
  .rst_ni                        (rst_ni),
  .execute_resolve_result_r1     (execute_resolve_result_r1),
  .resolve_boq_tag_r1            (resolve_boq_tag_r1),
  .boq_resolve_record_r1         (boq_resolve_record_r1),
  .boq_resolve_state_r1          (boq_resolve_state_r1),
  .resolve_boq_resolved_r1       (resolve_boq_resolved_r1),
  .boq_live_q                    (boq_live_q),
  .boq_head_q                    (boq_head_q),
  .resolve_boq_winner_r2         (resolve_boq_winner_r2),
  .rob_flush                     (rob_flush),
  .resolve_recovery_r2           (resolve_recovery_r2),
  .resolve_kill_q                (resolve_kill_q),
  .resolve_winner_onehot_r2      (resolve_winner_onehot_r2),
  .resolve_checkpoint_read_r2    (resolve_checkpoint_read_r2),
  .resolve_checkpoint_covering_r2(resolve_checkpoint_covering_r2),
  .resolve_frontend_pc_r2        (resolve_frontend_pc_r2),
  .resolve_frontend_compressed_r2(resolve_frontend_compressed_r2),
  .early_resolve_candidate_q     (early_resolve_candidate_q),
  .boq_resolve_early_record_r2   (boq_resolve_early_record_r2),
  .boq_resolve_early_state_r2    (boq_resolve_early_state_r2),
  .resolve_early_marked_r1       (resolve_early_marked_r1),
  .resolve_csr_mispredict_q      (resolve_csr_mispredict_q),
  .resolve_csr_early_q           (resolve_csr_early_q),
  .resolve_csr_confirmed_q       (resolve_csr_confirmed_q),
  .resolve_csr_undone_q          (resolve_csr_undone_q)
);
