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
    output logic                                       out_run_end
);

  localparam int unsigned LEVELS = $clog2(NUM_LEAVES);
  localparam int unsigned STREAMS = 2 * NUM_LEAVES - 1;
  localparam int unsigned ROOT = STREAMS - 1;

  // Streams 0 to NUM_LEAVES-1 are the leaves, and every node adds one stream.
  // The nodes of one level take consecutive pairs of the level below.
  logic      [STREAMS-1:0]                 stream_valid;
  logic      [STREAMS-1:0]                 stream_ready;
  sort_rec_t [STREAMS-1:0][SORT_LANES-1:0] stream_records;
  logic      [STREAMS-1:0][SORT_LANES-1:0] stream_lane_valid;
  logic      [STREAMS-1:0]                 stream_run_end;

  assign stream_valid[NUM_LEAVES-1:0]      = leaf_valid;
  assign stream_records[NUM_LEAVES-1:0]    = leaf_records;
  assign stream_lane_valid[NUM_LEAVES-1:0] = leaf_lane_valid;
  assign stream_run_end[NUM_LEAVES-1:0]    = leaf_run_end;
  assign leaf_ready                        = stream_ready[NUM_LEAVES-1:0];

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = NUM_LEAVES >> (level + 1);
    localparam int unsigned CHILD_BASE = 2 * NUM_LEAVES - 2 * (NUM_LEAVES >> level);
    localparam int unsigned NODE_BASE = CHILD_BASE + 2 * NODES;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      localparam int unsigned LEFT = CHILD_BASE + 2 * node;
      localparam int unsigned RIGHT = LEFT + 1;
      localparam int unsigned OUT = NODE_BASE + node;

      rh_sort_merge_node u_node (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .left_valid      (stream_valid[LEFT]),
          .left_ready      (stream_ready[LEFT]),
          .left_records    (stream_records[LEFT]),
          .left_lane_valid (stream_lane_valid[LEFT]),
          .left_run_end    (stream_run_end[LEFT]),
          .right_valid     (stream_valid[RIGHT]),
          .right_ready     (stream_ready[RIGHT]),
          .right_records   (stream_records[RIGHT]),
          .right_lane_valid(stream_lane_valid[RIGHT]),
          .right_run_end   (stream_run_end[RIGHT]),
          .out_valid       (stream_valid[OUT]),
          .out_ready       (stream_ready[OUT]),
          .out_records     (stream_records[OUT]),
          .out_lane_valid  (stream_lane_valid[OUT]),
          .out_run_end     (stream_run_end[OUT])
      );
    end
  end

  // OUTPUT QUEUE
  // Two beats, so that out_ready reaches no further than the queue
  typedef struct packed {
    sort_rec_t [SORT_LANES-1:0] records;
    logic [SORT_LANES-1:0]      lane_valid;
    logic                       run_end;
  } out_beat_t;

  localparam int unsigned OUT_DEPTH = 2;

  out_beat_t [OUT_DEPTH-1:0] out_beat_q;
  logic                      out_write_q;
  logic                      out_read_q;
  logic      [          1:0] out_level_q;
  logic                      out_push;
  logic                      out_pop;

  assign stream_ready[ROOT] = (out_level_q != 2'(OUT_DEPTH));
  assign out_push = stream_valid[ROOT] && stream_ready[ROOT];
  assign out_valid = (out_level_q != '0);
  assign out_pop = out_valid && out_ready;
  assign out_records = out_beat_q[out_read_q].records;
  assign out_lane_valid = out_beat_q[out_read_q].lane_valid;
  assign out_run_end = out_beat_q[out_read_q].run_end;

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_beat_q[out_write_q] <= '{
          records: stream_records[ROOT],
          lane_valid: stream_lane_valid[ROOT],
          run_end: stream_run_end[ROOT]
      };
    end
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

endmodule
