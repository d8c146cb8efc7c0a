// Folded bitonic network that sorts groups of sixteen records arriving four to a beat.
module rh_sort_bitonic
  import rh_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  sort_rec_t [SORT_LANES-1:0] in_records,
    input  logic      [SORT_LANES-1:0] in_lane_valid,
    input  logic                       in_group_end,
    output logic                       out_valid,
    input  logic                       out_ready,
    output sort_rec_t [SORT_LANES-1:0] out_records,
    output logic      [SORT_LANES-1:0] out_lane_valid,
    output logic                       out_group_end,

    // Parity errors of entries popped last cycle
    output logic group_error,
    output logic out_error,
    output logic hold_error,  // first beat of a pair, in any layer
    output logic upper_error  // queued upper beat
);

  localparam int unsigned LANES = SORT_LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEATS = SORT_GROUP / SORT_LANES;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned INDEX_W = LANE_W + BEAT_W;
  localparam int unsigned COUNT_W = $clog2(SORT_GROUP + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned KEY_W = $bits(sort_key_t);
  localparam int unsigned LAYERS = 10;
  localparam int unsigned GROUP_DEPTH = 8;
  localparam int unsigned GROUP_POINTER_W = $clog2(GROUP_DEPTH);
  localparam int unsigned GROUP_LEVEL_W = $clog2(GROUP_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;

  // Compare-exchange layers of the sixteen-input network: partner distance and
  // block size in element index, where an element index is beat * LANES + lane
  localparam int unsigned LAYER_PARTNER[LAYERS] = '{1, 2, 1, 4, 2, 1, 8, 4, 2, 1};
  localparam int unsigned LAYER_BLOCK[LAYERS] = '{2, 4, 4, 8, 8, 8, 16, 16, 16, 16};

  // The parity of a slot travels with it through every layer, so the holds
  // and the upper-beat queues store it without a tree of their own.
  typedef struct packed {
    logic      parity;
    logic      pad;     // fills a short group and sorts after every record
    sort_rec_t record;
  } slot_t;

  typedef struct packed {
    logic              valid;
    logic [BEAT_W-1:0] beat;
    slot_t [LANES-1:0] slots;
  } stream_t;

  typedef struct packed {
    sort_rec_t [LANES-1:0] records;
    logic [LANES-1:0]      lane_valid;
    logic                  group_end;
  } out_beat_t;

  function automatic logic [KEY_W:0] slot_key(input logic pad, input sort_key_t key);
    slot_key = {pad, key};
  endfunction

  logic                       advance;
  stream_t                    layer_stream   [LAYERS+1];
  logic    [      LAYERS-1:0] layer_hold_found;
  logic    [      LAYERS-1:0] layer_upper_found;

  // ==========================================================================
  // INPUT AND GROUP FILL
  // ==========================================================================
  // Every group crosses the layers as four beats. A group closed early is
  // completed with pad beats, one a cycle, while the input waits.
  logic    [      BEAT_W-1:0] in_beat_q;
  logic    [     COUNT_W-1:0] in_count_q;
  logic                       fill_q;
  logic    [      BEAT_W-1:0] fill_beat_q;
  logic    [LANE_COUNT_W-1:0] in_lane_count;
  logic    [     COUNT_W-1:0] in_count_sum;
  logic                       in_accept;
  logic                       in_group_close;
  logic                       group_room;

  assign in_ready = advance && !fill_q && group_room;
  assign in_accept = in_valid && in_ready;
  assign in_group_close = in_group_end || (in_beat_q == BEAT_W'(BEATS - 1));
  assign in_count_sum = in_count_q + COUNT_W'(in_lane_count);

  always_comb begin
    in_lane_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      in_lane_count = in_lane_count + LANE_COUNT_W'(in_lane_valid[lane]);
    end
  end

  always_comb begin
    layer_stream[0].valid = in_accept || (fill_q && advance);
    layer_stream[0].beat  = fill_q ? fill_beat_q : in_beat_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!fill_q && in_lane_valid[lane]) begin
        layer_stream[0].slots[lane] = '{
            parity: ^in_records[lane],
            pad: 1'b0,
            record: in_records[lane]
        };
      end else begin
        layer_stream[0].slots[lane] = '{parity: 1'b1, pad: 1'b1, record: '0};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q   <= '0;
      in_count_q  <= '0;
      fill_q      <= 1'b0;
      fill_beat_q <= '0;
    end else if (flush) begin
      in_beat_q   <= '0;
      in_count_q  <= '0;
      fill_q      <= 1'b0;
      fill_beat_q <= '0;
    end else begin
      if (in_accept) begin
        if (in_group_close) begin
          in_beat_q  <= '0;
          in_count_q <= '0;
          if (in_beat_q != BEAT_W'(BEATS - 1)) begin
            fill_q      <= 1'b1;
            fill_beat_q <= in_beat_q + 1'b1;
          end
        end else begin
          in_beat_q  <= in_beat_q + 1'b1;
          in_count_q <= in_count_sum;
        end
      end
      if (fill_q && advance) begin
        fill_beat_q <= fill_beat_q + 1'b1;
        if (fill_beat_q == BEAT_W'(BEATS - 1)) begin
          fill_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // GROUP SIZES
  // ==========================================================================
  // Record count of every group that has entered and not yet left
  logic [    GROUP_DEPTH-1:0][COUNT_W-1:0] group_size_q;
  logic [    GROUP_DEPTH-1:0]              group_parity_q;
  logic [GROUP_POINTER_W-1:0]              group_write_q;
  logic [GROUP_POINTER_W-1:0]              group_read_q;
  logic [  GROUP_LEVEL_W-1:0]              group_level_q;
  logic                                    group_push;
  logic                                    group_pop;
  logic [          COUNT_W:0]              group_entry;  // parity, size
  logic [        COUNT_W-1:0]              group_size;

  assign group_room  = (group_level_q != GROUP_LEVEL_W'(GROUP_DEPTH));
  assign group_push  = in_accept && in_group_close;
  assign group_entry = {group_parity_q[group_read_q], group_size_q[group_read_q]};
  assign group_size  = group_entry[COUNT_W-1:0];

  always_ff @(posedge clk) begin
    if (group_push) begin
      group_size_q[group_write_q]   <= in_count_sum;
      group_parity_q[group_write_q] <= ^in_count_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_write_q <= '0;
      group_read_q  <= '0;
      group_level_q <= '0;
    end else if (flush) begin
      group_write_q <= '0;
      group_read_q  <= '0;
      group_level_q <= '0;
    end else begin
      if (group_push) begin
        group_write_q <= group_write_q + 1'b1;
      end
      if (group_pop) begin
        group_read_q <= group_read_q + 1'b1;
      end
      group_level_q <= group_level_q + GROUP_LEVEL_W'(group_push) - GROUP_LEVEL_W'(group_pop);
    end
  end

  // ==========================================================================
  // COMPARE-EXCHANGE LAYERS
  // ==========================================================================
  // Layers whose partners share a beat hold one beat and exchange lanes. Layers
  // whose partners are one or two beats apart keep the first beat of every pair,
  // exchange when the second arrives, and queue the upper beat behind the lower.
  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer
    localparam int unsigned PARTNER = LAYER_PARTNER[layer];
    localparam int unsigned BLOCK = LAYER_BLOCK[layer];
    localparam int unsigned ORDER_BIT = $clog2(BLOCK);

    stream_t layer_in;
    stream_t layer_out;

    assign layer_in = layer_stream[layer];
    assign layer_stream[layer+1] = layer_out;

    if (PARTNER < LANES) begin : g_lanes
      localparam int unsigned PAIRS = LANES / 2;

      logic               valid_q;
      logic  [BEAT_W-1:0] beat_q;
      slot_t [ LANES-1:0] slots_q;
      logic  [ PAIRS-1:0] less;
      logic  [ PAIRS-1:0] equal;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (flush) begin
          valid_q <= 1'b0;
        end else if (advance) begin
          valid_q <= layer_in.valid;
        end
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          beat_q  <= layer_in.beat;
          slots_q <= layer_in.slots;
        end
      end

      for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
        localparam int unsigned LOWER = (pair / PARTNER) * 2 * PARTNER + (pair % PARTNER);
        localparam int unsigned UPPER = LOWER + PARTNER;

        logic [INDEX_W-1:0] index;
        logic               descending;
        logic               swap;

        rh_sort_compare #(
            .WIDTH(KEY_W + 1)
        ) u_compare (
            .clk   (clk),
            .enable(advance),
            .left  (slot_key(layer_in.slots[LOWER].pad, layer_in.slots[LOWER].record.key)),
            .right (slot_key(layer_in.slots[UPPER].pad, layer_in.slots[UPPER].record.key)),
            .less  (less[pair]),
            .equal (equal[pair])
        );

        assign index = {beat_q, LANE_W'(LOWER)};
        assign descending = (BLOCK < SORT_GROUP) && index[ORDER_BIT];
        assign swap = descending ? less[pair] : !(less[pair] || equal[pair]);
        assign layer_out.slots[LOWER] = swap ? slots_q[UPPER] : slots_q[LOWER];
        assign layer_out.slots[UPPER] = swap ? slots_q[LOWER] : slots_q[UPPER];
      end

      assign layer_out.valid = valid_q;
      assign layer_out.beat  = beat_q;
      assign layer_hold_found[layer] = 1'b0;
      assign layer_upper_found[layer] = 1'b0;

    end else begin : g_beats
      localparam int unsigned DISTANCE = PARTNER / LANES;
      localparam int unsigned DISTANCE_BIT = $clog2(DISTANCE);
      localparam int unsigned QUEUE_DEPTH = DISTANCE - 1;

      slot_t       [DISTANCE-1:0][LANES-1:0] hold_q;  // first beats of open pairs
      logic                                  pair_valid_q;
      logic        [  BEAT_W-1:0]            pair_beat_q;
      slot_t       [   LANES-1:0]            first_slots;
      slot_t       [   LANES-1:0]            second_q;  // second beat, then the last upper beat
      logic                                  second_upper_q;  // second_q holds an upper beat
      logic                                  in_first;
      logic                                  in_second;
      logic                                  pair_last;
      logic                                  queue_valid;
      logic        [  BEAT_W-1:0]            queue_beat;
      slot_t       [   LANES-1:0]            queue_slots;
      int unsigned                           hold_index;
      int unsigned                           pair_hold_index;
      slot_t       [   LANES-1:0]            low_slots;
      slot_t       [   LANES-1:0]            high_slots;
      logic        [   LANES-1:0]            less;
      logic        [   LANES-1:0]            equal;

      assign in_first = layer_in.valid && !layer_in.beat[DISTANCE_BIT];
      assign in_second = layer_in.valid && layer_in.beat[DISTANCE_BIT];
      assign hold_index = (DISTANCE > 1) ? int'(layer_in.beat[0]) : 0;
      assign pair_hold_index = (DISTANCE > 1) ? int'(pair_beat_q[0]) : 0;

      // The first beat of a pair is read from its hold register in the cycle
      // after the pair completes. The next first beat for that register comes
      // at least a cycle later, so the hold is not copied.
      assign first_slots = hold_q[pair_hold_index];

      always_ff @(posedge clk) begin
        if (advance && in_first) begin
          hold_q[hold_index] <= layer_in.slots;
        end
      end

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        logic [INDEX_W-1:0] index;
        logic               descending;
        logic               swap;

        rh_sort_compare #(
            .WIDTH(KEY_W + 1)
        ) u_compare (
            .clk   (clk),
            .enable(advance),
            .left  (slot_key(hold_q[hold_index][lane].pad, hold_q[hold_index][lane].record.key)),
            .right (slot_key(layer_in.slots[lane].pad, layer_in.slots[lane].record.key)),
            .less  (less[lane]),
            .equal (equal[lane])
        );

        assign index = {pair_beat_q, LANE_W'(lane)};
        assign descending = (BLOCK < SORT_GROUP) && index[ORDER_BIT];
        assign swap = descending ? less[lane] : !(less[lane] || equal[lane]);
        assign low_slots[lane] = swap ? second_q[lane] : first_slots[lane];
        assign high_slots[lane] = swap ? first_slots[lane] : second_q[lane];
      end

      // UPPER BEATS
      // The lower beat of a pair leaves at once and the upper one waits. The
      // upper beat of a block's last pair stays in second_q, which no second
      // beat overwrites before the next block's first beats have passed, and
      // earlier upper beats queue. Pairs complete on at most half of the
      // beats, so the queue is empty again before it is needed.
      assign pair_last = (pair_beat_q & BEAT_W'(DISTANCE - 1)) == BEAT_W'(DISTANCE - 1);

      always_ff @(posedge clk) begin
        if (advance && in_second) begin
          pair_beat_q <= layer_in.beat - BEAT_W'(DISTANCE);
          second_q    <= layer_in.slots;
        end else if (advance && pair_valid_q && pair_last) begin
          second_q <= high_slots;
        end
      end

      if (QUEUE_DEPTH > 0) begin : g_queue
        localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);

        slot_t [QUEUE_DEPTH-1:0][ LANES-1:0] queue_slots_q;
        logic  [QUEUE_DEPTH-1:0][BEAT_W-1:0] queue_beat_q;
        logic  [QUEUE_DEPTH-1:0]             queue_beat_parity_q;
        logic  [    QUEUE_W-1:0]             queue_level_q;
        logic  [   BEAT_W-1:0]               queue_push_beat;
        logic                                queue_head_bad;
        logic                                queue_push;
        logic                                queue_pop;

        assign queue_push  = pair_valid_q && !pair_last;
        assign queue_pop   = !pair_valid_q && queue_valid;
        assign queue_valid = (queue_level_q != '0);
        assign queue_beat  = queue_beat_q[0];
        assign queue_slots = queue_slots_q[0];
        assign queue_push_beat = pair_beat_q + BEAT_W'(DISTANCE);

        always_comb begin
          queue_head_bad = ^{queue_beat_parity_q[0], queue_beat};
          for (int lane = 0; lane < LANES; lane++) begin
            queue_head_bad = queue_head_bad || (^queue_slots[lane]);
          end
        end

        assign layer_upper_found[layer] = advance && queue_pop && queue_head_bad;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            queue_level_q <= '0;
          end else if (flush) begin
            queue_level_q <= '0;
          end else if (advance) begin
            queue_level_q <= queue_level_q + QUEUE_W'(queue_push) - QUEUE_W'(queue_pop);
          end
        end

        always_ff @(posedge clk) begin
          if (advance) begin
            if (queue_push) begin
              queue_slots_q[queue_level_q]       <= high_slots;
              queue_beat_q[queue_level_q]        <= queue_push_beat;
              queue_beat_parity_q[queue_level_q] <= ^queue_push_beat;
            end else if (queue_pop) begin
              for (int entry = 0; entry + 1 < QUEUE_DEPTH; entry++) begin
                queue_slots_q[entry]       <= queue_slots_q[entry+1];
                queue_beat_q[entry]        <= queue_beat_q[entry+1];
                queue_beat_parity_q[entry] <= queue_beat_parity_q[entry+1];
              end
            end
          end
        end

      end else begin : g_no_queue
        assign queue_valid = 1'b0;
        assign queue_beat  = '0;
        assign queue_slots = '0;
        assign layer_upper_found[layer] = 1'b0;
      end

      // The first beat of a pair is checked as the pair leaves
      logic first_bad;

      always_comb begin
        first_bad = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          first_bad = first_bad || (^first_slots[lane]);
        end
      end

      assign layer_hold_found[layer] = advance && pair_valid_q && first_bad;

      always_comb begin
        layer_out.valid = pair_valid_q || queue_valid || second_upper_q;
        if (pair_valid_q) begin
          layer_out.beat  = pair_beat_q;
          layer_out.slots = low_slots;
        end else if (queue_valid) begin
          layer_out.beat  = queue_beat;
          layer_out.slots = queue_slots;
        end else begin
          layer_out.beat  = pair_beat_q + BEAT_W'(DISTANCE);
          layer_out.slots = second_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pair_valid_q   <= 1'b0;
          second_upper_q <= 1'b0;
        end else if (flush) begin
          pair_valid_q   <= 1'b0;
          second_upper_q <= 1'b0;
        end else if (advance) begin
          pair_valid_q <= in_second;
          if (pair_valid_q && pair_last) begin
            second_upper_q <= 1'b1;
          end else if (!pair_valid_q && !queue_valid) begin
            second_upper_q <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  stream_t                 sorted;
  logic      [COUNT_W-1:0] beat_first;
  logic      [   BEAT_W:0] group_beats;
  logic                    sorted_keep;
  logic                    sorted_last;
  out_beat_t               sorted_beat;
  logic                    out_push;

  assign sorted = layer_stream[LAYERS];
  assign beat_first = COUNT_W'(sorted.beat) << LANE_W;
  assign group_beats = (group_size == '0) ? (BEAT_W + 1)'(1)
                                          : (BEAT_W + 1)'((group_size + COUNT_W'(LANES - 1)) >> LANE_W);
  assign sorted_keep = ((BEAT_W + 1)'(sorted.beat) < group_beats);
  assign sorted_last = ((BEAT_W + 1)'(sorted.beat) + 1'b1 == group_beats);
  assign group_pop = advance && sorted.valid && (sorted.beat == BEAT_W'(BEATS - 1));
  assign out_push = advance && sorted.valid && sorted_keep;

  always_comb begin
    sorted_beat.group_end = sorted_last;
    for (int lane = 0; lane < LANES; lane++) begin
      sorted_beat.records[lane] = sorted.slots[lane].record;
      sorted_beat.lane_valid[lane] = (beat_first + COUNT_W'(lane)) < group_size;
      sorted_beat.records[lane].run_last = (beat_first + COUNT_W'(lane) + 1'b1) == group_size;
    end
  end

  // Output queue of two beats, so that the layers advance on a registered condition
  out_beat_t [         OUT_DEPTH-1:0] out_beat_q;
  logic      [         OUT_DEPTH-1:0] out_parity_q;
  logic                               out_write_q;
  logic                               out_read_q;
  logic      [                   1:0] out_level_q;
  logic                               out_pop;
  logic      [$bits(out_beat_t):0]    out_entry;  // parity, beat
  out_beat_t                          out_head;

  assign advance = (out_level_q != 2'(OUT_DEPTH));
  assign out_valid = (out_level_q != '0);
  assign out_pop = out_valid && out_ready;
  assign out_entry = {out_parity_q[out_read_q], out_beat_q[out_read_q]};
  assign out_head = out_entry[$bits(out_beat_t)-1:0];
  assign out_records = out_head.records;
  assign out_lane_valid = out_head.lane_valid;
  assign out_group_end = out_head.group_end;

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_beat_q[out_write_q]   <= sorted_beat;
      out_parity_q[out_write_q] <= ^sorted_beat;
    end
  end

  // PARITY CHECKS
  // A group size is checked as its last beat leaves the layers, and every
  // check is registered to keep its tree off the queue and layer paths. A
  // damaged slot keeps its parity through the later layers, so the holds and
  // upper-beat queues report only their first error until the next flush.
  logic layer_reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_error      <= 1'b0;
      out_error        <= 1'b0;
      hold_error       <= 1'b0;
      upper_error      <= 1'b0;
      layer_reported_q <= 1'b0;
    end else if (flush) begin
      group_error      <= 1'b0;
      out_error        <= 1'b0;
      hold_error       <= 1'b0;
      upper_error      <= 1'b0;
      layer_reported_q <= 1'b0;
    end else begin
      group_error <= group_pop && (^group_entry);
      out_error   <= out_pop && (^out_entry);
      hold_error  <= !layer_reported_q && (|layer_hold_found);
      upper_error <= !layer_reported_q && (|layer_upper_found);
      if ((|layer_hold_found) || (|layer_upper_found)) begin
        layer_reported_q <= 1'b1;
      end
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
