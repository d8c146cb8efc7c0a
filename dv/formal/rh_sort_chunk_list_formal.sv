// Formal harness of the run buffer's chunk lists at a small size, with a shadow owner per chunk.
module rh_sort_chunk_list_formal
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    localparam int unsigned LEAVES_F = 2
) (
    input logic clk,
    input logic reset_request,
    input logic abort,

    input logic                 alloc_valid,
    input leaf_t                alloc_leaf,
    input logic  [         1:0] alloc_lines,
    input logic  [         2:0] alloc_flags,
    input logic                 write_valid,
    input leaf_t                write_leaf,
    input logic  [LEAVES_F-1:0] read_grant,
    input logic  [LEAVES_F-1:0] discard
);

  localparam int unsigned TOTAL_F = 4;
  localparam int unsigned OWN_F = 1;
  localparam int unsigned LIMIT_F = 3;
  localparam int unsigned SLOT_W = $clog2(TOTAL_F);
  localparam int unsigned TOTAL_W = $clog2(TOTAL_F + 1);
  localparam int unsigned AVAIL_W = $clog2(TOTAL_F * CHUNK_LINES) + 1;
  localparam int unsigned OWNER_W = $clog2(LEAVES_F + 1);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  chunk_request_t                             alloc_request;
  logic           [LEAVES_F-1:0]              leaf_room;
  logic                                       flight_full;
  logic           [  SLOT_W-1:0]              write_chunk;
  chunk_count_t                               write_line;
  chunk_request_t                             write_info;
  logic                                       write_keep;
  logic           [LEAVES_F-1:0][ SLOT_W-1:0] read_chunk;
  chunk_count_t   [LEAVES_F-1:0]              read_line;
  logic           [LEAVES_F-1:0][AVAIL_W-1:0] leaf_lines;
  logic           [LEAVES_F-1:0][TOTAL_W-1:0] leaf_flight;
  logic           [ TOTAL_W-1:0]              free_count;
  logic           [LEAVES_F-1:0][TOTAL_W-1:0] held;
  logic           [         2:0]              release_valid;
  logic           [         2:0][ SLOT_W-1:0] release_chunk;
  logic           [  SLOT_W-1:0]              alloc_chunk;

  assign alloc_request.lines     = chunk_count_t'(alloc_lines);
  assign alloc_request.flag      = alloc_flags[0];
  assign alloc_request.run_first = alloc_flags[1];
  assign alloc_request.key_first = alloc_flags[2];

  rh_sort_chunk_list #(
      .LEAVES(LEAVES_F),
      .TOTAL (TOTAL_F),
      .OWN   (OWN_F),
      .LIMIT (LIMIT_F)
  ) u_chunks (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .alloc_valid    (alloc_valid),
      .alloc_leaf     (alloc_leaf),
      .alloc_request  (alloc_request),
      .leaf_room      (leaf_room),
      .flight_full    (flight_full),
      .write_valid    (write_valid),
      .write_leaf     (write_leaf),
      .write_formation(1'b0),
      .write_end      (1'b0),
      .write_chunk    (write_chunk),
      .write_line     (write_line),
      .write_info     (write_info),
      .write_keep     (write_keep),
      .read_grant     (read_grant),
      .read_chunk     (read_chunk),
      .read_line      (read_line),
      .leaf_lines     (leaf_lines),
      .leaf_flight    (leaf_flight),
      .discard        (discard),
      .free_count     (free_count),
      .held           (held),
      .release_valid  (release_valid),
      .release_chunk  (release_chunk),
      .alloc_chunk    (alloc_chunk)
  );

  // ENVIRONMENT
  // As in the run buffer: a chunk is taken only by a leaf with room while fewer than the limit
  // are in flight, lines arrive only for chunks in flight, and each drain lane (even and odd
  // leaves) reads one available line a cycle. Run formation is not driven here.
  assume property (@(posedge clk) !alloc_valid
      || (alloc_leaf < leaf_t'(LEAVES_F) && leaf_room[alloc_leaf] && !flight_full
          && alloc_lines == 2'd1));

  assume property (@(posedge clk) !write_valid
      || (write_leaf < leaf_t'(LEAVES_F) && leaf_flight[write_leaf] != '0));

  for (genvar leaf = 0; leaf < LEAVES_F; leaf++) begin : g_grant
    assume property (@(posedge clk) !read_grant[leaf]
        || (leaf_lines[leaf] != '0 && !discard[leaf]));
  end

  // SHADOW OWNERS
  // 0 for the free list, else the leaf plus one
  logic [TOTAL_F-1:0][OWNER_W-1:0] owner_q;
  logic [TOTAL_F-1:0][OWNER_W-1:0] owner_next;
  logic [LEAVES_F-1:0][TOTAL_W-1:0] owned;
  logic [TOTAL_W:0] held_total;
  logic [TOTAL_W:0] owed;
  logic [TOTAL_W:0] lent;

  always_comb begin
    owner_next = owner_q;
    for (int port = 0; port < 3; port++) begin
      if (release_valid[port]) begin
        owner_next[release_chunk[port]] = '0;
      end
    end
    if (alloc_valid) begin
      owner_next[alloc_chunk] = OWNER_W'(alloc_leaf) + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (abort) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner_next;
    end
  end

  always_comb begin
    owned      = '0;
    held_total = '0;
    owed       = '0;
    lent       = '0;
    for (int leaf = 0; leaf < LEAVES_F; leaf++) begin
      for (int chunk = 0; chunk < TOTAL_F; chunk++) begin
        owned[leaf] = owned[leaf] + TOTAL_W'(owner_q[chunk] == OWNER_W'(leaf + 1));
      end
      held_total = held_total + (TOTAL_W + 1)'(held[leaf]);
      if (held[leaf] > TOTAL_W'(OWN_F)) begin
        lent = lent + (TOTAL_W + 1)'(held[leaf] - TOTAL_W'(OWN_F));
      end
      if (held[leaf] < TOTAL_W'(OWN_F)) begin
        owed = owed + (TOTAL_W + 1)'(TOTAL_W'(OWN_F) - held[leaf]);
      end
    end
  end

  // PROPERTIES
  // A chunk is taken only from a non-empty free list and only when no list holds it
  a_alloc_from_free :
  assert property (@(posedge clk) !rst_n || abort || !alloc_valid
      || (free_count != '0 && owner_q[alloc_chunk] == '0));

  // A chunk returns to the free list only from a list that holds it, once
  for (genvar port = 0; port < 3; port++) begin : g_release
    a_release_held :
    assert property (@(posedge clk) !rst_n || abort || !release_valid[port]
        || owner_q[release_chunk[port]] != '0);
  end

  a_release_distinct :
  assert property (@(posedge clk) !rst_n || abort
      || !(release_valid[0] && release_valid[1] && release_chunk[0] == release_chunk[1])
      && !(release_valid[0] && release_valid[2] && release_chunk[0] == release_chunk[2])
      && !(release_valid[1] && release_valid[2] && release_chunk[1] == release_chunk[2]));

  // None lost: every chunk is free or counted by the one leaf that holds it
  a_chunks_counted :
  assert property (@(posedge clk) !rst_n
      || (TOTAL_W + 1)'(free_count) + held_total == (TOTAL_W + 1)'(TOTAL_F));

  for (genvar leaf = 0; leaf < LEAVES_F; leaf++) begin : g_leaf
    a_held_owned :
    assert property (@(posedge clk) !rst_n || held[leaf] == owned[leaf]);
  end

  // The chunks each leaf owns and has not taken are always free
  a_own_chunks_free :
  assert property (@(posedge clk) !rst_n || (TOTAL_W + 1)'(free_count) >= owed);

  // The shared count kept by the unit is the chunks held past each leaf's own
  a_shared_counted :
  assert property (@(posedge clk) !rst_n || (TOTAL_W + 1)'(u_chunks.shared_used_q) == lent);

endmodule
