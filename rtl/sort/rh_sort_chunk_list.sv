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
    input  logic           write_valid,
    input  leaf_t          write_leaf,
    input  logic           write_formation,  // run formation: the group ends with write_end
    input  logic           write_end,
    output chunk_t         write_chunk,
    output chunk_count_t   write_line,
    output chunk_request_t write_info,
    output logic           write_keep,       // the line belongs to a chunk that is not discarded

    // Drain reads
    input  logic         [NUM_LEAVES-1:0] read_grant,
    output chunk_t       [NUM_LEAVES-1:0] read_chunk,
    output chunk_count_t [NUM_LEAVES-1:0] read_line,
    output leaf_count_t  [NUM_LEAVES-1:0] leaf_lines,
    output held_t        [NUM_LEAVES-1:0] leaf_flight,

    // Discard
    input logic [NUM_LEAVES-1:0] discard,  // drop every chunk held or in flight

    // Checker view
    output logic   [  CHUNKS_W-1:0] free_count,
    output held_t  [NUM_LEAVES-1:0] held,
    output logic   [           2:0] release_valid,
    output chunk_t [           2:0] release_chunk,
    output chunk_t                  alloc_chunk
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
  // Each leaf's chunks are linked through a next table indexed by chunk, and
  // a request table keeps each chunk's size and flags. A leaf's chunks from
  // head up to fill have arrived, those from fill to tail are in flight. A
  // discard marks the chunks held at that moment to be returned unread.
  chunk_t [CHUNKS-1:0] next_q;
  chunk_request_t [CHUNKS-1:0] info_q;

  chunk_t [NUM_LEAVES-1:0] head_q;
  chunk_t [NUM_LEAVES-1:0] fill_q;
  chunk_t [NUM_LEAVES-1:0] tail_q;
  chunk_count_t [NUM_LEAVES-1:0] head_lines_q;
  held_t [NUM_LEAVES-1:0] held_q;
  held_t [NUM_LEAVES-1:0] flight_q;
  held_t [NUM_LEAVES-1:0] skip_q;
  held_t [NUM_LEAVES-1:0] flight_skip_q;
  chunk_count_t [NUM_LEAVES-1:0] fill_line_q;
  chunk_count_t [NUM_LEAVES-1:0] read_line_q;
  leaf_count_t [NUM_LEAVES-1:0] avail_q;

  held_t [NUM_LEAVES-1:0] held_next;
  logic [NUM_LEAVES-1:0] read_release;
  logic [NUM_LEAVES-1:0] skip_ready;
  logic [NUM_LEAVES-1:0] skip_release;
  logic [NUM_LEAVES-1:0] leaf_alloc;
  logic [NUM_LEAVES-1:0] leaf_write;

  // WRITE SIDE
  chunk_t fill_chunk;
  chunk_request_t fill_info;
  chunk_count_t fill_line;
  logic write_last;
  chunk_t fill_following;

  assign fill_chunk = fill_q[write_leaf];
  assign fill_info = info_q[fill_chunk];
  assign fill_line = fill_line_q[write_leaf];
  assign fill_following = next_q[fill_chunk];
  assign write_chunk = fill_chunk;
  assign write_line = fill_line;
  assign write_info = fill_info;
  assign write_keep = (flight_skip_q[write_leaf] == '0);
  assign write_last = write_formation ? write_end : (fill_line + 1'b1 == fill_info.lines);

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

  // RETURNED CHUNKS
  // The drain lanes serve even and odd leaves, so at most one leaf of each
  // parity and one discarded head return a chunk a cycle. Each return looks
  // up the chunk after it, which becomes the leaf's head.
  chunk_t [2:0] after_chunk;
  chunk_count_t [2:0] after_lines;

  always_comb begin
    push_valid = '0;
    push_chunk = '0;
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      if (read_release[leaf]) begin
        push_valid[leaf%2] = 1'b1;
        push_chunk[leaf%2] = head_q[leaf];
      end
      if (skip_release[leaf]) begin
        push_valid[2] = 1'b1;
        push_chunk[2] = head_q[leaf];
      end
    end
    for (int unsigned port = 0; port < 3; port++) begin
      after_chunk[port] = next_q[push_chunk[port]];
      after_lines[port] = info_q[after_chunk[port]].lines;
    end
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    localparam int unsigned PORT = leaf % 2;
    logic head_arrived;
    logic read_last;
    logic keep;
    logic returned;
    logic completed;
    held_t flight_next;
    chunk_t head_after;
    chunk_count_t head_after_lines;

    assign leaf_alloc[leaf] = alloc_valid && (alloc_leaf == leaf_t'(leaf));
    assign leaf_write[leaf] = write_valid && (write_leaf == leaf_t'(leaf));
    assign keep = leaf_write[leaf] && write_keep;
    assign completed = leaf_write[leaf] && write_last;
    assign read_last = (read_line_q[leaf] + 1'b1 == head_lines_q[leaf]);
    assign read_release[leaf] = read_grant[leaf] && read_last;
    assign head_arrived = (fill_q[leaf] != head_q[leaf]) || (flight_q[leaf] == '0);
    assign skip_ready[leaf] = (skip_q[leaf] != '0) && (held_q[leaf] != '0) && head_arrived;
    assign returned = read_release[leaf] || skip_release[leaf];
    assign head_after = skip_release[leaf] ? after_chunk[2] : after_chunk[PORT];
    assign head_after_lines = skip_release[leaf] ? after_lines[2] : after_lines[PORT];

    assign held_next[leaf] = held_q[leaf] + held_t'(leaf_alloc[leaf]) - held_t'(returned);
    assign flight_next = flight_q[leaf] + held_t'(leaf_alloc[leaf]) - held_t'(completed);

    assign read_chunk[leaf] = head_q[leaf];
    assign read_line[leaf] = read_line_q[leaf];
    assign leaf_lines[leaf] = (skip_q[leaf] != '0) ? '0 : avail_q[leaf];
    assign held[leaf] = held_q[leaf];
    assign leaf_flight[leaf] = flight_q[leaf];
    assign leaf_room[leaf] = (held_q[leaf] < held_t'(OWN_CHUNKS)) || (shared_used_q < $bits(
        shared_used_q
    )'(SHARED_CHUNKS));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[leaf]        <= '0;
        fill_q[leaf]        <= '0;
        tail_q[leaf]        <= '0;
        head_lines_q[leaf]  <= '0;
        held_q[leaf]        <= '0;
        flight_q[leaf]      <= '0;
        skip_q[leaf]        <= '0;
        flight_skip_q[leaf] <= '0;
        fill_line_q[leaf]   <= '0;
        read_line_q[leaf]   <= '0;
        avail_q[leaf]       <= '0;
      end else if (abort) begin
        head_q[leaf]        <= '0;
        fill_q[leaf]        <= '0;
        tail_q[leaf]        <= '0;
        head_lines_q[leaf]  <= '0;
        held_q[leaf]        <= '0;
        flight_q[leaf]      <= '0;
        skip_q[leaf]        <= '0;
        flight_skip_q[leaf] <= '0;
        fill_line_q[leaf]   <= '0;
        read_line_q[leaf]   <= '0;
        avail_q[leaf]       <= '0;
      end else begin
        // Tail
        if (leaf_alloc[leaf]) begin
          tail_q[leaf] <= alloc_chunk;
        end

        // Head. A chunk taken when the list is empty, or while its only
        // chunk is returned, becomes the head at once.
        if (leaf_alloc[leaf] && ((held_q[leaf] == '0) ||
                                 ((held_q[leaf] == held_t'(1)) && returned))) begin
          head_q[leaf]       <= alloc_chunk;
          head_lines_q[leaf] <= alloc_request.lines;
        end else if (returned) begin
          head_q[leaf]       <= head_after;
          head_lines_q[leaf] <= head_after_lines;
          // A group that ends in this cycle has not yet written its size
          if (completed && write_formation && (fill_chunk == head_after)) begin
            head_lines_q[leaf] <= fill_line + 1'b1;
          end
        end else if (completed && write_formation && (fill_q[leaf] == head_q[leaf])) begin
          head_lines_q[leaf] <= fill_line + 1'b1;
        end
        if (returned) begin
          read_line_q[leaf] <= '0;
        end else if (read_grant[leaf]) begin
          read_line_q[leaf] <= read_line_q[leaf] + 1'b1;
        end

        // Fill. The chunk after the one being filled is linked before its
        // first line can arrive.
        if (leaf_alloc[leaf] && ((flight_q[leaf] == '0) ||
                                 ((flight_q[leaf] == held_t'(1)) && completed))) begin
          fill_q[leaf] <= alloc_chunk;
        end else if (completed) begin
          fill_q[leaf] <= fill_following;
        end
        if (completed) begin
          fill_line_q[leaf] <= '0;
        end else if (leaf_write[leaf]) begin
          fill_line_q[leaf] <= fill_line_q[leaf] + 1'b1;
        end

        held_q[leaf]   <= held_next[leaf];
        flight_q[leaf] <= flight_next;
        if (discard[leaf]) begin
          skip_q[leaf]        <= held_q[leaf] + held_t'(leaf_alloc[leaf]);
          flight_skip_q[leaf] <= flight_next;
          avail_q[leaf]       <= '0;
        end else begin
          skip_q[leaf] <= skip_q[leaf] - held_t'(skip_release[leaf]);
          flight_skip_q[leaf] <= flight_skip_q[leaf] -
              held_t'(completed && (flight_skip_q[leaf] != '0));
          avail_q[leaf] <= avail_q[leaf] + leaf_count_t'(keep) - leaf_count_t'(read_grant[leaf]);
        end
      end
    end
  end

  // TABLES
  always_ff @(posedge clk) begin
    // The tail of an empty list may name a chunk that another list holds now
    if (alloc_valid && (held_q[alloc_leaf] != '0)) begin
      next_q[tail_q[alloc_leaf]] <= alloc_chunk;
    end
    if (alloc_valid) begin
      info_q[alloc_chunk] <= alloc_request;
    end
    // A run formation group learns its size from its last line
    if (write_valid && write_formation && write_end) begin
      info_q[fill_chunk].lines <= fill_line + 1'b1;
    end
  end

  // ==========================================================================
  // COUNTS
  // ==========================================================================
  // Shared chunks in use change by the one taken and the up to three
  // returned this cycle, so the count is kept by its changes rather than
  // summed over every leaf.
  logic [$clog2(SHARED_CHUNKS+1)-1:0] shared_next;
  logic [NUM_LEAVES-1:0] shared_taken;
  logic [NUM_LEAVES-1:0] shared_returned;
  logic [1:0] shared_return_count;
  logic flight_done;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_shared
    logic returned;

    assign returned = read_release[leaf] || skip_release[leaf];
    assign shared_taken[leaf] = leaf_alloc[leaf] && !returned &&
        (held_q[leaf] >= held_t'(OWN_CHUNKS));
    assign shared_returned[leaf] = returned && !leaf_alloc[leaf] &&
        (held_q[leaf] > held_t'(OWN_CHUNKS));
  end

  always_comb begin
    shared_return_count = '0;
    for (int unsigned leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      shared_return_count = shared_return_count + 2'(shared_returned[leaf]);
    end
    shared_next = shared_used_q + $bits(shared_next)'(|shared_taken) -
        $bits(shared_next)'(shared_return_count);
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
      flight_total_q <= flight_total_q + $bits(
          flight_total_q
      )'(alloc_valid) - $bits(
          flight_total_q
      )'(flight_done);
      shared_used_q <= shared_next;
    end
  end

endmodule
