// Places each row's record at its partition's next buffer word and closes full lines.
module rh_partition_scatter
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned PARTITIONS = 256,
    localparam int unsigned INDEX_W    = $clog2(PARTITIONS)
) (
    input logic clk,
    input logic rst_n,
    input logic key1_enable,
    input logic init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Each consumer takes its own fields of the prefix result.
    input part_init_t init,
    // verilator lint_on UNUSEDSIGNAL
    // Rows of the current beat not placed yet
    input logic beat_valid,
    input logic [LANES-1:0] lane_valid,
    input part_t [LANES-1:0] lane_partition,
    input logic [LANES-1:0][PARTITIONS-1:0] lane_select,
    // The beat that takes its place next cycle
    input logic load,
    input part_t [LANES-1:0] load_partition,
    input logic [LANES-1:0][PARTITIONS-1:0] load_select,
    input logic [LANES-1:0][RECORD_WORDS-1:0][WORD_W-1:0] lane_words,
    output logic [LANES-1:0] lane_accept,
    output logic [LANES-1:0][RANK_W-1:0] lane_rank,
    // Space downstream
    input logic [BANKS-1:0][LANES-1:0] slot_full,
    input logic flush_room,
    input logic null_room,
    // Records and closed lines
    output logic [LANES-1:0] record_valid,
    output record_t [LANES-1:0] record,
    output logic [LANES-1:0] flush_valid,
    output flush_req_t [LANES-1:0] flush_req,
    // A flush has read its half, which may now be refilled
    input logic release_valid,
    input part_t release_partition,
    input logic release_half,
    output logic wanted_valid,
    output part_t wanted_partition,  // a row waits for this partition's flush
    // Last partial lines after the pass
    input logic end_valid,
    input part_t end_partition
);

  localparam int unsigned REACH_W = SLOT_W + 1;  // word offsets from the line start, up to 19

  // ==========================================================================
  // PARTITION STATE
  // ==========================================================================
  logic [PARTITIONS-1:0][      SLOT_W-1:0] slot_q;  // buffer word of the next record
  logic [PARTITIONS-1:0][WORD_INDEX_W-1:0] line_first_q;  // first word of the open line
  logic [PARTITIONS-1:0][             1:0] pending_q;  // half waiting for its flush read

  // ==========================================================================
  // LANE STATE
  // ==========================================================================
  // Each lane reads its partition's state as its beat is loaded and then
  // follows every change to that partition, so the read mux over all
  // partitions stays out of the placement loop.
  logic [     LANES-1:0][      SLOT_W-1:0] lane_slot_q;
  logic [     LANES-1:0][WORD_INDEX_W-1:0] lane_line_first_q;
  logic [     LANES-1:0][             1:0] lane_pending_q;
  logic [     LANES-1:0][      SLOT_W-1:0] load_slot;
  logic [     LANES-1:0][WORD_INDEX_W-1:0] load_line_first;
  logic [     LANES-1:0][             1:0] load_pending;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      load_slot[lane] = '0;
      load_line_first[lane] = '0;
      load_pending[lane] = '0;
      for (int part = 0; part < PARTITIONS; part++) begin
        load_slot[lane] |= load_select[lane][part] ? slot_q[part] : '0;
        load_line_first[lane] |= load_select[lane][part] ? line_first_q[part] : '0;
        load_pending[lane] |= load_select[lane][part] ? pending_q[part] : '0;
      end
    end
  end

  // ==========================================================================
  // LANE PLACEMENT
  // ==========================================================================
  logic [REACH_W-1:0]                   record_words;
  logic [  LANES-1:0][      SLOT_W-1:0] lane_slot;
  logic [  LANES-1:0][WORD_INDEX_W-1:0] lane_line_first;
  logic [  LANES-1:0][             1:0] lane_pending;
  logic [  LANES-1:0][     REACH_W-1:0] lane_begin;  // from the open line's word 0
  logic [  LANES-1:0][     REACH_W-1:0] lane_end;
  logic [  LANES-1:0]                   lane_fits;
  logic [  LANES-1:0]                   lane_is_last;  // last accepted lane of its partition
  logic                                 room;

  // The key 1 enable is set at the job start, long before the first beat, so
  // a registered copy keeps it off the rank adds.
  logic                                 key1_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key1_enable_q <= 1'b0;
    end else begin
      key1_enable_q <= key1_enable;
    end
  end

  assign record_words = key1_enable_q ? REACH_W'(3) : REACH_W'(2);
  assign room = beat_valid && flush_room && null_room;

  assign lane_slot = lane_slot_q;
  assign lane_line_first = lane_line_first_q;
  assign lane_pending = lane_pending_q;

  // Lanes of the beat that share a partition, noted as the beat loads
  logic [LANES-1:0][LANES-1:0] same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_q <= '0;
    end else if (load) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = 0; other < LANES; other++) begin
          same_q[lane][other] <= load_partition[lane][INDEX_W-1:0]
                                 == load_partition[other][INDEX_W-1:0];
        end
      end
    end
  end

  // CANDIDATES
  // Each lane is worked out for every rank it can take, from its own state,
  // and the rank picks one late, because it depends on the lanes still valid.
  logic [LANES-1:0][LANES-1:0][REACH_W-1:0] rank_begin;
  logic [LANES-1:0][LANES-1:0][REACH_W-1:0] rank_end;
  logic [LANES-1:0][LANES-1:0]              rank_fits;
  logic [LANES-1:0][LANES-1:0]              rank_next_waits;
  logic [LANES-1:0]                         lane_next_waits;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic open_half;
      open_half = lane_slot[lane][SLOT_W-1];
      for (int rank = 0; rank < LANES; rank++) begin
        logic [REACH_W-1:0] last_word;
        logic               touch_open;
        logic               touch_next;
        logic               touch_beyond;
        logic               slots_free;
        rank_begin[lane][rank] = REACH_W'(lane_slot[lane][WORD_INDEX_W-1:0])
            + REACH_W'(2 * rank) + (key1_enable_q ? REACH_W'(rank) : '0);
        rank_end[lane][rank] = rank_begin[lane][rank] + record_words;
        last_word = rank_end[lane][rank] - 1'b1;

        // A line two ahead of the open one shares its half, which must be read out first.
        touch_open = rank_begin[lane][rank] < REACH_W'(LINE_WORDS);
        touch_next = (last_word >= REACH_W'(LINE_WORDS)) &&
            (rank_begin[lane][rank] < REACH_W'(2 * LINE_WORDS));
        touch_beyond = last_word >= REACH_W'(2 * LINE_WORDS);

        slots_free = 1'b1;
        for (int word = 0; word < RECORD_WORDS; word++) begin
          logic [SLOT_W-1:0] slot;
          slot = SLOT_W'(rank_begin[lane][rank] + REACH_W'(word))
                 ^ {open_half, {WORD_INDEX_W{1'b0}}};
          if ((REACH_W'(word) < record_words) &&
              slot_full[{lane_partition[lane][0], slot}][lane]) begin
            slots_free = 1'b0;
          end
        end

        rank_fits[lane][rank] = !touch_beyond && slots_free &&
            !(touch_open && lane_pending[lane][open_half]) &&
            !(touch_next && lane_pending[lane][!open_half]);
        rank_next_waits[lane][rank] = lane_pending[lane][!open_half] &&
            (rank_end[lane][rank] + record_words > REACH_W'(LINE_WORDS));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [RANK_W-1:0] rank;
      rank = '0;
      for (int earlier = 0; earlier < lane; earlier++) begin
        rank = rank + RANK_W'(lane_valid[earlier] && same_q[lane][earlier]);
      end
      lane_rank[lane] = rank;
      lane_begin[lane] = rank_begin[lane][rank];
      lane_end[lane] = rank_end[lane][rank];
      lane_fits[lane] = rank_fits[lane][rank];
      lane_next_waits[lane] = rank_next_waits[lane][rank];
    end
  end

  // Lanes are placed in order, so the first one that does not fit stops the rest.
  // The first row that waits for a flush, or whose partition's next record
  // would wait for one, names that flush as wanted, so it can go ahead of
  // older ones.
  logic  stuck;
  part_t stuck_partition;

  always_comb begin
    logic blocked;
    blocked = !room;
    stuck = 1'b0;
    stuck_partition = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane] && (!lane_fits[lane] || lane_next_waits[lane]) && !blocked
          && !stuck) begin
        stuck = 1'b1;
        stuck_partition = lane_partition[lane];
      end
      if (lane_valid[lane] && !lane_fits[lane]) begin
        blocked = 1'b1;
      end
      lane_accept[lane] = lane_valid[lane] && !blocked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_valid <= 1'b0;
    end else begin
      wanted_valid <= stuck;
    end
  end

  always_ff @(posedge clk) begin
    if (stuck) begin
      wanted_partition <= stuck_partition;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_is_last[lane] = lane_accept[lane];
      for (int later = lane + 1; later < LANES; later++) begin
        if (lane_accept[later] && same_q[lane][later]) begin
          lane_is_last[lane] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // RECORDS AND CLOSED LINES
  // ==========================================================================
  logic [SLOT_W-1:0] end_slot;
  logic [WORD_INDEX_W-1:0] end_line_first;

  assign end_slot = slot_q[end_partition[INDEX_W-1:0]];
  assign end_line_first = line_first_q[end_partition[INDEX_W-1:0]];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic open_half;
      open_half = lane_slot[lane][SLOT_W-1];
      record_valid[lane] = lane_accept[lane];
      record[lane].partition = lane_partition[lane];
      record[lane].slot = SLOT_W'(lane_begin[lane]) ^ {open_half, {WORD_INDEX_W{1'b0}}};
      record[lane].words = lane_words[lane];

      // Closing the open line, or the next one when it ends exactly with this record
      flush_valid[lane] = lane_accept[lane] && (lane_end[lane] >= REACH_W'(LINE_WORDS)) &&
          (lane_begin[lane] < REACH_W'(LINE_WORDS) ||
           (lane_end[lane] == REACH_W'(2 * LINE_WORDS)));
      flush_req[lane].partition = lane_partition[lane];
      flush_req[lane].advance = 1'b1;
      flush_req[lane].last = WORD_INDEX_W'(LINE_WORDS - 1);
      if (lane_begin[lane] < REACH_W'(LINE_WORDS)) begin
        flush_req[lane].half  = open_half;
        flush_req[lane].first = lane_line_first[lane];
      end else begin
        flush_req[lane].half  = !open_half;
        flush_req[lane].first = '0;
      end
    end

    // The open line of a partition later the pass, when it holds anything
    if (end_valid) begin
      flush_valid[0] = end_slot[WORD_INDEX_W-1:0] != end_line_first;
      flush_req[0].partition = end_partition;
      flush_req[0].half = end_slot[SLOT_W-1];
      flush_req[0].first = end_line_first;
      flush_req[0].last = end_slot[WORD_INDEX_W-1:0] - 1'b1;
      flush_req[0].advance = 1'b0;
    end
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  logic [LANES-1:0][      SLOT_W-1:0] lane_slot_next;
  logic [LANES-1:0][WORD_INDEX_W-1:0] lane_line_first_next;
  logic [LANES-1:0][             1:0] lane_closed;  // halves this lane's partition closed

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic open_half;
      open_half = lane_slot[lane][SLOT_W-1];
      lane_slot_next[lane] = SLOT_W'(lane_end[lane]) ^ {open_half, {WORD_INDEX_W{1'b0}}};
      lane_line_first_next[lane] = (lane_end[lane] >= REACH_W'(LINE_WORDS)) ? '0 :
          lane_line_first[lane];
      lane_closed[lane] = '0;
      if (lane_end[lane] >= REACH_W'(LINE_WORDS)) begin
        lane_closed[lane][open_half] = 1'b1;
      end
      if (lane_end[lane] >= REACH_W'(2 * LINE_WORDS)) begin
        lane_closed[lane][!open_half] = 1'b1;
      end
    end
  end

  // LANE STATE UPDATE
  // The same changes as the partition state below, for the partition each
  // lane holds in the next cycle
  logic [LANES-1:0][LANES-1:0] load_match;
  logic [LANES-1:0][LANES-1:0] stay_match;
  logic [LANES-1:0]            load_released;
  logic [LANES-1:0]            stay_released;
  logic [LANES-1:0]            load_init;
  logic [LANES-1:0]            stay_init;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < LANES; other++) begin
        load_match[lane][other] = load_partition[lane][INDEX_W-1:0]
                                  == lane_partition[other][INDEX_W-1:0];
        stay_match[lane][other] = same_q[lane][other];
      end
      load_released[lane] = release_valid && (release_partition[INDEX_W-1:0]
                                              == load_partition[lane][INDEX_W-1:0]);
      stay_released[lane] = release_valid && (release_partition[INDEX_W-1:0]
                                              == lane_partition[lane][INDEX_W-1:0]);
      load_init[lane] = init_valid && !init.last
                        && (init.index[INDEX_W-1:0] == load_partition[lane][INDEX_W-1:0]);
      stay_init[lane] = init_valid && !init.last
                        && (init.index[INDEX_W-1:0] == lane_partition[lane][INDEX_W-1:0]);
    end
  end

  // Each lane's next state is worked out both for a beat loaded and for the
  // beat kept, and the load picks one last, because it comes after the
  // accept in the same cycle.
  logic [LANES-1:0][1:0][      SLOT_W-1:0] choice_slot;  // [lane][load]
  logic [LANES-1:0][1:0][WORD_INDEX_W-1:0] choice_first;
  logic [LANES-1:0][1:0][             1:0] choice_pending;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int loaded = 0; loaded < 2; loaded++) begin
        logic [      SLOT_W-1:0] slot_next;
        logic [WORD_INDEX_W-1:0] first_next;
        logic [             1:0] pending_next;
        logic [       LANES-1:0] match;
        logic                    released;
        logic                    initial_load;
        if (loaded != 0) begin
          slot_next = load_slot[lane];
          first_next = load_line_first[lane];
          pending_next = load_pending[lane];
          match = load_match[lane];
          released = load_released[lane];
          initial_load = load_init[lane];
        end else begin
          slot_next = lane_slot_q[lane];
          first_next = lane_line_first_q[lane];
          pending_next = lane_pending_q[lane];
          match = stay_match[lane];
          released = stay_released[lane];
          initial_load = stay_init[lane];
        end
        if (released) begin
          pending_next[release_half] = 1'b0;
        end
        for (int other = 0; other < LANES; other++) begin
          if (lane_is_last[other] && match[other]) begin
            slot_next = lane_slot_next[other];
            first_next = lane_line_first_next[other];
            pending_next = pending_next | lane_closed[other];
          end
        end
        if (initial_load) begin
          slot_next = init.data_slot;
          first_next = init.data_slot[WORD_INDEX_W-1:0];
          pending_next = '0;
        end
        choice_slot[lane][loaded] = slot_next;
        choice_first[lane][loaded] = first_next;
        choice_pending[lane][loaded] = pending_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_slot_q       <= '0;
      lane_line_first_q <= '0;
      lane_pending_q    <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_slot_q[lane]       <= choice_slot[lane][load];
        lane_line_first_q[lane] <= choice_first[lane][load];
        lane_pending_q[lane]    <= choice_pending[lane][load];
      end
    end
  end

  // PARTITION STATE UPDATE
  // A release never meets a new close of the same half, because that half
  // takes no record until it has been released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q       <= '0;
      line_first_q <= '0;
      pending_q    <= '0;
    end else begin
      for (int part = 0; part < PARTITIONS; part++) begin
        logic                    update;
        logic [      SLOT_W-1:0] slot_next;
        logic [WORD_INDEX_W-1:0] first_next;
        logic [             1:0] closed;
        logic [             1:0] released;
        update = 1'b0;
        slot_next = '0;
        first_next = '0;
        closed = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_is_last[lane] && lane_select[lane][part]) begin
            update = 1'b1;
            slot_next |= lane_slot_next[lane];
            first_next |= lane_line_first_next[lane];
            closed |= lane_closed[lane];
          end
        end
        released = '0;
        if (release_valid && (release_partition[INDEX_W-1:0] == INDEX_W'(part))) begin
          released[release_half] = 1'b1;
        end
        if (init_valid && !init.last && (init.index[INDEX_W-1:0] == INDEX_W'(part))) begin
          slot_q[part]       <= init.data_slot;
          line_first_q[part] <= init.data_slot[WORD_INDEX_W-1:0];
          pending_q[part]    <= '0;
        end else begin
          if (update) begin
            slot_q[part]       <= slot_next;
            line_first_q[part] <= first_next;
          end
          pending_q[part] <= (pending_q[part] & ~released) | closed;
        end
      end
    end
  end

endmodule
