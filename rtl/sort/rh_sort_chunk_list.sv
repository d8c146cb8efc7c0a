// Free list and per-leaf chunk lists of the run buffer, with fill and drain pointers.
module rh_sort_chunk_list
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Chunk requests
    input  logic                            alloc_valid,
    input  leaf_t                           alloc_leaf,
    input  chunk_request_t                  alloc_request,
    output logic           [NUM_LEAVES-1:0] leaf_room,
    output logic                            flight_full,

    // Line writes, one a cycle
    input  logic         write_valid,
    input  leaf_t        write_leaf,
    input  logic         write_formation,  // run formation: the group ends with write_end
    input  logic         write_end,
    output chunk_t       write_chunk,
    output chunk_count_t write_line,
    output chunk_entry_t write_entry,
    output logic         write_keep,       // the line belongs to a chunk that is not discarded

    // Drain reads
    input  logic        [NUM_LEAVES-1:0] read_grant,
    output chunk_t      [NUM_LEAVES-1:0] read_chunk,
    output chunk_count_t [NUM_LEAVES-1:0] read_line,
    output leaf_count_t [NUM_LEAVES-1:0] leaf_lines,

    // Discard
    input logic [NUM_LEAVES-1:0] discard,  // drop every chunk held or in flight

    // Checker view
    output logic   [CHUNKS_W-1:0]    free_count,
    output held_t  [NUM_LEAVES-1:0]  held,
    output logic   [2:0]             release_valid,
    output chunk_t [2:0]             release_chunk,
    output chunk_t                   alloc_chunk
);

  // ==========================================================================
  // FREE LIST
  // ==========================================================================
  // A ring of chunk numbers with one pop and up to three pushes a cycle: the
  // two drain lanes and the discard walk.
  chunk_t [CHUNKS-1:0] free_q;
  chunk_t free_read_q;
  chunk_t free_write_q;
  logic [CHUNKS_W-1:0] free_count_q;
  logic [$clog2(FLIGHT_LIMIT+1)-1:0] flight_total_q;
  logic [$clog2(SHARED_CHUNKS+1)-1:0] shared_used_q;

  logic [2:0] push_valid;
  chunk_t [2:0] push_chunk;
  logic [1:0] push_count;

  assign alloc_chunk = free_q[free_read_q];
  assign flight_full = (flight_total_q >= $bits(flight_total_q)'(FLIGHT_LIMIT));
  assign free_count = free_count_q;
  assign release_valid = push_valid;
  assign release_chunk = push_chunk;

  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < 3; port++) begin
      push_count = push_count + 2'(push_valid[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        free_q[chunk] <= chunk_t'(chunk);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= CHUNKS_W'(CHUNKS);
    end else if (abort) begin
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        free_q[chunk] <= chunk_t'(chunk);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= CHUNKS_W'(CHUNKS);
    end else begin
      automatic chunk_t slot = free_write_q;
      for (int unsigned port = 0; port < 3; port++) begin
        if (push_valid[port]) begin
          free_q[slot] <= push_chunk[port];
          slot = slot + 1'b1;
        end
      end
      free_write_q <= free_write_q + chunk_t'(push_count);
      if (alloc_valid) begin
        free_read_q <= free_read_q + 1'b1;
      end
      free_count_q <= free_count_q + CHUNKS_W'(push_count) - CHUNKS_W'(alloc_valid);
    end
  end

  // ==========================================================================
  // LEAF LISTS
  // ==========================================================================
  // Entries from head to fill have arrived, entries from fill to tail are in
  // flight. The first skip entries from head are being discarded.
  list_index_t [NUM_LEAVES-1:0] head_q;
  list_index_t [NUM_LEAVES-1:0] fill_q;
  list_index_t [NUM_LEAVES-1:0] tail_q;
  held_t [NUM_LEAVES-1:0] held_q;
  held_t [NUM_LEAVES-1:0] flight_q;
  held_t [NUM_LEAVES-1:0] skip_q;
  chunk_count_t [NUM_LEAVES-1:0] fill_line_q;
  chunk_count_t [NUM_LEAVES-1:0] read_line_q;
  leaf_count_t [NUM_LEAVES-1:0] avail_q;
  chunk_entry_t [NUM_LEAVES-1:0][LEAF_CHUNKS-1:0] entries_q;

  held_t [NUM_LEAVES-1:0] held_next;
  logic [NUM_LEAVES-1:0] read_release;
  logic [NUM_LEAVES-1:0] skip_ready;
  logic [NUM_LEAVES-1:0] skip_release;
  logic [NUM_LEAVES-1:0] leaf_alloc;
  logic [NUM_LEAVES-1:0] leaf_write;
  chunk_entry_t [NUM_LEAVES-1:0] head_entry;

  // WRITE SIDE
  chunk_entry_t fill_entry;
  chunk_count_t fill_line;
  list_index_t fill_index;
  list_index_t head_index;
  held_t skip_count;
  list_index_t fill_offset;
  logic write_last;

  assign fill_index = fill_q[write_leaf];
  assign head_index = head_q[write_leaf];
  assign skip_count = skip_q[write_leaf];
  assign fill_entry = entries_q[write_leaf][fill_index];
  assign fill_line = fill_line_q[write_leaf];
  assign fill_offset = fill_index - head_index;
  assign write_chunk = fill_entry.chunk;
  assign write_line = fill_line;
  assign write_entry = fill_entry;
  assign write_keep = (held_t'(fill_offset) >= skip_count);
  assign write_last = write_formation ? write_end : (fill_line + 1'b1 == fill_entry.lines);

  // DISCARD WALK
  // The lowest leaf with a discarded head that has fully arrived returns it.
  always_comb begin
    skip_release = '0;
    for (int leaf = NUM_LEAVES - 1; leaf >= 0; leaf--) begin
      if (skip_ready[leaf]) begin
        skip_release = '0;
        skip_release[leaf] = 1'b1;
      end
    end
  end

  always_comb begin
    push_valid = '0;
    push_chunk = '0;
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      if (read_release[leaf]) begin
        push_valid[leaf%2] = 1'b1;
        push_chunk[leaf%2] = head_entry[leaf].chunk;
      end
      if (skip_release[leaf]) begin
        push_valid[2] = 1'b1;
        push_chunk[2] = head_entry[leaf].chunk;
      end
    end
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    logic head_arrived;
    logic read_last;
    logic keep;
    held_t flight_next;

    assign head_entry[leaf] = entries_q[leaf][head_q[leaf]];
    assign leaf_alloc[leaf] = alloc_valid && (alloc_leaf == leaf_t'(leaf));
    assign leaf_write[leaf] = write_valid && (write_leaf == leaf_t'(leaf));
    assign keep = leaf_write[leaf] && write_keep;
    assign read_last = (read_line_q[leaf] + 1'b1 == head_entry[leaf].lines);
    assign read_release[leaf] = read_grant[leaf] && read_last;
    assign head_arrived = (fill_q[leaf] != head_q[leaf]) || (flight_q[leaf] == '0);
    assign skip_ready[leaf] = (skip_q[leaf] != '0) && (held_q[leaf] != '0) && head_arrived;

    assign held_next[leaf] = held_q[leaf] + held_t'(leaf_alloc[leaf]) -
        held_t'(read_release[leaf] || skip_release[leaf]);
    assign flight_next = flight_q[leaf] + held_t'(leaf_alloc[leaf]) -
        held_t'(leaf_write[leaf] && write_last);

    assign read_chunk[leaf] = head_entry[leaf].chunk;
    assign read_line[leaf] = read_line_q[leaf];
    assign leaf_lines[leaf] = (skip_q[leaf] != '0) ? '0 : avail_q[leaf];
    assign held[leaf] = held_q[leaf];
    assign leaf_room[leaf] = (held_q[leaf] < held_t'(OWN_CHUNKS)) ||
        ((held_q[leaf] < held_t'(LEAF_CHUNKS)) &&
         (shared_used_q < $bits(shared_used_q)'(SHARED_CHUNKS)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[leaf]      <= '0;
        fill_q[leaf]      <= '0;
        tail_q[leaf]      <= '0;
        held_q[leaf]      <= '0;
        flight_q[leaf]    <= '0;
        skip_q[leaf]      <= '0;
        fill_line_q[leaf] <= '0;
        read_line_q[leaf] <= '0;
        avail_q[leaf]     <= '0;
      end else if (abort) begin
        head_q[leaf]      <= '0;
        fill_q[leaf]      <= '0;
        tail_q[leaf]      <= '0;
        held_q[leaf]      <= '0;
        flight_q[leaf]    <= '0;
        skip_q[leaf]      <= '0;
        fill_line_q[leaf] <= '0;
        read_line_q[leaf] <= '0;
        avail_q[leaf]     <= '0;
      end else begin
        if (leaf_alloc[leaf]) begin
          tail_q[leaf] <= tail_q[leaf] + 1'b1;
        end
        if (leaf_write[leaf]) begin
          if (write_last) begin
            fill_q[leaf]      <= fill_q[leaf] + 1'b1;
            fill_line_q[leaf] <= '0;
          end else begin
            fill_line_q[leaf] <= fill_line_q[leaf] + 1'b1;
          end
        end
        if (read_release[leaf] || skip_release[leaf]) begin
          head_q[leaf]      <= head_q[leaf] + 1'b1;
          read_line_q[leaf] <= '0;
        end else if (read_grant[leaf]) begin
          read_line_q[leaf] <= read_line_q[leaf] + 1'b1;
        end
        held_q[leaf]   <= held_next[leaf];
        flight_q[leaf] <= flight_next;
        if (discard[leaf]) begin
          skip_q[leaf]  <= held_q[leaf] + held_t'(leaf_alloc[leaf]);
          avail_q[leaf] <= '0;
        end else begin
          skip_q[leaf]  <= skip_q[leaf] - held_t'(skip_release[leaf]);
          avail_q[leaf] <= avail_q[leaf] + leaf_count_t'(keep) - leaf_count_t'(read_grant[leaf]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (leaf_alloc[leaf]) begin
        entries_q[leaf][tail_q[leaf]] <= '{
            chunk: alloc_chunk,
            lines: alloc_request.lines,
            flag: alloc_request.flag,
            run_first: alloc_request.run_first,
            key_first: alloc_request.key_first
        };
      end
      // A run formation group learns its size from its last line
      if (leaf_write[leaf] && write_formation && write_end) begin
        entries_q[leaf][fill_q[leaf]].lines <= fill_line_q[leaf] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // COUNTS
  // ==========================================================================
  logic [$clog2(SHARED_CHUNKS+1)-1:0] shared_next;
  logic flight_done;

  always_comb begin
    shared_next = '0;
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      if (held_next[leaf] > held_t'(OWN_CHUNKS)) begin
        shared_next = shared_next + $bits(shared_next)'(held_next[leaf] - held_t'(OWN_CHUNKS));
      end
    end
  end

  assign flight_done = write_valid && write_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_total_q <= '0;
      shared_used_q  <= '0;
    end else if (abort) begin
      flight_total_q <= '0;
      shared_used_q  <= '0;
    end else begin
      flight_total_q <= flight_total_q + $bits(flight_total_q)'(alloc_valid) -
          $bits(flight_total_q)'(flight_done);
      shared_used_q <= shared_next;
    end
  end

endmodule
