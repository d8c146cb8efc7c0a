// Free list and per-leaf chunk lists of the run buffer, with fill and drain pointers.
module rh_sort_chunk_list
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned LEAVES = NUM_LEAVES,
    parameter int unsigned TOTAL = CHUNKS,
    parameter int unsigned OWN = OWN_CHUNKS,
    parameter int unsigned LIMIT = FLIGHT_LIMIT,
    localparam int unsigned SLOT_W = $clog2(TOTAL),
    localparam int unsigned TOTAL_W = $clog2(TOTAL + 1),
    localparam int unsigned AVAIL_W = $clog2(TOTAL * CHUNK_LINES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Chunk requests
    input  logic                        alloc_valid,
    input  leaf_t                       alloc_leaf,
    input  chunk_request_t              alloc_request,
    output logic           [LEAVES-1:0] leaf_room,
    output logic                        flight_full,

    // Line writes, one a cycle
    input logic write_valid,
    input leaf_t write_leaf,
    input logic write_formation,  // run formation: the group ends with write_end
    input logic write_end,
    output logic [SLOT_W-1:0] write_chunk,
    output chunk_count_t write_line,
    output chunk_request_t write_info,
    output logic write_keep,  // the line belongs to a chunk that is not discarded

    // Drain reads
    input  logic         [LEAVES-1:0]              read_grant,
    output logic         [LEAVES-1:0][ SLOT_W-1:0] read_chunk,
    output chunk_count_t [LEAVES-1:0]              read_line,
    output logic         [LEAVES-1:0][AVAIL_W-1:0] leaf_lines,
    output logic         [LEAVES-1:0][TOTAL_W-1:0] leaf_flight,

    // Discard
    input logic [LEAVES-1:0] discard,  // drop every chunk held or in flight

    // Checker view
    output logic [TOTAL_W-1:0]              free_count,
    output logic [ LEAVES-1:0][TOTAL_W-1:0] held,
    output logic [        2:0]              release_valid,
    output logic [        2:0][ SLOT_W-1:0] release_chunk,
    output logic [ SLOT_W-1:0]              alloc_chunk
);

  localparam int unsigned SHARED = TOTAL - LEAVES * OWN;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TOTAL_W-1:0] count_t;
  typedef logic [AVAIL_W-1:0] avail_t;

  // ==========================================================================
  // FREE LIST
  // ==========================================================================
  // A ring of chunk numbers with one pop and up to three pushes a cycle: the
  // two drain lanes and the discard walk.
  slot_t [TOTAL-1:0] free_q;
  slot_t free_read_q;
  slot_t free_write_q;
  logic [TOTAL_W-1:0] free_count_q;
  logic [$clog2(LIMIT+1)-1:0] flight_total_q;
  logic [$clog2(SHARED+1)-1:0] shared_used_q;

  logic [2:0] push_valid;
  slot_t [2:0] push_chunk;
  logic [1:0] push_count;

  assign alloc_chunk = free_q[free_read_q];
  assign flight_full = (flight_total_q >= $bits(flight_total_q)'(LIMIT));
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
      for (int unsigned chunk = 0; chunk < TOTAL; chunk++) begin
        free_q[chunk] <= slot_t'(chunk);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= TOTAL_W'(TOTAL);
    end else if (abort) begin
      for (int unsigned chunk = 0; chunk < TOTAL; chunk++) begin
        free_q[chunk] <= slot_t'(chunk);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= TOTAL_W'(TOTAL);
    end else begin
      automatic slot_t slot = free_write_q;
      for (int unsigned port = 0; port < 3; port++) begin
        if (push_valid[port]) begin
          free_q[slot] <= push_chunk[port];
          slot = slot + 1'b1;
        end
      end
      free_write_q <= free_write_q + slot_t'(push_count);
      if (alloc_valid) begin
        free_read_q <= free_read_q + 1'b1;
      end
      free_count_q <= free_count_q + TOTAL_W'(push_count) - TOTAL_W'(alloc_valid);
    end
  end

  // ==========================================================================
  // LEAF LISTS
  // ==========================================================================
  // Each leaf's chunks are linked through a next table indexed by chunk, and
  // a request table keeps each chunk's size and flags. A leaf's chunks from
  // head up to fill have arrived, those from fill to tail are in flight. A
  // discard marks the chunks held at that moment to be returned unread.
  slot_t [TOTAL-1:0] next_q;
  chunk_request_t [TOTAL-1:0] info_q;

  slot_t [LEAVES-1:0] head_q;
  slot_t [LEAVES-1:0] fill_q;
  slot_t [LEAVES-1:0] tail_q;
  chunk_count_t [LEAVES-1:0] head_lines_q;
  count_t [LEAVES-1:0] held_q;
  count_t [LEAVES-1:0] flight_q;
  count_t [LEAVES-1:0] skip_q;
  count_t [LEAVES-1:0] flight_skip_q;
  chunk_count_t [LEAVES-1:0] fill_line_q;
  chunk_count_t [LEAVES-1:0] read_line_q;
  avail_t [LEAVES-1:0] avail_q;

  count_t [LEAVES-1:0] held_next;
  logic [LEAVES-1:0] read_release;
  logic [LEAVES-1:0] skip_ready;
  logic [LEAVES-1:0] skip_release;
  logic [LEAVES-1:0] leaf_alloc;
  logic [LEAVES-1:0] leaf_write;

  // WRITE SIDE
  slot_t fill_chunk;
  chunk_request_t fill_info;
  chunk_count_t fill_line;
  logic write_last;
  slot_t fill_following;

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
    for (int leaf = LEAVES - 1; leaf >= 0; leaf--) begin
      if (skip_ready[leaf]) begin
        skip_release = '0;
        skip_release[leaf] = 1'b1;
      end
    end
  end

  // RETURNED TOTAL
  // The drain lanes serve even and odd leaves, so at most one leaf of each
  // parity and one discarded head return a chunk a cycle. Each return looks
  // up the chunk after it, which becomes the leaf's head.
  slot_t [2:0] after_chunk;
  chunk_count_t [2:0] after_lines;

  always_comb begin
    push_valid = '0;
    push_chunk = '0;
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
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

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    localparam int unsigned PORT = leaf % 2;
    logic head_arrived;
    logic read_last;
    logic keep;
    logic returned;
    logic completed;
    count_t flight_next;
    slot_t head_after;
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

    assign held_next[leaf] = held_q[leaf] + count_t'(leaf_alloc[leaf]) - count_t'(returned);
    assign flight_next = flight_q[leaf] + count_t'(leaf_alloc[leaf]) - count_t'(completed);

    assign read_chunk[leaf] = head_q[leaf];
    assign read_line[leaf] = read_line_q[leaf];
    assign leaf_lines[leaf] = (skip_q[leaf] != '0) ? '0 : avail_q[leaf];
    assign held[leaf] = held_q[leaf];
    assign leaf_flight[leaf] = flight_q[leaf];
    assign leaf_room[leaf] = (held_q[leaf] < count_t'(OWN)) || (shared_used_q < $bits(
        shared_used_q
    )'(SHARED));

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
                                 ((held_q[leaf] == count_t'(1)) && returned))) begin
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
                                 ((flight_q[leaf] == count_t'(1)) && completed))) begin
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
          skip_q[leaf]        <= held_next[leaf];
          flight_skip_q[leaf] <= flight_next;
          avail_q[leaf]       <= '0;
        end else begin
          skip_q[leaf] <= skip_q[leaf] - count_t'(skip_release[leaf]);
          flight_skip_q[leaf] <= flight_skip_q[leaf] -
              count_t'(completed && (flight_skip_q[leaf] != '0));
          avail_q[leaf] <= avail_q[leaf] + avail_t'(keep) - avail_t'(read_grant[leaf]);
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
  // The shared count moves by the leaves that cross their owned chunks this
  // cycle, each by at most one, so no sum over every leaf's count is needed.
  logic [LEAVES-1:0] shared_take;
  logic [LEAVES-1:0] shared_give;
  logic [$clog2(SHARED+1)-1:0] shared_given;
  logic flight_done;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_shared
    assign shared_take[leaf] = leaf_alloc[leaf] && !(read_release[leaf] || skip_release[leaf]) &&
        (held_q[leaf] >= count_t'(OWN));
    assign shared_give[leaf] = (read_release[leaf] || skip_release[leaf]) && !leaf_alloc[leaf] &&
        (held_q[leaf] > count_t'(OWN));
  end

  always_comb begin
    shared_given = '0;
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      shared_given = shared_given + $bits(shared_given)'(shared_give[leaf]);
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
      flight_total_q <= flight_total_q + $bits(
          flight_total_q
      )'(alloc_valid) - $bits(
          flight_total_q
      )'(flight_done);
      shared_used_q <= shared_used_q + $bits(shared_used_q)'(shared_take != '0) - shared_given;
    end
  end

endmodule
