// ============================================================================
// efe_uop_cache.sv : micro-op cache, lookup sequencer and fill
// ============================================================================

module efe_uop_cache
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Configuration and mode
  input csr_config_t csr_config_i,
  input privilege_e  privilege_i,

  // Kill, restart and invalidation
  input kill_t           kill_i,
  input restart_lookup_t restart_i,
  input logic            invalidate_i,

  // Blocks from the FTQ
  input  delivery_block_t ftq_cache_block_i,
  output logic            cache_ftq_take_o,
  output start_record_t   cache_ftq_start_o,
  output block_handout_t  cache_ftq_handout_o,
  input  logic            ftq_cache_handout_ready_i,

  // Window base of a block being filled
  output ftq_pointer_t cache_ftq_fill_pointer_o,
  input  vpc_t         ftq_cache_fill_start_i,

  // Stream path output
  output stream_chunk_t cache_queue_chunk_o,
  input  logic          queue_cache_ready_i,

  // Decoded micro-ops of the build path, taken while the hold is low
  input uop_chunk_t decode_cache_chunk_i,
  input logic       queue_build_hold_i,

  // Statistics
  output cache_events_t cache_events_o
);

  localparam int unsigned SETS = UOP_CACHE_SETS;
  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned SET_W = UOP_CACHE_SET_W;
  localparam int unsigned WAY_W = UOP_CACHE_WAY_W;
  localparam int unsigned ROW_W = $clog2(SETS * WAYS);
  localparam int unsigned OUT_DEPTH = 2;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;

  // ==========================================================================
  // Arrays
  // ==========================================================================
  logic     [SETS-1:0][  WAYS-1:0] valid_q;
  logic     [SETS-1:0][PLRU_W-1:0] plru_q;

  logic                            tag_read;
  set_t                            tag_read_set;
  uop_tag_t [WAYS-1:0]             tag_read_data;
  logic     [WAYS-1:0]             tag_write;
  set_t                            tag_write_set;
  uop_tag_t                        tag_write_data;

  for (genvar way = 0; way < WAYS; way++) begin : g_tag
    efe_ram_1r1w #(
      .DEPTH (SETS),
      .WIDTH (UOP_TAG_W),
      .MACROS(MACROS)
    ) u_tag (
      .clk_i          (clk_i),
      .read_enable_i  (tag_read),
      .read_address_i (tag_read_set),
      .read_data_o    (tag_read_data[way]),
      .write_enable_i (tag_write[way]),
      .write_address_i(tag_write_set),
      .write_data_i   (tag_write_data)
    );
  end

  logic                   data_enable;
  logic                   data_write;
  logic [      ROW_W-1:0] data_row;
  logic [LINE_DATA_W-1:0] data_write_line;
  logic [LINE_DATA_W-1:0] data_read_line;

  efe_ram_1rw #(
    .DEPTH (SETS * WAYS),
    .WIDTH (LINE_DATA_W),
    .MACROS(MACROS)
  ) u_data (
    .clk_i       (clk_i),
    .enable_i    (data_enable),
    .write_i     (data_write),
    .address_i   (data_row),
    .write_data_i(data_write_line),
    .read_data_o (data_read_line)
  );

  // ==========================================================================
  // Lookup stage L1
  // ==========================================================================
  // An L1 lookup compares the tags read in L0 once and latches the outcome
  // while it waits, so that L0 stays free for fill tag reads. A latched hit
  // keeps fills out of its set until its data read is issued.
  logic                    l1_valid_q;
  ftq_pointer_t            l1_pointer_q;
  vpc_t                    l1_address_q;
  logic                    l1_forced_q;
  logic                    l1_known_q;
  offset_t                 l1_end_offset_q;
  logic                    l1_ends_taken_q;
  logic                    l1_resolved_q;
  logic                    l1_hit_q;
  way_t                    l1_way_q;
  uop_tag_t                l1_tag_q;
  logic                    l1_issued_q;

  logic                    enabled;
  set_t                    l1_set;
  logic         [WAYS-1:0] way_match;
  way_t                    match_way;
  logic                    live_hit;
  logic                    hit;
  way_t                    hit_way;
  uop_tag_t                hit_tag;
  logic                    view_matches;
  logic                    known;
  offset_t                 end_offset;
  logic                    ends_taken;
  logic                    covered;
  vpc_t                    line_end;

  assign enabled = csr_config_i.uop_cache;
  assign l1_set  = l1_address_q.address[WINDOW_SHIFT+:SET_W];

  always_comb begin
    match_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_match[way] = valid_q[l1_set][way] & (tag_read_data[way].start == l1_address_q)
                     & (tag_read_data[way].privilege == privilege_i);
      if (way_match[way]) begin
        match_way = way_t'(way);
      end
    end
  end

  assign live_hit     = enabled & ~l1_address_q.noncanonical & ~l1_forced_q & (|way_match);
  assign hit          = l1_resolved_q ? l1_hit_q : live_hit;
  assign hit_way      = l1_resolved_q ? l1_way_q : match_way;
  assign hit_tag      = l1_resolved_q ? l1_tag_q : tag_read_data[match_way];

  assign view_matches = ftq_cache_block_i.valid & (ftq_cache_block_i.pointer == l1_pointer_q);
  assign known        = l1_known_q | view_matches;
  assign end_offset   = l1_known_q ? l1_end_offset_q : ftq_cache_block_i.end_offset;
  assign ends_taken   = l1_known_q ? l1_ends_taken_q : ftq_cache_block_i.ends_taken;
  assign covered      = hit_tag.end_half > {1'b0, end_offset};
  assign line_end     = vpc_at_half(vpc_window_base(l1_address_q), hit_tag.end_half);

  // --------------------------------------------------------------------------
  // Stream output buffer
  // --------------------------------------------------------------------------
  stream_chunk_t [OUT_DEPTH-1:0] out_q;
  logic                          out_head_q;
  logic          [          1:0] out_count_q;
  logic                          inflight_q;
  stream_chunk_t                 inflight_chunk_q;
  logic                          out_pop;
  logic                          data_room;

  assign out_pop   = (out_count_q != 2'd0) & queue_cache_ready_i;
  assign data_room = ({1'b0, out_count_q} + {2'b00, inflight_q} - {2'b00, out_pop}) < 3'd2;

  // --------------------------------------------------------------------------
  // L1 outcome
  // --------------------------------------------------------------------------
  logic restart;
  logic l1_lookup;
  logic issue;
  logic advance;
  logic block_done;
  logic continue_line;
  logic handout_valid;

  assign restart   = kill_i.valid;
  assign l1_lookup = l1_valid_q & ~restart;
  assign issue     = l1_lookup & hit & ~l1_issued_q & data_room;

  always_comb begin
    advance = 1'b0;
    if (l1_lookup) begin
      if (hit) begin
        advance = (l1_issued_q | issue) & known;
      end else begin
        advance = ftq_cache_handout_ready_i;
      end
    end
  end

  assign block_done    = advance & (~hit | covered);
  assign continue_line = advance & hit & ~covered;
  assign handout_valid = l1_lookup & ~hit;

  // A restart PC that misses goes to fetch in its L1 cycle, before P2 has
  // written its block, with its end to follow. The block is taken from the
  // FTQ when P2 writes it.
  logic         pending_take_q;
  ftq_pointer_t pending_pointer_q;
  logic         pending_take;

  assign pending_take = pending_take_q & ftq_cache_block_i.valid
                      & (ftq_cache_block_i.pointer == pending_pointer_q);

  always_comb begin
    cache_ftq_handout_o             = '0;
    cache_ftq_handout_o.valid       = handout_valid;
    cache_ftq_handout_o.pointer     = l1_pointer_q;
    cache_ftq_handout_o.start       = l1_address_q;
    cache_ftq_handout_o.end_offset  = known ? end_offset : OFFSET_W'(WINDOW_HALVES - 1);
    cache_ftq_handout_o.ends_taken  = known & ends_taken;
    cache_ftq_handout_o.end_pending = ~known;
  end

  // ==========================================================================
  // Next block
  // ==========================================================================
  // A block that follows its predecessor sequentially starts at the
  // predecessor's actual end. After a stream block that is the end of its
  // last line; after a build block only the fetch unit knows it, so the
  // successor goes to the build path as well.
  logic cursor_start_valid_q;
  vpc_t cursor_start_q;
  logic previous_build_q;
  logic previous_sequential_q;
  logic previous_path_build_q;

  logic correction_valid;
  vpc_t correction;
  logic force_build;
  logic take_next;
  vpc_t next_start;

  always_comb begin
    correction_valid = cursor_start_valid_q;
    correction       = cursor_start_q;
    force_build      = previous_build_q & previous_sequential_q;
    if (block_done) begin
      correction_valid = hit & ~ends_taken;
      correction       = line_end;
      force_build      = ~hit & ~ends_taken;
    end
  end

  assign take_next  = ~restart & (~l1_valid_q | block_done) & ftq_cache_block_i.valid
                    & ~(l1_valid_q & ~l1_known_q & view_matches) & ~pending_take_q;
  assign next_start = correction_valid ? correction : ftq_cache_block_i.start;

  assign cache_ftq_take_o = take_next | (l1_lookup & ~l1_known_q & view_matches)
                          | (pending_take & ~restart);

  always_comb begin
    cache_ftq_start_o = '0;
    cache_ftq_start_o.valid   = take_next & correction_valid & (next_start != ftq_cache_block_i.start);
    cache_ftq_start_o.pointer = ftq_cache_block_i.pointer;
    cache_ftq_start_o.start = next_start;
  end

  // ==========================================================================
  // Fill
  // ==========================================================================
  fill_line_t [1:0] fill_q;
  logic             fill_head_q;
  logic       [1:0] fill_count_q;
  logic             fill_compare_q;
  logic             fill_ready_q;
  way_t             fill_way_q;

  fill_line_t       fill_head;
  fill_line_t       new_line;
  fill_line_t       joined_line;
  fill_line_t       made_line;
  logic             make_line;
  logic             push_line;
  logic             fill_read;
  logic             fill_write;
  logic             fill_blocked;
  way_t             fill_way;

  assign fill_head = fill_q[fill_head_q];

  // --------------------------------------------------------------------------
  // Line from a decoded chunk
  // --------------------------------------------------------------------------
  // The faulting micro-op is the chunk's last and stays out of the line,
  // which then ends at that instruction's PC.
  logic [SLOT_W-1:0] last_slot;
  logic [ WIDTH-1:0] line_slots;
  vpc_t              chunk_base;

  always_comb begin
    last_slot = '0;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (decode_cache_chunk_i.slot_valid[slot]) begin
        last_slot = SLOT_W'(slot);
      end
    end
  end

  assign cache_ftq_fill_pointer_o = decode_cache_chunk_i.pointer;
  assign chunk_base               = vpc_window_base(ftq_cache_fill_start_i);

  always_comb begin
    line_slots = decode_cache_chunk_i.slot_valid;
    if (decode_cache_chunk_i.fault != FAULT_NONE) begin
      line_slots[last_slot] = 1'b0;
    end

    new_line = '0;
    new_line.valid = 1'b1;
    new_line.tag.start = chunk_base;
    new_line.tag.start.address[WINDOW_SHIFT-1:0] = {decode_cache_chunk_i.uop[0].offset, 1'b0};
    new_line.tag.privilege = privilege_i;
    new_line.tag.slot_valid = line_slots;
    new_line.tag.end_half = end_half_of(decode_cache_chunk_i.uop[0].offset,
                                        decode_cache_chunk_i.end_address.address[WINDOW_SHIFT-1:1]);
    if (decode_cache_chunk_i.fault != FAULT_NONE) begin
      new_line.tag.end_half = {1'b0, decode_cache_chunk_i.uop[last_slot].offset};
    end
    new_line.set = new_line.tag.start.address[WINDOW_SHIFT+:SET_W];
    new_line.uop = decode_cache_chunk_i.uop;
  end

  // --------------------------------------------------------------------------
  // Join of a split block
  // --------------------------------------------------------------------------
  // Fetch passes the starts before a straddling last instruction on their own
  // while the next window is unanswered, so the block's chunk before the last
  // is short. Its line waits here for the block's next chunk, which holds just
  // the straddling instruction, and the two are written as one line. A chunk
  // that is short with last low comes from that split alone.
  logic                     join_valid_q;
  ftq_pointer_t             join_pointer_q;
  uop_tag_t                 join_tag_q;
  uop_t         [WIDTH-2:0] join_uop_q;

  logic                     chunk_taken;
  logic                     chunk_short;
  logic                     join_match;
  logic                     hold_line;
  logic                     straddle_present;

  assign chunk_taken = decode_cache_chunk_i.valid & ~queue_build_hold_i;
  assign chunk_short = ~decode_cache_chunk_i.last & (decode_cache_chunk_i.fault == FAULT_NONE)
                     & ~decode_cache_chunk_i.slot_valid[WIDTH-1];
  assign join_match = join_valid_q & (decode_cache_chunk_i.pointer == join_pointer_q);
  assign hold_line = chunk_taken & chunk_short & ~join_match & enabled & (|line_slots)
                   & ~new_line.tag.start.noncanonical & ~invalidate_i & ~kill_i.valid;

  // A faulting straddling instruction stays out, and the held line already
  // ends at its PC.
  assign straddle_present = decode_cache_chunk_i.slot_valid[0]
                          & (decode_cache_chunk_i.fault == FAULT_NONE);

  // Held slots are filled from 0, so the straddling micro-op goes into the
  // first slot that is not valid.
  always_comb begin
    joined_line              = '0;
    joined_line.valid        = 1'b1;
    joined_line.tag          = join_tag_q;
    joined_line.set          = join_tag_q.start.address[WINDOW_SHIFT+:SET_W];
    joined_line.uop[WIDTH-1] = decode_cache_chunk_i.uop[0];
    for (int slot = 0; slot < WIDTH - 1; slot++) begin
      joined_line.uop[slot] = join_tag_q.slot_valid[slot] ? join_uop_q[slot]
                                                          : decode_cache_chunk_i.uop[0];
    end
    if (straddle_present) begin
      joined_line.tag.slot_valid = {join_tag_q.slot_valid[WIDTH-2:0], 1'b1};
      joined_line.tag.end_half = end_half_of(
        join_tag_q.start.address[WINDOW_SHIFT-1:1],
        decode_cache_chunk_i.end_address.address[WINDOW_SHIFT-1:1]
      );
    end
  end

  assign made_line = join_match ? joined_line : new_line;

  assign make_line = chunk_taken & enabled & ~invalidate_i
                   & (join_match | (~chunk_short & (|line_slots)
                                    & ~new_line.tag.start.noncanonical));
  assign push_line = make_line & (fill_count_q != 2'd2);

  // --------------------------------------------------------------------------
  // Way choice: a line with the same start, else an invalid way, else LRU
  // --------------------------------------------------------------------------
  always_comb begin
    logic same_found;
    logic free_found;
    way_t same_way;
    way_t free_way;
    same_found = 1'b0;
    free_found = 1'b0;
    same_way   = '0;
    free_way   = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (valid_q[fill_head.set][way] && (tag_read_data[way].start == fill_head.tag.start)
          && (tag_read_data[way].privilege == fill_head.tag.privilege)) begin
        same_found = 1'b1;
        same_way   = way_t'(way);
      end
      if (!valid_q[fill_head.set][way]) begin
        free_found = 1'b1;
        free_way   = way_t'(way);
      end
    end
    if (same_found) begin
      fill_way = same_way;
    end else if (free_found) begin
      fill_way = free_way;
    end else begin
      fill_way = plru_victim(plru_q[fill_head.set]);
    end
  end

  // ==========================================================================
  // Tag read port (L0)
  // ==========================================================================
  vpc_t l0_address;
  logic l0_lookup;

  always_comb begin
    l0_lookup  = 1'b0;
    l0_address = next_start;
    if (restart) begin
      l0_lookup  = 1'b1;
      l0_address = restart_i.start;
    end else if (continue_line) begin
      l0_lookup  = 1'b1;
      l0_address = line_end;
    end else if (take_next) begin
      l0_lookup = 1'b1;
    end
  end

  assign fill_read = enabled & ~l0_lookup & ~invalidate_i & (fill_count_q != 2'd0) & ~fill_compare_q
                   & ~fill_ready_q;
  assign tag_read = l0_lookup | fill_read;
  assign tag_read_set = l0_lookup ? l0_address.address[WINDOW_SHIFT+:SET_W] : fill_head.set;

  // A write waits for a cycle with no data read and no tag read of its set,
  // and stays out of the set of a latched hit whose data is not yet read.
  // Lines still buffered when the cache is disabled are dropped unwritten.
  assign fill_blocked = issue | (tag_read & (tag_read_set == fill_head.set))
                      | (l1_lookup & hit & ~l1_issued_q & (l1_set == fill_head.set));
  assign fill_write = enabled & fill_ready_q & ~fill_blocked & ~invalidate_i;

  assign tag_write_set = fill_head.set;
  assign tag_write_data = fill_head.tag;
  always_comb begin
    tag_write             = '0;
    tag_write[fill_way_q] = fill_write;
  end

  // ==========================================================================
  // Data port
  // ==========================================================================
  always_comb begin
    data_write_line = '0;
    for (int slot = 0; slot < UOP_CACHE_LINE_UOPS; slot++) begin
      data_write_line[slot*UOP_STORED_W+:UOP_W] = fill_head.uop[slot];
    end
  end

  assign data_enable = issue | fill_write;
  assign data_write  = ~issue;
  assign data_row    = issue ? {l1_set, hit_way} : {fill_head.set, fill_way_q};

  stream_chunk_t read_chunk;

  always_comb begin
    read_chunk = inflight_chunk_q;
    for (int slot = 0; slot < WIDTH; slot++) begin
      read_chunk.uop[slot] = data_read_line[slot*UOP_STORED_W+:UOP_W];
    end
  end

  // ==========================================================================
  // Stream output
  // ==========================================================================
  assign cache_queue_chunk_o = (out_count_q != 2'd0) ? out_q[out_head_q] : '0;

  stream_chunk_t issue_chunk;

  always_comb begin
    issue_chunk            = '0;
    issue_chunk.valid      = 1'b1;
    issue_chunk.pointer    = l1_pointer_q;
    issue_chunk.end_half   = hit_tag.end_half;
    issue_chunk.slot_valid = hit_tag.slot_valid;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      inflight_chunk_q <= issue_chunk;
    end
    if (inflight_q && !restart) begin
      out_q[out_head_q^out_count_q[0]] <= read_chunk;
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_comb begin
    cache_events_o                  = '0;
    cache_events_o.uop_cache_lookup = l1_lookup & ~l1_resolved_q;
    cache_events_o.uop_cache_hit    = l1_lookup & ~l1_resolved_q & live_hit;
    cache_events_o.uop_cache_fill   = fill_write;
    cache_events_o.fill_dropped     = make_line & ~push_line;
    cache_events_o.path_switch      = block_done & (previous_path_build_q != ~hit);
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q               <= '0;
      plru_q                <= '0;
      l1_valid_q            <= 1'b0;
      l1_pointer_q          <= '0;
      l1_address_q          <= '0;
      l1_forced_q           <= 1'b0;
      l1_known_q            <= 1'b0;
      l1_end_offset_q       <= '0;
      l1_ends_taken_q       <= 1'b0;
      l1_resolved_q         <= 1'b0;
      l1_hit_q              <= 1'b0;
      l1_way_q              <= '0;
      l1_tag_q              <= '0;
      l1_issued_q           <= 1'b0;
      cursor_start_valid_q  <= 1'b0;
      cursor_start_q        <= '0;
      pending_take_q        <= 1'b0;
      pending_pointer_q     <= '0;
      previous_build_q      <= 1'b0;
      previous_sequential_q <= 1'b0;
      previous_path_build_q <= 1'b0;
      inflight_q            <= 1'b0;
      out_head_q            <= 1'b0;
      out_count_q           <= '0;
      fill_head_q           <= 1'b0;
      fill_count_q          <= '0;
      fill_compare_q        <= 1'b0;
      fill_ready_q          <= 1'b0;
      fill_way_q            <= '0;
      join_valid_q          <= 1'b0;
    end else begin

      // L1 register
      if (restart) begin
        l1_valid_q    <= 1'b1;
        l1_pointer_q  <= restart_i.pointer;
        l1_address_q  <= restart_i.start;
        l1_forced_q   <= 1'b0;
        l1_known_q    <= 1'b0;
        l1_resolved_q <= 1'b0;
        l1_issued_q   <= 1'b0;
      end else if (continue_line) begin
        l1_address_q    <= line_end;
        l1_forced_q     <= 1'b0;
        l1_known_q      <= 1'b1;
        l1_end_offset_q <= end_offset;
        l1_ends_taken_q <= ends_taken;
        l1_resolved_q   <= 1'b0;
        l1_issued_q     <= 1'b0;
      end else if (take_next) begin
        l1_valid_q      <= 1'b1;
        l1_pointer_q    <= ftq_cache_block_i.pointer;
        l1_address_q    <= next_start;
        l1_forced_q     <= force_build;
        l1_known_q      <= 1'b1;
        l1_end_offset_q <= ftq_cache_block_i.end_offset;
        l1_ends_taken_q <= ftq_cache_block_i.ends_taken;
        l1_resolved_q   <= 1'b0;
        l1_issued_q     <= 1'b0;
      end else if (block_done) begin
        l1_valid_q <= 1'b0;
      end else if (l1_lookup) begin
        l1_resolved_q <= 1'b1;
        l1_hit_q      <= hit;
        l1_way_q      <= hit_way;
        l1_tag_q      <= hit_tag;
        l1_issued_q   <= l1_issued_q | issue;
        if (view_matches && !l1_known_q) begin
          l1_known_q      <= 1'b1;
          l1_end_offset_q <= ftq_cache_block_i.end_offset;
          l1_ends_taken_q <= ftq_cache_block_i.ends_taken;
        end
      end

      // Successor bookkeeping
      if (restart) begin
        cursor_start_valid_q  <= 1'b0;
        previous_build_q      <= 1'b0;
        previous_sequential_q <= 1'b0;
        pending_take_q        <= 1'b0;
      end else if (pending_take) begin
        pending_take_q        <= 1'b0;
        previous_sequential_q <= ~ftq_cache_block_i.ends_taken;
      end else if (block_done) begin
        pending_take_q        <= ~known;
        pending_pointer_q     <= l1_pointer_q;
        cursor_start_valid_q  <= ~take_next & hit & ~ends_taken;
        cursor_start_q        <= line_end;
        previous_build_q      <= ~hit;
        previous_sequential_q <= ~ends_taken;
        previous_path_build_q <= ~hit;
      end else if (take_next) begin
        cursor_start_valid_q <= 1'b0;
      end

      // Stream output buffer
      if (restart) begin
        inflight_q  <= 1'b0;
        out_count_q <= '0;
        out_head_q  <= 1'b0;
      end else begin
        inflight_q  <= issue;
        out_count_q <= out_count_q + {1'b0, inflight_q} - {1'b0, out_pop};
        if (out_pop) begin
          out_head_q <= ~out_head_q;
        end
      end

      // Valid bits and replacement
      if (invalidate_i) begin
        valid_q <= '0;
      end else if (fill_write) begin
        valid_q[fill_head.set][fill_way_q] <= 1'b1;
      end
      if (fill_write) begin
        plru_q[fill_head.set] <= plru_touch(plru_q[fill_head.set], fill_way_q);
      end else if (issue) begin
        plru_q[l1_set] <= plru_touch(plru_q[l1_set], hit_way);
      end

      // Fill buffer
      if (invalidate_i || !enabled) begin
        fill_count_q   <= '0;
        fill_head_q    <= 1'b0;
        fill_compare_q <= 1'b0;
        fill_ready_q   <= 1'b0;
      end else begin
        fill_count_q <= fill_count_q + {1'b0, push_line} - {1'b0, fill_write};
        if (fill_write) begin
          fill_head_q <= ~fill_head_q;
        end
        fill_compare_q <= fill_read;
        if (fill_compare_q) begin
          fill_ready_q <= 1'b1;
          fill_way_q   <= fill_way;
        end else if (fill_write) begin
          fill_ready_q <= 1'b0;
        end
      end

      // Held line
      join_valid_q <= hold_line | (join_valid_q & ~chunk_taken & enabled & ~invalidate_i
                                   & ~kill_i.valid);
    end
  end

  // Fill buffer payload
  always_ff @(posedge clk_i) begin
    if (push_line) begin
      fill_q[fill_head_q^fill_count_q[0]] <= made_line;
    end
  end

  // The payload loads whenever a short chunk is presented, which keeps the
  // queue's hold off its enables. No other short chunk comes before the held
  // line's own next chunk, and join_valid_q alone marks a held line.
  always_ff @(posedge clk_i) begin
    if (decode_cache_chunk_i.valid && chunk_short) begin
      join_pointer_q <= decode_cache_chunk_i.pointer;
      join_tag_q     <= new_line.tag;
      join_uop_q     <= new_line.uop[WIDTH-2:0];
    end
  end

endmodule : efe_uop_cache
