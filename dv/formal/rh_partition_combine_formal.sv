// Formal harness of the partition scatter and write-combining buffer, following one marked record.
module rh_partition_combine_formal
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter int unsigned PARTITIONS = 4,  // the fewest that give the buffer two rows
    parameter int unsigned WINDOW = 2,
    localparam int unsigned INDEX_W = $clog2(PARTITIONS),
    localparam int unsigned MARK_W = 2,  // low bits of a word left free, the rest zero
    localparam int unsigned ROW_W = $clog2(PARTITIONS / 2),
    localparam int unsigned BASE_LSB = 4  // line address bit of the partition index
) (
    input logic                               clk,
    input logic                               key1_enable,
    input logic [PARTITIONS-1:0][ SLOT_W-1:0] start_slot,
    input logic                               offer_valid,
    input logic [     LANES-1:0]              offer_lanes,
    input logic [     LANES-1:0][INDEX_W-1:0] offer_partition,
    input logic                               offer_mark,
    input logic [    LANE_W-1:0]              offer_mark_lane,
    input logic                               offer_stop,
    input logic                               line_ready
);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Lanes 2 and 3 stay idle, and only the even partitions take rows, so the rows use half of
  // the banks and both rows of each.
  localparam int unsigned USED_LANES = 2;
  localparam int unsigned PART_STEP = 2;

  assume property (@(posedge clk) offer_lanes[LANES-1:USED_LANES] == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_even
    assume property (@(posedge clk) offer_partition[lane][0] == 1'b0);
  end

  // JOB PARAMETERS
  // They are held from reset on, as they are for a whole job.
  logic                              key1_enable_q;
  logic [PARTITIONS-1:0][SLOT_W-1:0] start_slot_q;

  always_ff @(posedge clk) begin
    key1_enable_q <= key1_enable;
    start_slot_q  <= start_slot;
  end

  assume property (@(posedge clk) !started_q ||
      ((key1_enable == key1_enable_q) && (start_slot == start_slot_q)));

  // ==========================================================================
  // PHASES
  // ==========================================================================
  typedef enum logic [1:0] {
    PHASE_INIT,
    PHASE_PLACE,
    PHASE_END,
    PHASE_DRAIN
  } phase_e;

  phase_e                   phase_q;
  logic       [INDEX_W-1:0] index_q;  // partition of the prefix result or of the end flush
  logic                     flush_room;
  logic                     end_valid;
  logic                     init_valid;
  part_init_t               init;

  // Partition p starts at line p << BASE_LSB, so a line address names its partition.
  always_comb begin
    init = '0;
    init.index = (PART_W + 1)'(index_q);
    init.data_line = line_addr_t'(index_q) << BASE_LSB;
    init.data_slot = start_slot[index_q];
  end

  assign init_valid = (phase_q == PHASE_INIT);
  assign end_valid  = (phase_q == PHASE_END) && flush_room;

  // ==========================================================================
  // BEAT STAGE
  // ==========================================================================
  logic                                            beat_valid_q;
  logic  [LANES-1:0]                               beat_remaining_q;
  logic  [LANES-1:0][     INDEX_W-1:0]             beat_partition_q;
  logic  [LANES-1:0]                               beat_mark_q;
  logic                                            mark_used_q;
  logic                                            placing;
  logic                                            beat_finish;
  logic                                            input_pop;
  logic  [LANES-1:0]                               lane_accept;
  logic  [LANES-1:0][      RANK_W-1:0]             unused_lane_rank;
  part_t [LANES-1:0]                               lane_partition;
  part_t [LANES-1:0]                               load_partition;
  logic  [LANES-1:0][  PARTITIONS-1:0]             lane_select;
  logic  [LANES-1:0][  PARTITIONS-1:0]             load_select;
  logic  [LANES-1:0][RECORD_WORDS-1:0][WORD_W-1:0] lane_words;
  logic  [LANES-1:0]                               offer_marked;

  assign placing = (phase_q == PHASE_PLACE) && beat_valid_q;
  assign beat_finish = placing && ((beat_remaining_q & ~lane_accept) == '0);
  // The first beat may load with the last prefix result, which the scatter stage forwards to
  // its lanes, so that placement starts a cycle earlier in the depth run.
  assign input_pop = ((phase_q == PHASE_PLACE) ||
                      ((phase_q == PHASE_INIT) && (index_q == INDEX_W'(PARTITIONS - PART_STEP))))
      && offer_valid && !offer_stop && (!beat_valid_q || beat_finish);

  always_comb begin
    offer_marked = '0;
    offer_marked[offer_mark_lane] = offer_mark && !mark_used_q && offer_lanes[offer_mark_lane];
  end

  // The marked record carries 1, 2 and 3 in its words and every other record carries zeros.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_partition[lane] = part_t'(beat_partition_q[lane]);
      load_partition[lane] = part_t'(offer_partition[lane]);
      lane_select[lane] = PARTITIONS'(1) << beat_partition_q[lane];
      load_select[lane] = PARTITIONS'(1) << offer_partition[lane];
      for (int word = 0; word < RECORD_WORDS; word++) begin
        lane_words[lane][word] = beat_mark_q[lane] ? WORD_W'(word + 1) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q     <= 1'b0;
      beat_remaining_q <= '0;
      beat_mark_q      <= '0;
      mark_used_q      <= 1'b0;
    end else if (input_pop) begin
      beat_valid_q     <= 1'b1;
      beat_remaining_q <= offer_lanes;
      beat_mark_q      <= offer_marked;
      mark_used_q      <= mark_used_q || (offer_marked != '0);
    end else if (beat_finish) begin
      beat_valid_q     <= 1'b0;
      beat_remaining_q <= '0;
      beat_mark_q      <= '0;
    end else if (placing) begin
      beat_remaining_q <= beat_remaining_q & ~lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (input_pop) begin
      beat_partition_q <= offer_partition;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_INIT;
      index_q <= '0;
    end else begin
      case (phase_q)
        PHASE_INIT: begin
          index_q <= index_q + INDEX_W'(PART_STEP);
          if (index_q == INDEX_W'(PARTITIONS - PART_STEP)) begin
            phase_q <= PHASE_PLACE;
          end
        end
        PHASE_PLACE: begin
          if (offer_stop && !beat_valid_q) begin
            phase_q <= PHASE_END;
          end
        end
        PHASE_END: begin
          if (end_valid) begin
            index_q <= index_q + INDEX_W'(PART_STEP);
            if (index_q == INDEX_W'(PARTITIONS - PART_STEP)) begin
              phase_q <= PHASE_DRAIN;
            end
          end
        end
        default: phase_q <= PHASE_DRAIN;
      endcase
    end
  end

  // ==========================================================================
  // UNITS
  // ==========================================================================
  logic        [BANKS-1:0][LANES-1:0] slot_full;
  logic        [LANES-1:0]            record_valid;
  record_t     [LANES-1:0]            record;
  logic        [LANES-1:0]            flush_valid;
  flush_req_t  [LANES-1:0]            flush_req;
  logic                               release_valid;
  part_t                              release_partition;
  logic                               release_half;
  logic                               wanted_valid;
  part_t                              wanted_partition;
  logic                               line_valid;
  part_line_t                         line;
  logic                               unused_inject_taken;
  part_event_t                        combine_event;
  logic                               parity_error;
  logic                               idle;
  ras_event_t  [  BANKS:0]            unused_scrub_events;

  rh_partition_scatter #(
      .PARTITIONS(PARTITIONS)
  ) u_scatter (
      .clk              (clk),
      .rst_n            (rst_n),
      .key1_enable      (key1_enable),
      .init_valid       (init_valid),
      .init             (init),
      .beat_valid       (placing),
      .lane_valid       (placing ? beat_remaining_q : '0),
      .lane_partition   (lane_partition),
      .lane_select      (lane_select),
      .load             (input_pop),
      .load_partition   (load_partition),
      .load_select      (load_select),
      .lane_words       (lane_words),
      .lane_accept      (lane_accept),
      .lane_rank        (unused_lane_rank),
      .slot_full        (slot_full),
      .flush_room       (flush_room),
      .null_room        (1'b1),
      .record_valid     (record_valid),
      .record           (record),
      .flush_valid      (flush_valid),
      .flush_req        (flush_req),
      .release_valid    (release_valid),
      .release_partition(release_partition),
      .release_half     (release_half),
      .wanted_valid     (wanted_valid),
      .wanted_partition (wanted_partition),
      .end_valid        (end_valid),
      .end_partition    (part_t'(index_q))
  );

  // With a flush queue of only four, a close would stop placement for a cycle, so it holds
  // eight, which leaves room for a whole beat of closes as the full-size queue does. The conflict
  // queues are two deep because the line-entry marks shift by one entry and need at least two.
  rh_partition_combine #(
      .PARTITIONS (PARTITIONS),
      .SLOT_DEPTH (2),
      .FLUSH_DEPTH(2 * LANES),
      .WINDOW     (WINDOW),
      .OUT_DEPTH  (2)
  ) u_combine (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (1'b0),
      .key1_enable      (key1_enable),
      .init_valid       (init_valid),
      .init             (init),
      .record_valid     (record_valid),
      .record           (record),
      .slot_full        (slot_full),
      .flush_valid      (flush_valid),
      .flush_req        (flush_req),
      .flush_room       (flush_room),
      .release_valid    (release_valid),
      .release_partition(release_partition),
      .release_half     (release_half),
      .wanted_valid     (wanted_valid),
      .wanted_partition (wanted_partition),
      .line_valid       (line_valid),
      .line_ready       (line_ready),
      .line             (line),
      .inject           ('0),
      .inject_taken     (unused_inject_taken),
      .combine_event    (combine_event),
      .parity_error     (parity_error),
      .idle             (idle),
      .scrub            ('0),
      .scrub_events     (unused_scrub_events)
  );

  // ==========================================================================
  // MARKED RECORD
  // ==========================================================================
  logic                          accept_marked;
  logic                          tracked_q;
  logic       [      LANE_W-1:0] tracked_lane_q;
  logic       [     INDEX_W-1:0] tracked_partition_q;
  logic       [      SLOT_W-1:0] tracked_slot_q;
  logic       [RECORD_WORDS-1:0] seen_q;
  line_addr_t                    first_line_q;  // line that held word 0

  assign accept_marked = (record_valid & beat_mark_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (record_valid[lane] && beat_mark_q[lane]) begin
          tracked_q           <= 1'b1;
          tracked_lane_q      <= LANE_W'(lane);
          tracked_partition_q <= record[lane].partition[INDEX_W-1:0];
          tracked_slot_q      <= record[lane].slot;
        end
      end
    end
  end

  // BANK PORTS
  // What each bank RAM is asked to do, taken from its own ports
  logic [BANKS-1:0]             ram_write;
  logic [BANKS-1:0][ ROW_W-1:0] ram_address;
  logic [BANKS-1:0][MARK_W-1:0] ram_mark;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign ram_write[bank] = u_combine.g_bank[bank].u_ram.req && u_combine.g_bank[bank].u_ram.write;
    assign ram_address[bank] = u_combine.g_bank[bank].u_ram.address;
    assign ram_mark[bank] = u_combine.g_bank[bank].u_ram.write_data[MARK_W-1:0];
  end

  // WORD STATES
  // Each word of the marked record waits in its lane's conflict queue, then in its bank, then
  // is read by the flush of its half, and the bank word is free again once rewritten.
  typedef enum logic [2:0] {
    WORD_NONE,
    WORD_QUEUED,
    WORD_STORED,
    WORD_READ,
    WORD_FREE
  } word_state_e;

  localparam int unsigned READ_STAGES = 2;  // flush issue to line assembly

  for (genvar word = 0; word < RECORD_WORDS; word++) begin : g_tracked
    word_state_e                   state_q;
    logic        [     SLOT_W-1:0] slot;
    logic        [     BANK_W-1:0] bank;
    logic        [      ROW_W-1:0] row;
    logic        [     MARK_W-1:0] mark;
    logic                          used;
    logic                          written;
    logic                          flushed;
    logic                          covered;
    logic        [READ_STAGES-1:0] read_q;

    assign slot = tracked_slot_q + SLOT_W'(word);
    assign bank = {tracked_partition_q[0], slot};
    assign row = ROW_W'(tracked_partition_q[INDEX_W-1:1]);
    assign mark = MARK_W'(word + 1);
    assign used = (word < 2) || key1_enable;
    assign written = ram_write[bank] && (ram_address[bank] == row);
    assign flushed = u_combine.issue && (u_combine.head.partition[INDEX_W-1:0] == tracked_partition_q)
        && (u_combine.head.half == slot[SLOT_W-1]);
    assign covered = (slot[WORD_INDEX_W-1:0] >= u_combine.head.first) &&
        (slot[WORD_INDEX_W-1:0] <= u_combine.head.last);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= WORD_NONE;
        read_q  <= '0;
      end else begin
        read_q <= {read_q[READ_STAGES-2:0], 1'b0};
        case (state_q)
          WORD_NONE: begin
            if (accept_marked && used) begin
              state_q <= WORD_QUEUED;
            end
          end
          WORD_QUEUED: begin
            if (written) begin
              state_q <= WORD_STORED;
            end
          end
          WORD_STORED: begin
            if (flushed) begin
              state_q   <= WORD_READ;
              read_q[0] <= 1'b1;
            end
          end
          WORD_READ: begin
            if (written) begin
              state_q <= WORD_FREE;
            end
          end
          default: state_q <= WORD_FREE;
        endcase
      end
    end

    // Waiting words sit at the head of their lane's queue. A second entry ahead of the word
    // would need more cycles than the depth run has, and this check would report it.
    a_word_queued :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_QUEUED) ||
        ((u_combine.count_q[bank][tracked_lane_q] != '0) &&
         (u_combine.entry_q[bank][tracked_lane_q][0].row == row) &&
         (u_combine.entry_q[bank][tracked_lane_q][0].data[MARK_W-1:0] == mark)));

    a_word_written_marked :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_QUEUED) || !written ||
        (ram_mark[bank] == mark));

    // Nothing overwrites a stored word before its flush has read it
    a_word_kept :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_STORED) || !written);

    // The flush of the word's half comes after the word is stored, and reads it
    a_flush_after_write :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_QUEUED) || !flushed);

    a_flush_covers :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_STORED) || !flushed || covered);

    // A second flush of the half before the word is rewritten would send it twice
    a_flush_once :
    assert property (@(posedge clk) !rst_n || (state_q != WORD_READ) || !flushed || !covered);

    a_word_read :
    assert property (@(posedge clk) !rst_n || !read_q[READ_STAGES-1] ||
        (u_combine.out_push &&
         (u_combine.out_line.data[slot[WORD_INDEX_W-1:0]*WORD_W+:MARK_W] == mark)));
  end

  // LINES ASSEMBLED
  // Lines are checked as they enter the output queue, a plain FIFO, so that a line is checked
  // within the depth run.
  part_line_t                                out_line;
  logic                                      out_push;
  logic       [  LINE_WORDS-1:0]             line_marked;
  logic       [  LINE_WORDS-1:0][MARK_W-1:0] line_mark;
  logic       [RECORD_WORDS-1:0]             leaving;
  logic                                      first_here;
  line_addr_t                                first_line;

  assign out_line = u_combine.out_line;
  assign out_push = u_combine.out_push;

  always_comb begin
    leaving = '0;
    for (int word = 0; word < LINE_WORDS; word++) begin
      line_mark[word]   = out_line.data[word*WORD_W+:MARK_W];
      line_marked[word] = out_push && out_line.strobe[word*WORD_BYTES] && (line_mark[word] != '0);
      if (line_marked[word]) begin
        leaving[line_mark[word]-1] = 1'b1;
      end
    end
    first_here = leaving[0];
    first_line = first_here ? out_line.line : first_line_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | leaving;
    end
  end

  always_ff @(posedge clk) begin
    if (first_here) begin
      first_line_q <= out_line.line;
    end
  end

  logic unused_outputs;
  assign unused_outputs = line_valid ^ (^line) ^ idle;

  // ==========================================================================
  // LINE CHECKS
  // ==========================================================================
  for (genvar word = 0; word < LINE_WORDS; word++) begin : g_word
    logic       [    MARK_W-1:0] mark;
    logic       [    SLOT_W-1:0] expected_slot;
    logic       [WORD_INDEX_W:0] reach;  // from word 0 of the first word's line
    line_addr_t                  expected_line;

    assign mark = line_mark[word];
    assign expected_slot = tracked_slot_q + SLOT_W'(mark - 1'b1);
    assign reach = (WORD_INDEX_W + 1)'(tracked_slot_q[WORD_INDEX_W-1:0]) +
        (WORD_INDEX_W + 1)'(mark - 1'b1);
    assign expected_line = first_line + LINE_ADDR_W'(reach[WORD_INDEX_W]);

    // Every marked word leaves once, in its own partition's line at its own word
    a_marked_placed :
    assert property (@(posedge clk) !rst_n || !line_marked[word] ||
        (tracked_q && (mark <= (key1_enable ? MARK_W'(3) : MARK_W'(2))) &&
         (out_line.line[BASE_LSB+:INDEX_W] == tracked_partition_q) &&
         (out_line.line[LINE_ADDR_W-1:BASE_LSB+INDEX_W] == '0) &&
         (WORD_INDEX_W'(word) == expected_slot[WORD_INDEX_W-1:0])));

    a_marked_once :
    assert property (@(posedge clk) !rst_n || !line_marked[word] || !seen_q[mark-1]);

    // A word past the end of its line goes in the partition's next line
    a_marked_line :
    assert property (@(posedge clk) !rst_n || !line_marked[word] || (mark == MARK_W'(1)) ||
        ((seen_q[0] || first_here) && (out_line.line == expected_line)));
  end

  // No two words of one line carry the same mark
  a_one_marked_each :
  assert property (@(posedge clk) !rst_n || ($countones(line_marked) == $countones(leaving)));

  a_no_errors :
  assert property (@(posedge clk) !rst_n || (!parity_error && !combine_event.valid));

  // The oldest flush and the flushes behind one of their own partition are
  // registered from the next flags, ages and matches, and must be those that
  // the present ones name
  logic [WINDOW-1:0] window_oldest;
  logic [WINDOW-1:0] window_behind;

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_oldest[slot] = u_combine.window_valid_q[slot];
      window_behind[slot] = 1'b0;
      for (int other = 0; other < WINDOW; other++) begin
        if ((other != slot) && u_combine.window_valid_q[other] &&
            u_combine.older_q[other][slot]) begin
          window_oldest[slot] = 1'b0;
          if (u_combine.same_q[other][slot]) begin
            window_behind[slot] = 1'b1;
          end
        end
      end
    end
  end

  a_oldest_registered :
  assert property (@(posedge clk) !rst_n || (u_combine.window_lead_q == window_oldest));

  a_behind_registered :
  assert property (@(posedge clk) !rst_n ||
      ((u_combine.window_behind_q & u_combine.window_valid_q) ==
       (window_behind & u_combine.window_valid_q)));

  // Reachability of an assembled line with the marked record
  c_marked_assembled :
  cover property (@(posedge clk) rst_n && (leaving != '0));

endmodule
