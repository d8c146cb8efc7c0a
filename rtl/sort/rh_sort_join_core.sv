// Merge-join decisions over two sorted sides, with the build group buffer and its replay.
module rh_sort_join_core
  import rh_pkg::*;
  import rh_sort_join_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 2048,  // build row identifiers of one key group
    parameter int unsigned OUT_DEPTH = 8,  // result queue entries behind the core
    localparam int unsigned RESERVE_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                start,
    input  join_e               join_type,
    // Sides
    input  logic                a_join_head_valid,
    input  join_rec_t           a_join_head,
    input  logic                a_join_next_valid,
    input  join_rec_t           a_join_next,
    input  logic                a_join_after_valid,
    input  join_rec_t           a_join_after,
    input  logic                b_join_head_valid,
    input  join_rec_t           b_join_head,
    input  logic                b_join_next_valid,
    input  join_rec_t           b_join_next,
    input  logic                b_join_after_valid,
    input  join_rec_t           b_join_after,
    output logic                join_side_enable,
    output logic                join_a_pop,
    output logic                join_b_pop,
    output logic                join_b_rewind,              // rewind accepted this cycle
    output logic                join_b_drain,
    input  logic                b_join_drained,
    // Rewind request
    output logic                b_rewind_valid,
    input  logic                b_rewind_ready,
    output logic         [39:0] b_rewind_index,
    output logic         [39:0] b_rewind_end,               // first record past the group
    output logic                b_release,                  // no rewind until the next group
    output logic                b_again,                    // the group will be asked for again
    // Results
    output logic                join_pack_valid,
    output join_result_t        join_pack_result,
    input  logic                pack_join_taken,            // the queue gave a result to the packer
    output logic                join_pack_finish,           // no result will follow
    input  logic                pack_join_closed,           // final beat taken
    output logic                join_buffer_uncorrectable,
    output ras_event_t          join_ras_event,
    input  ras_scrub_t          ras_join_scrub,
    output ras_event_t          join_ras_scrub_event,
    input  ras_inject_t         ras_join_inject,
    output logic                join_ras_inject_taken,
    output logic                done_valid
);

  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned GROUP_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned INDEX_W = 40;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_MERGE  = 3'd1,  // compare the side heads
    STATE_SKIP   = 3'd2,  // semi or anti: walk both groups of a matched key
    STATE_STREAM = 3'd3,  // inner: pair the probe head with the build group from side B
    STATE_NEXT   = 3'd4,  // inner: wait for the probe row after a finished one
    STATE_REPLAY = 3'd5,  // inner: pair the probe head with the buffered group
    STATE_REWIND = 3'd6,  // inner: ask side B for the group again
    STATE_FINISH = 3'd7   // side A ended: drain side B and close the output
  } state_e;

  state_e state_q;
  state_e state_d;

  // ==========================================================================
  // SIDE HEADS
  // ==========================================================================
  logic   a_head_member;
  logic   a_head_closes;
  logic   a_next_member;
  logic   a_next_closes;
  logic   b_head_member;
  logic   b_head_closes;
  logic   b_next_closes;

  assign a_head_member = a_join_head_valid && a_join_head.continues;
  assign a_head_closes = a_join_head_valid && !a_join_head.continues;
  assign a_next_member = a_join_next_valid && a_join_next.continues;
  assign a_next_closes = a_join_next_valid && !a_join_next.continues;
  assign b_head_member = b_join_head_valid && b_join_head.continues;
  assign b_head_closes = b_join_head_valid && !b_join_head.continues;
  assign b_next_closes = b_join_next_valid && !b_join_next.continues;

  // ==========================================================================
  // CROSS COMPARE
  // ==========================================================================
  // A decision needs the head of each side against the head of the other and
  // against the record behind it. The chunk compares of this cycle cover
  // those pairs for every way this cycle's pops can move the heads, and the
  // next cycle resolves the set that the pops picked, so a decision is taken
  // every cycle on full 130-bit compares.
  localparam int unsigned DEPTH_SEEN = 3;

  join_key_t    [DEPTH_SEEN-1:0]                 a_keys;
  join_key_t    [DEPTH_SEEN-1:0]                 b_keys;
  logic         [DEPTH_SEEN-1:0]                 a_seen;
  logic         [DEPTH_SEEN-1:0]                 b_seen;
  key_partial_t [DEPTH_SEEN-1:0][DEPTH_SEEN-1:0] partial_q;  // [side A offset][side B offset]
  logic                                          popped_a_q;
  logic                                          popped_b_q;
  logic                                          rewound_q;
  key_partial_t                                  heads_partial;
  key_partial_t                                  a_next_partial;
  key_partial_t                                  b_next_partial;
  logic                                          heads_valid;
  logic                                          heads_less;
  logic                                          heads_equal;
  logic                                          a_next_valid;
  logic                                          a_next_above_b;
  logic                                          b_next_valid;
  logic                                          a_below_b_next;

  assign a_keys = {a_join_after.key, a_join_next.key, a_join_head.key};
  assign b_keys = {b_join_after.key, b_join_next.key, b_join_head.key};
  assign a_seen = {a_join_after_valid, a_join_next_valid, a_join_head_valid};
  assign b_seen = {b_join_after_valid, b_join_next_valid, b_join_head_valid};

  for (genvar a_offset = 0; a_offset < DEPTH_SEEN; a_offset++) begin : g_a_offset
    for (genvar b_offset = 0; b_offset < DEPTH_SEEN; b_offset++) begin : g_b_offset
      // The third records of the two sides never meet
      if (a_offset + b_offset < 2 * (DEPTH_SEEN - 1)) begin : g_pair
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            partial_q[a_offset][b_offset] <= '0;
          end else begin
            partial_q[a_offset][b_offset] <= compare_chunks(a_keys[a_offset], b_keys[b_offset],
                                                            a_seen[a_offset] && b_seen[b_offset]);
          end
        end
      end else begin : g_unused
        assign partial_q[a_offset][b_offset] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_a_q <= 1'b0;
      popped_b_q <= 1'b0;
      rewound_q  <= 1'b0;
    end else begin
      popped_a_q <= join_a_pop;
      popped_b_q <= join_b_pop;
      rewound_q  <= join_b_rewind || start || flush;
    end
  end

  assign heads_partial = partial_q[popped_a_q][popped_b_q];
  assign a_next_partial = partial_q[2'(popped_a_q)+2'd1][popped_b_q];
  assign b_next_partial = partial_q[popped_a_q][2'(popped_b_q)+2'd1];

  assign heads_valid = heads_partial.valid && !rewound_q;
  assign heads_less = partial_less(heads_partial.less, heads_partial.equal);
  assign heads_equal = &heads_partial.equal;
  assign a_next_valid = a_next_partial.valid && !rewound_q;
  assign a_next_above_b = !partial_less(
      a_next_partial.less, a_next_partial.equal
  ) && !(&a_next_partial.equal);
  assign b_next_valid = b_next_partial.valid && !rewound_q;
  assign a_below_b_next = partial_less(b_next_partial.less, b_next_partial.equal);

  // ==========================================================================
  // RESULT CREDIT
  // ==========================================================================
  // Every result issued holds a queue entry from issue until the packer takes
  // it, buffer reads in flight included.
  logic [RESERVE_W-1:0] reserved_q;
  logic                 room;
  logic                 issue;

  assign room = reserved_q < RESERVE_W'(OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (flush || start) begin
      reserved_q <= '0;
    end else if (issue != pack_join_taken) begin
      reserved_q <= issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // ==========================================================================
  // DECISIONS
  // ==========================================================================
  logic                     is_inner;
  logic                     is_semi;
  logic                     is_anti;
  logic                     group_overflow_q;
  logic [GROUP_COUNT_W-1:0] group_count_q;
  logic [BUFFER_ADDR_W-1:0] replay_address_q;
  logic                     group_begin;
  logic                     group_member;
  logic                     group_full;
  logic                     overflow_after;
  logic                     replay_step;
  logic                     replay_last;
  logic                     issue_from_buffer;
  logic                     a_step;
  logic                     b_step;
  logic                     closed_q;
  logic                     done_now;

  assign is_inner = (join_type == JOIN_INNER);
  assign is_semi = (join_type == JOIN_SEMI);
  assign is_anti = !is_inner && !is_semi;
  assign group_full = (group_count_q == GROUP_COUNT_W'(BUFFER_DEPTH));
  assign overflow_after = group_overflow_q || (group_member && group_full);
  assign replay_last = ({1'b0, replay_address_q} == (group_count_q - 1'b1));

  // Probe row with no match: anti writes it, the others drop it
  logic a_live;
  logic b_live;
  logic a_head_unmatched;
  logic a_head_free;
  logic b_head_free;
  logic heads_match;

  assign a_live = a_join_head_valid && !a_join_head.stream_end;
  assign b_live = b_join_head_valid && !b_join_head.stream_end;
  assign a_head_unmatched = a_live && (a_join_head.null_key ||
      (b_join_head_valid && b_join_head.stream_end) ||
      (b_live && !b_join_head.null_key && heads_valid && heads_less));

  // A build head below the probe head matches nothing left. Both heads can
  // go in one cycle when the record behind the other side's head shows that
  // the second one matches nothing either.
  logic b_head_below;
  logic b_head_below_a_next;
  logic a_head_below_b_next;

  assign b_head_below = b_live && (b_join_head.null_key ||
      (a_live && heads_valid && !heads_less && !heads_equal));
  assign b_head_below_a_next = b_live && (b_join_head.null_key ||
      (a_join_next_valid && !a_join_next.stream_end && a_next_valid && a_next_above_b));
  assign a_head_below_b_next = a_live && b_join_next_valid &&
      (b_join_next.stream_end || (b_next_valid && a_below_b_next));

  assign a_head_free = (a_head_unmatched || (b_head_below && a_head_below_b_next)) &&
      (room || !is_anti);
  assign b_head_free = b_head_below || (a_head_unmatched && b_head_below_a_next);
  assign heads_match = a_live && b_live && !a_join_head.null_key && !b_join_head.null_key &&
      heads_valid && heads_equal;

  assign a_step = a_head_member && (room || !is_semi);
  assign b_step = b_head_member;

  always_comb begin
    state_d           = state_q;
    join_a_pop        = 1'b0;
    join_b_pop        = 1'b0;
    issue             = 1'b0;
    issue_from_buffer = 1'b0;
    group_begin       = 1'b0;
    group_member      = 1'b0;
    replay_step       = 1'b0;
    join_b_rewind     = 1'b0;
    done_now          = 1'b0;

    unique case (state_q)
      STATE_MERGE: begin
        if (a_join_head_valid && a_join_head.stream_end) begin
          state_d = STATE_FINISH;
        end else if (a_head_free || b_head_free) begin
          join_a_pop = a_head_free;
          join_b_pop = b_head_free;
          issue      = a_head_free && is_anti;
        end else if (heads_match && is_inner) begin
          // First pair of a matched key, straight from side B
          if (room) begin
            issue       = 1'b1;
            group_begin = 1'b1;
            join_b_pop  = 1'b1;
            if (b_next_closes) begin
              join_a_pop = 1'b1;
              state_d = a_next_member ? STATE_REPLAY : (a_next_closes ? STATE_MERGE : STATE_NEXT);
            end else begin
              state_d = STATE_STREAM;
            end
          end
        end else if (heads_match && (room || is_anti)) begin
          issue      = is_semi;
          join_a_pop = 1'b1;
          join_b_pop = 1'b1;
          state_d    = (a_next_closes && b_next_closes) ? STATE_MERGE : STATE_SKIP;
        end
      end

      STATE_SKIP: begin
        join_a_pop = a_step;
        join_b_pop = b_step;
        issue      = a_step && is_semi;
        if ((a_step ? a_next_closes : a_head_closes) && (b_step ? b_next_closes : b_head_closes))
        begin
          state_d = STATE_MERGE;
        end
      end

      STATE_STREAM: begin
        if (b_head_member && room) begin
          issue        = 1'b1;
          group_member = 1'b1;
          join_b_pop   = 1'b1;
        end
        if ((group_member && b_next_closes) || b_head_closes) begin
          join_a_pop = 1'b1;
          if (a_next_member) begin
            state_d = overflow_after ? STATE_REWIND : STATE_REPLAY;
          end else begin
            state_d = a_next_closes ? STATE_MERGE : STATE_NEXT;
          end
        end
      end

      STATE_NEXT: begin
        if (a_head_member) begin
          state_d = group_overflow_q ? STATE_REWIND : STATE_REPLAY;
        end else if (a_head_closes) begin
          state_d = STATE_MERGE;
        end
      end

      STATE_REPLAY: begin
        if (room) begin
          issue             = 1'b1;
          issue_from_buffer = 1'b1;
          replay_step       = 1'b1;
          if (replay_last) begin
            join_a_pop = 1'b1;
            state_d = a_next_member ? STATE_REPLAY : (a_next_closes ? STATE_MERGE : STATE_NEXT);
          end
        end
      end

      STATE_REWIND: begin
        if (b_rewind_ready) begin
          join_b_rewind = 1'b1;
          state_d       = STATE_STREAM;
        end
      end

      STATE_FINISH: begin
        if ((closed_q || pack_join_closed) && b_join_drained) begin
          done_now = 1'b1;
          state_d  = STATE_IDLE;
        end
      end

      default: begin
        if (start) begin
          state_d = STATE_MERGE;
        end
      end
    endcase

    if (flush) begin
      state_d = STATE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign join_side_enable = (state_q != STATE_IDLE);
  assign join_b_drain     = (state_q == STATE_FINISH);
  assign b_rewind_valid   = (state_q == STATE_REWIND);

  // ==========================================================================
  // GROUP STATE
  // ==========================================================================
  logic [INDEX_W-1:0] b_index_q;
  logic [INDEX_W-1:0] group_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_index_q <= '0;
    end else if (start || flush) begin
      b_index_q <= '0;
    end else if (join_b_rewind) begin
      b_index_q <= group_start_q;
    end else if (join_b_pop) begin
      b_index_q <= b_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_start_q    <= '0;
      group_count_q    <= '0;
      group_overflow_q <= 1'b0;
    end else if (start || flush) begin
      group_start_q    <= '0;
      group_count_q    <= '0;
      group_overflow_q <= 1'b0;
    end else if (group_begin) begin
      group_start_q    <= b_index_q;
      group_count_q    <= GROUP_COUNT_W'(1);
      group_overflow_q <= 1'b0;
    end else if (group_member && !group_overflow_q) begin
      group_overflow_q <= group_full;
      if (!group_full) begin
        group_count_q <= group_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_address_q <= '0;
    end else if (start || flush) begin
      replay_address_q <= '0;
    end else if (replay_step) begin
      replay_address_q <= replay_last ? '0 : replay_address_q + 1'b1;
    end
  end

  assign b_rewind_index = group_start_q;

  // End of the group, where the record that closes it reaches the head of
  // side B. Every pass over the group finds the same end.
  logic [INDEX_W-1:0] group_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_end_q <= '0;
    end else if (start || flush) begin
      group_end_q <= '0;
    end else if ((state_q == STATE_STREAM) && group_member && b_next_closes) begin
      group_end_q <= b_index_q + 1'b1;
    end else if ((state_q == STATE_STREAM) && b_head_closes) begin
      group_end_q <= b_index_q;
    end
  end

  assign b_rewind_end = group_end_q;
  assign b_release = (state_q == STATE_MERGE) || (state_q == STATE_FINISH);

  // The group is streamed from memory and the next probe row has its key
  assign b_again = (state_q == STATE_STREAM) && group_overflow_q && a_next_member;

  // ==========================================================================
  // GROUP BUFFER
  // ==========================================================================
  // Written only while the first probe row of a key streams the group, read
  // only while a later row replays it, so one port is enough.
  logic                       buffer_write;
  logic                       buffer_request;
  logic   [BUFFER_ADDR_W-1:0] buffer_address;
  logic                       buffer_read_valid;
  rowid_t                     buffer_read_data;
  logic                       buffer_correctable;
  logic                       buffer_uncorrectable;

  assign buffer_write = (group_begin || (group_member && !group_overflow_q && !group_full));
  assign buffer_request = buffer_write || replay_step;
  assign buffer_address = replay_step ? replay_address_q :
      (group_begin ? '0 : group_count_q[BUFFER_ADDR_W-1:0]);

  rh_ram_1rw #(
      .DATA_W($bits(rowid_t)),
      .DEPTH (BUFFER_DEPTH),
      .MEMORY(MEM_MERGE_GROUP)
  ) u_group_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .req               (buffer_request),
      .write             (buffer_write),
      .address           (buffer_address),
      .write_data        (b_join_head.rowid),
      .inject            (ras_join_inject),
      .inject_taken      (join_ras_inject_taken),
      .scrub             (ras_join_scrub),
      .scrub_event       (join_ras_scrub_event),
      .read_valid        (buffer_read_valid),
      .read_data         (buffer_read_data),
      .read_correctable  (buffer_correctable),
      .read_uncorrectable(buffer_uncorrectable)
  );

  // ==========================================================================
  // RESULT PIPELINE
  // ==========================================================================
  // Every result takes the two-cycle buffer read path, so results from side B
  // and from the buffer reach the queue in issue order.
  logic         result_valid_s1;
  logic         result_valid_s2;
  logic         from_buffer_s1;
  logic         from_buffer_s2;
  join_result_t result_s1;
  join_result_t result_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s1 <= 1'b0;
      result_valid_s2 <= 1'b0;
    end else if (flush || start) begin
      result_valid_s1 <= 1'b0;
      result_valid_s2 <= 1'b0;
    end else begin
      result_valid_s1 <= issue;
      result_valid_s2 <= result_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      result_s1.probe_rowid <= a_join_head.rowid;
      result_s1.build_rowid <= b_join_head.rowid;
      from_buffer_s1        <= issue_from_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_s1) begin
      result_s2      <= result_s1;
      from_buffer_s2 <= from_buffer_s1;
    end
  end

  always_comb begin
    join_pack_result = result_s2;
    if (from_buffer_s2) begin
      join_pack_result.build_rowid = buffer_read_data;
    end
  end

  assign join_pack_valid = result_valid_s2;
  assign join_pack_finish = (state_q == STATE_FINISH) && !result_valid_s1 && !result_valid_s2;
  assign join_buffer_uncorrectable = result_valid_s2 && from_buffer_s2 && buffer_uncorrectable;

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (flush || start) begin
      closed_q <= 1'b0;
    end else if (pack_join_closed) begin
      closed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= done_now && !flush;
    end
  end

  // ==========================================================================
  // GROUP BUFFER ERRORS
  // ==========================================================================
  logic [BUFFER_ADDR_W-1:0] buffer_read_address_s1;
  logic [BUFFER_ADDR_W-1:0] buffer_read_address_s2;

  always_ff @(posedge clk) begin
    if (buffer_request && !buffer_write) begin
      buffer_read_address_s1 <= buffer_address;
    end
    buffer_read_address_s2 <= buffer_read_address_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_ras_event <= '0;
    end else begin
      join_ras_event.valid   <= buffer_read_valid && (buffer_correctable || buffer_uncorrectable);
      join_ras_event.kind    <= buffer_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      join_ras_event.unit    <= UNIT_SORT;
      join_ras_event.memory  <= MEM_MERGE_GROUP;
      join_ras_event.address <= 24'(buffer_read_address_s2);
    end
  end

  // Only keys and group flags of the records behind the heads matter
  logic unused_next;
  assign unused_next = ^{
      a_join_next.null_key,
      a_join_next.rowid,
      b_join_next.null_key,
      b_join_next.rowid,
      a_join_after.stream_end,
      a_join_after.null_key,
      a_join_after.continues,
      a_join_after.rowid,
      b_join_after.stream_end,
      b_join_after.null_key,
      b_join_after.continues,
      b_join_after.rowid
  };

endmodule
