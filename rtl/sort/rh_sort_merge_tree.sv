// Sixteen-way merge tree of fifteen merge nodes in four levels.
module rh_sort_merge_tree
  import rh_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       flush,
    input  logic      [NUM_LEAVES-1:0]                 leaf_valid,
    output logic      [NUM_LEAVES-1:0]                 leaf_ready,
    input  sort_rec_t [NUM_LEAVES-1:0][SORT_LANES-1:0] leaf_records,
    input  logic      [NUM_LEAVES-1:0][SORT_LANES-1:0] leaf_lane_valid,
    input  logic      [NUM_LEAVES-1:0]                 leaf_run_end,
    output logic                                       out_valid,
    input  logic                                       out_ready,
    output sort_rec_t [SORT_LANES-1:0]                 out_records,
    output logic      [SORT_LANES-1:0]                 out_lane_valid,
    output logic                                       out_run_end,

    // Errors, held until flush
    output logic order_error,   // a leaf took a record below the one before it in its run
    output logic order_poison,  // a leaf took a poisoned record
    output logic parity_error,  // a node or the output queue found a parity error

    // RAS
    input  ras_inject_t                  inject,
    output logic                         inject_taken,
    output ras_event_t  [NUM_LEAVES-2:0] ras_events     // one per node
);

  localparam int unsigned LEVELS = $clog2(NUM_LEAVES);
  localparam int unsigned STREAMS = 2 * NUM_LEAVES - 1;
  localparam int unsigned ROOT = STREAMS - 1;
  localparam int unsigned NODE_COUNT = NUM_LEAVES - 1;
  localparam int unsigned ROOT_NODE = NODE_COUNT - 1;

  // ==========================================================================
  // LEAF ORDER
  // ==========================================================================
  // An unordered run makes the banks of one node side drift apart, until a
  // full bank holds back the side's input while another has too few entries
  // to pop, and no selector fires again. The check lets the job end without
  // waiting for the tree, which the flush then empties.
  rh_sort_order_check u_order_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .leaf_valid     (leaf_valid),
      .leaf_ready     (leaf_ready),
      .leaf_records   (leaf_records),
      .leaf_lane_valid(leaf_lane_valid),
      .leaf_run_end   (leaf_run_end),
      .order_error    (order_error),
      .poison_seen    (order_poison)
  );

  // Streams 0 to NUM_LEAVES-1 are the leaves, and every node adds one stream.
  // The nodes of one level take consecutive pairs of the level below.
  logic        [   STREAMS-1:0]                 stream_valid;
  logic        [   STREAMS-1:0]                 stream_ready;
  sort_rec_t   [   STREAMS-1:0][SORT_LANES-1:0] stream_records;
  logic        [   STREAMS-1:0][SORT_LANES-1:0] stream_lane_valid;
  logic        [   STREAMS-1:0]                 stream_run_end;
  logic        [   STREAMS-1:0][SORT_LANES-1:0] stream_parity;
  logic        [NODE_COUNT-1:0]                 node_written;
  logic        [NODE_COUNT-1:0]                 node_found;
  ras_inject_t [NODE_COUNT-1:0]                 node_inject;

  assign stream_valid[NUM_LEAVES-1:0]      = leaf_valid;
  assign stream_records[NUM_LEAVES-1:0]    = leaf_records;
  assign stream_lane_valid[NUM_LEAVES-1:0] = leaf_lane_valid;
  assign stream_run_end[NUM_LEAVES-1:0]    = leaf_run_end;
  assign leaf_ready                        = stream_ready[NUM_LEAVES-1:0];

  // Parity is taken once at the leaves and travels with the records
  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf_parity
    for (genvar lane = 0; lane < SORT_LANES; lane++) begin : g_lane
      assign stream_parity[leaf][lane] = ^leaf_records[leaf][lane];
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = NUM_LEAVES >> (level + 1);
    localparam int unsigned CHILD_BASE = 2 * NUM_LEAVES - 2 * (NUM_LEAVES >> level);
    localparam int unsigned NODE_BASE = CHILD_BASE + 2 * NODES;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      localparam int unsigned LEFT = CHILD_BASE + 2 * node;
      localparam int unsigned RIGHT = LEFT + 1;
      localparam int unsigned OUT = NODE_BASE + node;
      localparam int unsigned NUMBER = OUT - NUM_LEAVES;

      rh_sort_merge_node u_node (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .left_valid      (stream_valid[LEFT]),
          .left_ready      (stream_ready[LEFT]),
          .left_records    (stream_records[LEFT]),
          .left_lane_valid (stream_lane_valid[LEFT]),
          .left_run_end    (stream_run_end[LEFT]),
          .left_parity     (stream_parity[LEFT]),
          .right_valid     (stream_valid[RIGHT]),
          .right_ready     (stream_ready[RIGHT]),
          .right_records   (stream_records[RIGHT]),
          .right_lane_valid(stream_lane_valid[RIGHT]),
          .right_run_end   (stream_run_end[RIGHT]),
          .right_parity    (stream_parity[RIGHT]),
          .out_valid       (stream_valid[OUT]),
          .out_ready       (stream_ready[OUT]),
          .out_records     (stream_records[OUT]),
          .out_lane_valid  (stream_lane_valid[OUT]),
          .out_run_end     (stream_run_end[OUT]),
          .out_parity      (stream_parity[OUT]),
          .inject          (node_inject[NUMBER]),
          .written         (node_written[NUMBER]),
          .parity_found    (node_found[NUMBER])
      );
    end
  end

  // OUTPUT QUEUE
  // Two beats, so that out_ready reaches no further than the queue
  typedef struct packed {
    sort_rec_t [SORT_LANES-1:0] records;
    logic [SORT_LANES-1:0]      parity;
    logic [SORT_LANES-1:0]      lane_valid;
    logic                       run_end;
  } out_beat_t;

  localparam int unsigned OUT_DEPTH = 2;

  out_beat_t [ OUT_DEPTH-1:0] out_beat_q;
  logic                       out_write_q;
  logic                       out_read_q;
  logic      [           1:0] out_level_q;
  logic                       out_push;
  logic                       out_pop;
  logic                       out_inject;
  logic                       out_found;
  sort_rec_t [SORT_LANES-1:0] out_write_records;

  assign stream_ready[ROOT] = (out_level_q != 2'(OUT_DEPTH));
  assign out_push = stream_valid[ROOT] && stream_ready[ROOT];
  assign out_valid = (out_level_q != '0);
  assign out_pop = out_valid && out_ready;
  assign out_records = out_beat_q[out_read_q].records;
  assign out_lane_valid = out_beat_q[out_read_q].lane_valid;
  assign out_run_end = out_beat_q[out_read_q].run_end;

  always_comb begin
    out_write_records = stream_records[ROOT];
    if (out_inject) begin
      out_write_records[0].key.rowid[0] = !out_write_records[0].key.rowid[0];
      out_write_records[0].key.rowid[1] = out_write_records[0].key.rowid[1] ^ inject.double_bit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_beat_q[out_write_q] <= '{
          records: out_write_records,
          parity: stream_parity[ROOT],
          lane_valid: stream_lane_valid[ROOT],
          run_end: stream_run_end[ROOT]
      };
    end
  end

  // Checked as it leaves, lanes without a record included
  always_comb begin
    out_found = 1'b0;
    for (int lane = 0; lane < SORT_LANES; lane++) begin
      out_found = out_found
          || ((^out_beat_q[out_read_q].records[lane]) != out_beat_q[out_read_q].parity[lane]);
    end
    out_found = out_found && out_pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_q <= 1'b0;
      out_read_q  <= 1'b0;
      out_level_q <= '0;
    end else if (flush) begin
      out_write_q <= 1'b0;
      out_read_q  <= 1'b0;
      out_level_q <= '0;
    end else begin
      if (out_push) begin
        out_write_q <= !out_write_q;
      end
      if (out_pop) begin
        out_read_q <= !out_read_q;
      end
      out_level_q <= out_level_q + 2'(out_push) - 2'(out_pop);
    end
  end

  // ==========================================================================
  // PARITY ERRORS AND INJECTION
  // ==========================================================================
  // The lowest node written takes an armed flip, and the output queue, which
  // counts as the root, takes it only in a cycle with no node written.
  logic inject_armed;

  assign inject_armed = inject.single_bit || inject.double_bit;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int node = 0; node < NODE_COUNT; node++) begin
      node_inject[node] = (inject_armed && node_written[node] && !taken) ? inject : '0;
      taken = taken || node_written[node];
    end
    out_inject   = inject_armed && out_push && !taken;
    inject_taken = inject_armed && (taken || out_push);
  end

  always_comb begin
    for (int node = 0; node < NODE_COUNT; node++) begin
      ras_events[node] = '0;
      ras_events[node].valid = node_found[node] || ((node == ROOT_NODE) && out_found);
      ras_events[node].kind = RAS_PARITY;
      ras_events[node].unit = UNIT_SORT;
      ras_events[node].memory = MEM_MERGE_TREE;
      ras_events[node].address = 24'(node);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error <= 1'b0;
    end else if (flush) begin
      parity_error <= 1'b0;
    end else begin
      parity_error <= parity_error || (|node_found) || out_found;
    end
  end

endmodule
