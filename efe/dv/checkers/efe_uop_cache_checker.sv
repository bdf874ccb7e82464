// ============================================================================
// efe_uop_cache_checker.sv : micro-op cache port and fill assertions
// ============================================================================

module efe_uop_cache_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic                                                     clk_i,
  input logic                                                     rst_ni,
  input csr_config_t                                              csr_config_i,
  input privilege_e                                               privilege_i,
  input kill_t                                                    kill_i,
  input logic                                                     invalidate_i,
  input block_handout_t                                           cache_ftq_handout_o,
  input stream_chunk_t                                            cache_queue_chunk_o,
  input logic                                                     queue_cache_ready_i,
  input cache_events_t                                            cache_events_o,
  input logic           [ UOP_CACHE_SETS-1:0][UOP_CACHE_WAYS-1:0] valid_q,
  input logic                                                     l1_valid_q,
  input vpc_t                                                     l1_address_q,
  input logic                                                     l1_resolved_q,
  input logic                                                     live_hit,
  input logic           [ UOP_CACHE_WAYS-1:0]                     way_match,
  input logic                                                     issue,
  input logic                                                     fill_write,
  input logic                                                     push_line,
  input logic           [ UOP_CACHE_WAYS-1:0]                     tag_write,
  input logic                                                     data_enable,
  input logic                                                     data_write,
  input logic                                                     tag_read,
  input logic           [UOP_CACHE_SET_W-1:0]                     tag_read_set,
  input logic           [UOP_CACHE_SET_W-1:0]                     tag_write_set,
  input logic                                                     inflight_q,
  input logic           [                1:0]                     out_count_q,
  input logic           [                1:0]                     fill_count_q,
  input uop_chunk_t                                               decode_cache_chunk_i,
  input logic                                                     queue_build_hold_i,
  input ftq_pointer_t                                             cache_ftq_fill_pointer_o,
  input vpc_t                                                     ftq_cache_fill_start_i,
  input uop_tag_t                                                 tag_write_data,
  input logic           [    LINE_DATA_W-1:0]                     data_write_line
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  output_bounded :
  assert property ((out_count_q + {1'b0, inflight_q}) <= 2'd2)
  else $error("stream output overrun");

  fill_bounded :
  assert property (fill_count_q <= 2'd2)
  else $error("fill buffer overrun");

  // ==========================================================================
  // Ports of the arrays
  // ==========================================================================
  one_data_access :
  assert property (!(issue && fill_write))
  else $error("fill written in a cycle with a data read");

  no_tag_read_of_written_set :
  assert property (fill_write && tag_read |-> tag_read_set != tag_write_set)
  else $error("tag read of the set being written");

  // ==========================================================================
  // Hits
  // ==========================================================================
  one_way_per_start :
  assert property (l1_valid_q && !l1_resolved_q |-> $onehot0(way_match))
  else $error("two ways hold the same start and mode");

  no_hit_disabled :
  assert property (cache_events_o.uop_cache_hit |-> csr_config_i.uop_cache)
  else $error("hit while the micro-op cache is disabled");

  no_fill_disabled :
  assert property (fill_write || (tag_write != '0) || (data_enable && data_write) |->
                   csr_config_i.uop_cache)
  else $error("fill while the micro-op cache is disabled");

  no_line_made_disabled :
  assert property (!csr_config_i.uop_cache |-> !push_line && !cache_events_o.fill_dropped)
  else $error("line made while the micro-op cache is disabled");

  disable_drops_fills :
  assert property (!csr_config_i.uop_cache |=> fill_count_q == '0)
  else $error("line kept in the fill buffer across a disabled cycle");

  // UOP_CACHE_FILLS counts exactly the lines written into both arrays
  fill_counted_once :
  assert property (cache_events_o.uop_cache_fill == fill_write &&
                   fill_write == (tag_write != '0) &&
                   (tag_write != '0) == (data_enable && data_write))
  else $error("fill count differs from the lines written");

  no_hit_flagged :
  assert property (live_hit |-> !l1_address_q.noncanonical)
  else $error("non-canonical PC hit");

  invalidate_clears :
  assert property (invalidate_i |=> (valid_q == '0) && (fill_count_q == '0))
  else $error("line or fill survived an invalidate");

  // ==========================================================================
  // Outputs
  // ==========================================================================
  chunk_held :
  assert property (cache_queue_chunk_o.valid && !queue_cache_ready_i && !kill_i.valid |=> $stable(
    cache_queue_chunk_o
  ))
  else $error("stream chunk changed before the queue took it");

  no_handout_in_kill :
  assert property (kill_i.valid |-> !cache_ftq_handout_o.valid)
  else $error("block handed to fetch in a kill cycle");

  // ==========================================================================
  // Fill scoreboard
  // ==========================================================================
  // Every build chunk that the queue takes while the cache is enabled gives
  // lines. A chunk that ends its block, or is full, makes a line of its
  // slots. Any other chunk stops before a straddling last instruction that
  // fetch held back. It is held and joined with the block's next taken chunk,
  // whose micro-ops follow its own in the line and whose end ends the line. A
  // fault keeps the faulting micro-op out and ends the line at that
  // instruction's PC. A line with no micro-op or a flagged start is not made.
  // The held part is dropped on a kill, on an invalidate, while the cache is
  // disabled, and when the next chunk taken belongs to another block. The
  // next chunk taken in the cycle of a kill is still joined, and a chunk that
  // stops short in that cycle is not held.
  //
  // Expected lines wait as in the two-line fill buffer. A line made while two
  // wait is dropped by this count, and fill_dropped must match it.
  typedef struct packed {
    uop_tag_t         tag;
    uop_t [WIDTH-1:0] uop;
  } expected_line_t;

  expected_line_t expected_lines[   $];
  expected_line_t held_line;
  logic           held_valid;
  ftq_pointer_t   held_pointer;
  int unsigned    held_count;

  // Block ends and fault PCs since the last invalidate
  logic           block_ends    [va_t];

  function automatic string line_text(uop_tag_t tag);
    return $sformatf(
      "start %h%s mode %0d slots %b end half %0d",
      tag.start.address,
      tag.start.noncanonical ? " (flagged)" : "",
      tag.privilege,
      tag.slot_valid,
      tag.end_half
    );
  endfunction

  function automatic logic line_matches(expected_line_t expected, uop_tag_t tag,
                                        uop_t [WIDTH-1:0] uop);
    logic same;
    same = (tag.start == expected.tag.start) && (tag.privilege == expected.tag.privilege) &&
        (tag.slot_valid == expected.tag.slot_valid) && (tag.end_half == expected.tag.end_half);
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (expected.tag.slot_valid[slot] && (uop[slot] != expected.uop[slot])) begin
        same = 1'b0;
      end
    end
    return same;
  endfunction

  always @(posedge clk_i) begin : fill_scoreboard
    uop_chunk_t                  chunk;
    uop_tag_t                    written_tag;
    uop_t           [ WIDTH-1:0] written_uop;
    va_t                         written_end;
    int                          match;
    int unsigned                 waiting;
    logic                        taken;
    logic                        fault;
    logic                        partial;
    logic           [SLOT_W-1:0] last_slot;
    expected_line_t              line;
    int unsigned                 count;
    vpc_t                        base;
    va_t                         line_end;
    logic                        dropped;

    if (!rst_ni) begin
      expected_lines.delete();
      block_ends.delete();
      held_valid = 1'b0;
    end else begin
      waiting = expected_lines.size();
      dropped = 1'b0;

      // Written line against the oldest expected one
      if (fill_write && (tag_write != '0)) begin
        written_tag = tag_write_data;
        for (int slot = 0; slot < WIDTH; slot++) begin
          written_uop[slot] = data_write_line[slot*UOP_STORED_W+:UOP_W];
        end

        match = -1;
        for (int index = 0; index < expected_lines.size(); index++) begin
          if (match < 0 && line_matches(expected_lines[index], written_tag, written_uop)) begin
            match = index;
          end
        end

        if (match > 0) begin
          for (int index = 0; index < match; index++) begin
            $error("fill line lost without a counted drop: %s", line_text(expected_lines[index].tag
                   ));
          end
        end else if (match < 0 && expected_lines.size() == 0) begin
          $error("line written that no taken chunk made: %s", line_text(written_tag));
        end else if (match < 0) begin
          $error("written line differs from the expected one: expected %s, written %s", line_text(
                 expected_lines[0].tag), line_text(written_tag));
          match = 0;
        end
        for (int index = 0; index <= match; index++) begin
          void'(expected_lines.pop_front());
        end

        if (tag_write_set != written_tag.start.address[WINDOW_SHIFT+:UOP_CACHE_SET_W]) begin
          $error("line written into a set other than its start's: %s", line_text(written_tag));
        end

        // Short lines only at a block's end or a fault
        written_end = vpc_window_base(written_tag.start).address +
          va_t'({written_tag.end_half, 1'b0});
        if (!(&written_tag.slot_valid) && !block_ends.exists(written_end)) begin
          $error("short line written that neither ends its block nor stops at a fault: %s",
                 line_text(written_tag));
        end
      end

      // Lines of the chunk taken
      chunk = decode_cache_chunk_i;
      taken = chunk.valid && !queue_build_hold_i;
      if (invalidate_i || !csr_config_i.uop_cache) begin
        expected_lines.delete();
        held_valid = 1'b0;
        if (invalidate_i) begin
          block_ends.delete();
        end
      end else begin
        // Fetch sends nothing between a split block's two chunks
        if (taken && held_valid && ((chunk.pointer != held_pointer) || !chunk.last || ($countones(
            chunk.slot_valid
          ) != 1))) begin
          $error("chunk of block %0d (slots %b, last %b) follows the held first part of block %0d",
                 chunk.pointer, chunk.slot_valid, chunk.last, held_pointer);
        end
        if (taken && held_valid && (chunk.pointer != held_pointer)) begin
          held_valid = 1'b0;
        end

        if (taken) begin
          fault     = chunk.fault != FAULT_NONE;
          partial   = !chunk.last && !(&chunk.slot_valid) && !fault;
          last_slot = '0;
          for (int slot = 0; slot < WIDTH; slot++) begin
            if (chunk.slot_valid[slot]) begin
              last_slot = SLOT_W'(slot);
            end
          end

          // Micro-ops after those of a held first part
          line  = held_valid ? held_line : '0;
          count = held_valid ? held_count : 0;
          for (int slot = 0; slot < WIDTH; slot++) begin
            if (chunk.slot_valid[slot] && !(fault && (SLOT_W'(slot) == last_slot))) begin
              if (count < WIDTH) begin
                line.uop[count]            = chunk.uop[slot];
                line.tag.slot_valid[count] = 1'b1;
              end
              count++;
            end
          end
          if (count > WIDTH) begin
            $error("joined chunks of block %0d hold %0d micro-ops", chunk.pointer, count);
          end

          if (partial && !held_valid) begin
            held_valid   = !kill_i.valid;
            held_pointer = chunk.pointer;
            held_line    = line;
            held_count   = count;
          end else begin
            held_valid = 1'b0;

            // Start, end and mode of the line
            if (cache_ftq_fill_pointer_o != chunk.pointer) begin
              $error("fill start read for block %0d while block %0d is filled",
                     cache_ftq_fill_pointer_o, chunk.pointer);
            end
            base                                     = vpc_window_base(ftq_cache_fill_start_i);
            line_end                                 = chunk.end_address.address;
            line.tag.start                           = base;
            line.tag.start.address[WINDOW_SHIFT-1:0] = {line.uop[0].offset, 1'b0};
            line.tag.privilege                       = privilege_i;
            if (fault) begin
              line_end = base.address + va_t'({chunk.uop[last_slot].offset, 1'b0});
            end
            line.tag.end_half = end_half_t'((line_end - base.address) >> 1);

            if (chunk.last || fault) begin
              block_ends[line_end] = 1'b1;
            end

            if (count != 0 && !line.tag.start.noncanonical) begin
              if (waiting == 2) begin
                dropped = 1'b1;
              end else begin
                expected_lines.push_back(line);
              end
            end
          end
        end
        if (kill_i.valid) begin
          held_valid = 1'b0;
        end
      end

      // Drops only into a full buffer, and every one counted
      if (dropped && !cache_events_o.fill_dropped) begin
        $error("line made while two lines wait, but no drop counted: %s", line_text(line.tag));
      end
      if (cache_events_o.fill_dropped && !dropped) begin
        $error("fill drop counted with room in the fill buffer or no line made");
      end
    end
  end

endmodule : efe_uop_cache_checker
