// Per-partition write-combining buffer in banked single-port RAM, and its line flushes.
module rh_partition_combine
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned PARTITIONS  = 256,
    parameter  int unsigned SLOT_DEPTH  = 3,                  // conflict queue per bank and lane
    parameter  int unsigned FLUSH_DEPTH = 32,
    parameter  int unsigned WINDOW      = 4,                  // flushes that may leave out of order
    parameter  int unsigned OUT_DEPTH   = 8,
    localparam int unsigned INDEX_W     = $clog2(PARTITIONS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               flush,
    input  logic                               key1_enable,
    input  logic                               init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Each consumer takes its own fields of the prefix result.
    input  part_init_t                         init,
    // verilator lint_on UNUSEDSIGNAL
    // Records and closed lines from the scatter stage
    input  logic        [LANES-1:0]            record_valid,
    input  record_t     [LANES-1:0]            record,
    output logic        [BANKS-1:0][LANES-1:0] slot_full,
    input  logic        [LANES-1:0]            flush_valid,
    input  flush_req_t  [LANES-1:0]            flush_req,
    output logic                               flush_room,
    output logic                               release_valid,
    output part_t                              release_partition,
    output logic                               release_half,
    input  logic                               wanted_valid,
    input  part_t                              wanted_partition,
    // Lines out
    output logic                               line_valid,
    input  logic                               line_ready,
    output part_line_t                         line,
    // Errors and state
    input  ras_inject_t                        inject,
    output logic                               inject_taken,
    output part_event_t                        combine_event,
    output logic        [      2:0]            parity_error,       // flush, lane and output queues
    output logic                               idle,
    input  ras_scrub_t                         scrub,
    output ras_event_t  [  BANKS:0]            scrub_events        // banks, then the line table
);

  localparam int unsigned ROWS = PARTITIONS / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DEPTH_W = $clog2(SLOT_DEPTH + 1);
  localparam int unsigned BANK_GROUPS = BANKS / LINE_WORDS;  // partition bit 0 and half

  if (SLOT_DEPTH < 2) begin : g_bad_slot_depth
    $error("rh_partition_combine: SLOT_DEPTH must be at least 2");
  end

  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [WORD_W-1:0] data;
  } slot_entry_t;

  // Buffer line as it waits for the output, with its word range
  typedef struct packed {
    line_addr_t              line;
    logic [WORD_INDEX_W-1:0] first;
    logic [WORD_INDEX_W-1:0] last;
    line_t                   data;
  } data_line_t;

  // ==========================================================================
  // STEERING
  // ==========================================================================
  // A lane's words are rotated onto the buffer slots once, and the two banks
  // of a slot (partition bit 0) share the result.
  logic        [LANES-1:0][       ROW_W-1:0]             lane_row;
  logic        [LANES-1:0][RECORD_WORDS-1:0]             word_parity;
  logic        [LANES-1:0][BUFFER_WORDS-1:0]             slot_hit;
  logic        [LANES-1:0][BUFFER_WORDS-1:0][WORD_W-1:0] slot_data;
  logic        [LANES-1:0][BUFFER_WORDS-1:0]             slot_parity;
  logic        [BANKS-1:0][       LANES-1:0]             push;
  slot_entry_t [BANKS-1:0][       LANES-1:0]             push_entry;
  logic        [BANKS-1:0][       LANES-1:0]             push_parity;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_row[lane] = ROW_W'(record[lane].partition[INDEX_W-1:1]);
      for (int word = 0; word < RECORD_WORDS; word++) begin
        word_parity[lane][word] = ^{lane_row[lane], record[lane].words[word]};
      end
      for (int slot = 0; slot < BUFFER_WORDS; slot++) begin
        logic [SLOT_W-1:0] offset;
        offset = SLOT_W'(slot) - record[lane].slot;
        slot_hit[lane][slot] = record_valid[lane] &&
            ((offset < SLOT_W'(2)) || (key1_enable && (offset == SLOT_W'(2))));
        slot_data[lane][slot] = offset[1] ? record[lane].words[2] :
            offset[0] ? record[lane].words[1] : record[lane].words[0];
        slot_parity[lane][slot] = offset[1] ? word_parity[lane][2] :
            offset[0] ? word_parity[lane][1] : word_parity[lane][0];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        push[bank][lane] = slot_hit[lane][bank%BUFFER_WORDS] &&
            (record[lane].partition[0] == 1'(bank / BUFFER_WORDS));
        push_entry[bank][lane].row = lane_row[lane];
        push_entry[bank][lane].data = slot_data[lane][bank%BUFFER_WORDS];
        push_parity[bank][lane] = slot_parity[lane][bank%BUFFER_WORDS];
      end
    end
  end

  // ==========================================================================
  // FLUSH QUEUE
  // ==========================================================================
  logic                                   queue_valid;
  flush_req_t                             queue_head;
  logic                                   queue_pop;
  logic                                   flush_parity_error;
  logic       [$clog2(FLUSH_DEPTH+1)-1:0] unused_flush_count;

  rh_partition_queue #(
      .WIDTH ($bits(flush_req_t)),
      .DEPTH (FLUSH_DEPTH),
      .PUSHES(LANES)
  ) u_flush_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (flush_valid),
      .push_data   (flush_req),
      .room        (flush_room),
      .pop_valid   (queue_valid),
      .pop_ready   (queue_pop),
      .pop_data    (queue_head),
      .count       (unused_flush_count),
      .parity_error(flush_parity_error)
  );

  // ==========================================================================
  // FLUSH WINDOW
  // ==========================================================================
  // The oldest flushes wait in a small window, and any of them whose words
  // are all written may go, so one line held up by a bank conflict does not
  // stall the others. Flushes of one partition still leave in order.
  logic       [WINDOW-1:0]             window_valid_q;
  flush_req_t [WINDOW-1:0]             window_q;
  logic       [WINDOW-1:0][WINDOW-1:0] older_q;  // [i][j]: entry i came before entry j
  logic       [WINDOW-1:0][WINDOW-1:0] same_q;  // [i][j]: entries i and j share a partition
  logic       [WINDOW-1:0]             wanted_q;  // the entry's partition was wanted last cycle
  logic       [WINDOW-1:0]             window_load;
  logic       [WINDOW-1:0]             window_ready;
  logic       [WINDOW-1:0]             window_pick;
  logic       [WINDOW-1:0]             window_lead_q;  // the oldest entry
  logic       [WINDOW-1:0]             window_lead_next;
  logic       [WINDOW-1:0]             window_behind_q;  // an older entry has the partition
  logic       [WINDOW-1:0]             window_behind_next;
  logic       [WINDOW-1:0]             window_valid_next;
  logic       [WINDOW-1:0]             urgent;
  logic       [WINDOW-1:0]             window_waits;
  logic       [WINDOW-1:0][ ROW_W-1:0] window_row;
  logic       [WINDOW-1:0][BANK_GROUPS-1:0] window_group;  // bank group holding the entry's half
  flush_req_t                          head;
  logic                                head_valid;
  logic                                issue;
  logic       [ ROW_W-1:0]             head_row;
  logic       [ BANKS-1:0]             head_bank;
  logic       [BANK_GROUPS-1:0]        head_group;

  always_comb begin
    logic found;
    found = 1'b0;
    window_load = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (!window_valid_q[slot] && !found) begin
        window_load[slot] = queue_valid;
        found = 1'b1;
      end
    end
  end

  assign queue_pop = |window_load;

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_row[slot] = ROW_W'(window_q[slot].partition[INDEX_W-1:1]);
      for (int group = 0; group < BANK_GROUPS; group++) begin
        window_group[slot][group] = window_valid_q[slot] &&
            (2'(group) == {window_q[slot].partition[0], window_q[slot].half});
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_ready[slot] = window_valid_q[slot] && !window_waits[slot] && !window_behind_q[slot];
    end
    // A flush that a waiting row needs goes first, then the oldest ready one.
    urgent = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      urgent[slot] = window_ready[slot] && wanted_q[slot];
    end
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_pick[slot] = (urgent != '0) ? urgent[slot] : window_ready[slot];
      for (int other = 0; other < WINDOW; other++) begin
        if ((other != slot) && older_q[other][slot] &&
            ((urgent != '0) ? urgent[other] : window_ready[other])) begin
          window_pick[slot] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_valid = |window_pick;
    head = '0;
    head_row = '0;
    head_group = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (window_pick[slot]) begin
        head |= window_q[slot];
        head_row |= window_row[slot];
        head_group |= window_group[slot];
      end
    end
    // The pick drives the four groups, and each group its eight banks
    for (int bank = 0; bank < BANKS; bank++) begin
      head_bank[bank] = head_group[bank>>WORD_INDEX_W];
    end
  end

  // OLDEST AND BEHIND
  // The oldest entry, and whether an older entry holds the same partition,
  // are registered from the next valid flags, ages and partition matches,
  // which keeps them off the pick and the oldest's fan-out to the grants.
  always_comb begin
    window_valid_next = flush ? '0 : ((window_valid_q & ~(issue ? window_pick : '0)) | window_load);
    for (int slot = 0; slot < WINDOW; slot++) begin
      window_lead_next[slot] = window_valid_next[slot];
      window_behind_next[slot] = 1'b0;
      for (int other = 0; other < WINDOW; other++) begin
        logic older_next;
        logic same_next;
        if (window_load[slot]) begin
          older_next = window_valid_q[other];
          same_next  = window_q[other].partition == queue_head.partition;
        end else if (window_load[other]) begin
          older_next = 1'b0;
          same_next  = 1'b0;
        end else begin
          older_next = older_q[other][slot];
          same_next  = same_q[other][slot];
        end
        if ((other != slot) && window_valid_next[other] && older_next) begin
          window_lead_next[slot] = 1'b0;
          if (same_next) begin
            window_behind_next[slot] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q  <= '0;
      window_lead_q   <= '0;
      window_behind_q <= '0;
    end else begin
      window_valid_q  <= window_valid_next;
      window_lead_q   <= window_lead_next;
      window_behind_q <= window_behind_next;
    end
  end

  // The partition compares are made as entries load, and the wanted match a
  // cycle early, which keeps them off the pick and the bank read after it. A
  // flush wanted a cycle late still goes ahead of those ready with it.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (window_load[slot]) begin
        window_q[slot] <= queue_head;
        for (int other = 0; other < WINDOW; other++) begin
          older_q[slot][other] <= 1'b0;
          older_q[other][slot] <= (other != slot) && window_valid_q[other];
          same_q[slot][other]  <= (other != slot) &&
              (window_q[other].partition == queue_head.partition);
          same_q[other][slot]  <= (other != slot) &&
              (window_q[other].partition == queue_head.partition);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_q <= '0;
    end else begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        wanted_q[slot] <= wanted_valid && (wanted_partition ==
            (window_load[slot] ? queue_head.partition : window_q[slot].partition));
      end
    end
  end

  // ==========================================================================
  // CONFLICT QUEUES
  // ==========================================================================
  // Every bank has one short queue per lane. Entry 0 is the head.
  slot_entry_t [BANKS-1:0][LANES-1:0][SLOT_DEPTH-1:0] entry_q;
  logic        [BANKS-1:0][LANES-1:0][SLOT_DEPTH-1:0] entry_parity_q;
  logic        [BANKS-1:0][LANES-1:0][   DEPTH_W-1:0] count_q;
  logic        [BANKS-1:0][LANES-1:0]                 grant;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        slot_full[bank][lane] = count_q[bank][lane] == DEPTH_W'(SLOT_DEPTH);
      end
    end
  end

  // LINE ENTRIES
  // A line takes no more words once its flush is queued, so the queue
  // entries that hold its words are marked as the flush enters the window,
  // and the marks then follow the queues as they drain.
  logic [WINDOW-1:0][BANKS-1:0][     LANES-1:0][SLOT_DEPTH-1:0] line_entry_q;
  logic [ BANKS-1:0][LANES-1:0][SLOT_DEPTH-1:0]                 load_entry;
  logic [ BANKS-1:0][LANES-1:0]                                 lead_entry;
  logic [WINDOW-1:0]                                            waits_q;
  logic [WINDOW-1:0]                                            waits_next;

  always_comb begin
    logic [ROW_W-1:0] load_row;
    load_row = ROW_W'(queue_head.partition[INDEX_W-1:1]);
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SLOT_DEPTH:0] match;
        match = '0;
        for (int depth = 0; depth < SLOT_DEPTH; depth++) begin
          match[depth] = (DEPTH_W'(depth) < count_q[bank][lane]) &&
              (2'(bank >> WORD_INDEX_W) == {queue_head.partition[0], queue_head.half}) &&
              (entry_q[bank][lane][depth].row == load_row);
        end
        load_entry[bank][lane] = grant[bank][lane] ? match[SLOT_DEPTH:1] : match[SLOT_DEPTH-1:0];
      end
    end
  end

  // Whether a flush still waits for a word is registered from the next marks,
  // which keeps the OR over every queue entry off the pick. Only a mark in
  // entry 0 can clear, so the grants enter the OR one level from its end.
  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      waits_next[slot] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [SLOT_DEPTH-1:0] marks;
          marks = window_load[slot] ? load_entry[bank][lane] : line_entry_q[slot][bank][lane];
          if (window_load[slot] || !grant[bank][lane]) begin
            waits_next[slot] |= |marks;
          end else begin
            waits_next[slot] |= |marks[SLOT_DEPTH-1:1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits_q <= '0;
    end else if (flush) begin
      waits_q <= '0;
    end else begin
      waits_q <= waits_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_entry_q <= '0;
    end else if (flush) begin
      line_entry_q <= '0;
    end else begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (window_load[slot]) begin
              line_entry_q[slot][bank][lane] <= load_entry[bank][lane];
            end else if (grant[bank][lane]) begin
              line_entry_q[slot][bank][lane] <= {
                1'b0, line_entry_q[slot][bank][lane][SLOT_DEPTH-1:1]
              };
            end
          end
        end
      end
    end
  end

  always_comb begin
    window_waits = waits_q;
    lead_entry   = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lead_entry[bank][lane] |= window_lead_q[slot] && line_entry_q[slot][bank][lane][0];
        end
      end
    end
  end

  // ==========================================================================
  // FLUSH ISSUE
  // ==========================================================================
  typedef struct packed {
    logic                    valid;
    logic                    bank_select;  // partition bit 0
    logic                    half;
    logic [WORD_INDEX_W-1:0] first;
    logic [WORD_INDEX_W-1:0] last;
    part_t                   partition;
  } read_stage_t;

  read_stage_t                   read_1_q;
  read_stage_t                   read_2_q;
  logic                          out_room;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic                          stop_q;

  assign out_room = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_1_q.valid) +
      (OUT_COUNT_W + 1)'(read_2_q.valid) < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign issue = head_valid && out_room && !stop_q;

  assign release_valid = issue;
  assign release_partition = head.partition;
  assign release_half = head.half;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  logic        [BANKS-1:0]             bank_write;
  logic        [BANKS-1:0][ ROW_W-1:0] bank_write_row;
  logic        [BANKS-1:0][WORD_W-1:0] bank_write_data;
  logic        [BANKS-1:0]             bank_write_parity;
  logic        [BANKS-1:0]             bank_parity_bad_q;
  logic        [BANKS-1:0]             bank_read_valid;
  logic        [BANKS-1:0][WORD_W-1:0] bank_read_data;
  logic        [BANKS-1:0]             bank_correctable;
  logic        [BANKS-1:0]             bank_uncorrectable;
  ras_inject_t [BANKS-1:0]             bank_inject;
  logic        [BANKS-1:0]             bank_inject_taken;
  logic        [BANKS-1:0][LANE_W-1:0] turn_q;

  // One head per bank is written when the flush does not read the bank. A
  // word of the oldest waiting flush line goes first, then the lanes take turns.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic found;
      logic assist;
      grant[bank] = '0;
      found = 1'b0;
      assist = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lead_entry[bank][lane] && !assist) begin
          grant[bank][lane] = 1'b1;
          assist = 1'b1;
        end
      end
      for (int step = 0; step < LANES; step++) begin
        logic [LANE_W-1:0] lane;
        lane = turn_q[bank] + LANE_W'(step);
        if (!assist && !found && (count_q[bank][lane] != '0)) begin
          grant[bank][lane] = 1'b1;
          found = 1'b1;
        end
      end
      if ((issue && head_bank[bank]) || stop_q) begin
        grant[bank] = '0;
      end
      bank_write[bank] = |grant[bank];
      bank_write_row[bank] = '0;
      bank_write_data[bank] = '0;
      bank_write_parity[bank] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        bank_write_row[bank] |= grant[bank][lane] ? entry_q[bank][lane][0].row : '0;
        bank_write_data[bank] |= grant[bank][lane] ? entry_q[bank][lane][0].data : '0;
        bank_write_parity[bank] |= grant[bank][lane] && entry_parity_q[bank][lane][0];
      end
    end
  end

  // An injected error goes to the lowest bank written in its cycle.
  always_comb begin
    logic given;
    given = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_inject[bank] = '0;
      if (bank_write[bank] && !given) begin
        bank_inject[bank] = inject;
        given = 1'b1;
      end
    end
  end

  // Only a written bank takes the flip, so the flag needs no bank priority. A
  // bank with a queued word writes unless the flush reads its group, and a
  // pick implies a head, so the flag is worked out per group from flops and
  // the pick, away from the grants.
  logic [BANK_GROUPS-1:0] group_queued;
  logic                   any_write;
  logic                   unused_bank_inject_taken;

  always_comb begin
    group_queued = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ((count_q[bank][lane] != '0) || lead_entry[bank][lane]) begin
          group_queued[bank>>WORD_INDEX_W] = 1'b1;
        end
      end
    end
    any_write = !stop_q && ((group_queued & ~(out_room ? head_group : '0)) != '0);
  end

  assign inject_taken = (inject.single_bit || inject.double_bit) && any_write;
  assign unused_bank_inject_taken = ^bank_inject_taken;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                   read;
    logic       [ROW_W-1:0] address;

    ras_event_t             scrub_event;

    assign read = issue && head_bank[bank];
    assign address = read ? head_row : bank_write_row[bank];

    rh_ram_1rw #(
        .DATA_W(WORD_W),
        .DEPTH (ROWS),
        .MEMORY(MEM_PARTITION)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .req               (read || bank_write[bank]),
        .write             (!read),
        .address           (address),
        .write_data        (bank_write_data[bank]),
        .inject            (bank_inject[bank]),
        .inject_taken      (bank_inject_taken[bank]),
        .scrub             (scrub),
        .scrub_event       (scrub_event),
        .read_valid        (bank_read_valid[bank]),
        .read_data         (bank_read_data[bank]),
        .read_correctable  (bank_correctable[bank]),
        .read_uncorrectable(bank_uncorrectable[bank])
    );

    always_comb begin
      scrub_events[bank] = scrub_event;
      scrub_events[bank].address = 24'({BANK_W'(bank), scrub_event.address[ROW_W-1:0]});
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic               pop;
      logic [DEPTH_W-1:0] after_pop;

      assign pop = grant[bank][lane];
      assign after_pop = count_q[bank][lane] - DEPTH_W'(pop);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[bank][lane] <= '0;
        end else if (flush) begin
          count_q[bank][lane] <= '0;
        end else begin
          count_q[bank][lane] <= after_pop + DEPTH_W'(push[bank][lane]);
        end
      end

      for (genvar depth = 0; depth < SLOT_DEPTH; depth++) begin : g_depth
        // The count is compared before the pop selects, to keep the
        // subtract off the grant
        logic lands;

        assign lands = pop ? (count_q[bank][lane] == DEPTH_W'(depth + 1)) :
            (count_q[bank][lane] == DEPTH_W'(depth));

        always_ff @(posedge clk) begin
          if (push[bank][lane] && lands) begin
            entry_q[bank][lane][depth] <= push_entry[bank][lane];
            entry_parity_q[bank][lane][depth] <= push_parity[bank][lane];
          end else if (pop && (depth + 1 < SLOT_DEPTH)) begin
            entry_q[bank][lane][depth] <= entry_q[bank][lane][(depth+1)%SLOT_DEPTH];
            entry_parity_q[bank][lane][depth] <= entry_parity_q[bank][lane][(depth+1)%SLOT_DEPTH];
          end
        end
      end
    end
  end

  // The word written to a bank has its parity checked a cycle later, which
  // keeps the check off the stop path. A flush that reads the word pushes its
  // line after stop_q is set, so the line is still dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_parity_bad_q <= '0;
    end else if (flush) begin
      bank_parity_bad_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_parity_bad_q[bank] <= bank_write[bank] &&
            (^{bank_write_parity[bank], bank_write_row[bank], bank_write_data[bank]});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (grant[bank][lane]) begin
            turn_q[bank] <= LANE_W'(lane) + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // LINE ADDRESSES
  // ==========================================================================
  logic                           address_valid;
  line_addr_t                     address_line;
  logic                           address_correctable;
  logic                           address_uncorrectable;

  // Data lines take their first word from the scatter stage
  logic       [LINE_OFFSET_W-1:0] unused_address_first;

  rh_partition_line_table #(
      .PARTITIONS(PARTITIONS)
  ) u_line_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .init_valid          (init_valid && !init.last),
      .init_index          (init.index[INDEX_W-1:0]),
      .init_line           (init.data_line),
      .init_first          ('0),
      .lookup_valid        (issue),
      .lookup_index        (head.partition[INDEX_W-1:0]),
      .lookup_advance      (head.advance),
      .result_valid        (address_valid),
      .result_line         (address_line),
      .result_first        (unused_address_first),
      .result_correctable  (address_correctable),
      .result_uncorrectable(address_uncorrectable),
      .scrub               (scrub),
      .scrub_event         (scrub_events[BANKS])
  );

  // ==========================================================================
  // LINE ASSEMBLY
  // ==========================================================================
  logic                    out_push;
  data_line_t              out_line;
  data_line_t              out_head;
  logic                    read_uncorrectable;
  logic                    read_correctable;
  logic                    unused_out_room;
  logic                    out_parity_error;
  logic       [BANK_W-1:0] error_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else if (flush) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else begin
      read_1_q.valid       <= issue;
      read_1_q.bank_select <= head.partition[0];
      read_1_q.half        <= head.half;
      read_1_q.first       <= head.first;
      read_1_q.last        <= head.last;
      read_1_q.partition   <= head.partition;
      read_2_q             <= read_1_q;
    end
  end

  always_comb begin
    read_correctable = address_correctable;
    read_uncorrectable = address_uncorrectable;
    error_bank = '0;
    out_line.line = address_line;
    out_line.first = read_2_q.first;
    out_line.last = read_2_q.last;
    for (int word = 0; word < LINE_WORDS; word++) begin
      logic [BANK_W-1:0] bank;
      logic [WORD_W-1:0] data;
      logic              correctable;
      logic              uncorrectable;
      bank = {read_2_q.bank_select, read_2_q.half, WORD_INDEX_W'(word)};
      data = '0;
      correctable = 1'b0;
      uncorrectable = 1'b0;
      // Only the four banks of this word position can hold it
      for (int group = 0; group < BANKS / LINE_WORDS; group++) begin
        if ({read_2_q.bank_select, read_2_q.half} == 2'(group)) begin
          data = bank_read_data[group*LINE_WORDS+word];
          correctable = bank_correctable[group*LINE_WORDS+word];
          uncorrectable = bank_uncorrectable[group*LINE_WORDS+word];
        end
      end
      out_line.data[word*WORD_W+:WORD_W] = data;
      // Words outside the strobes may never have been written in this job.
      if ((WORD_INDEX_W'(word) >= read_2_q.first) && (WORD_INDEX_W'(word) <= read_2_q.last)) begin
        if (correctable || uncorrectable) begin
          error_bank = bank;
        end
        read_correctable   = read_correctable || correctable;
        read_uncorrectable = read_uncorrectable || uncorrectable;
      end
    end
  end

  // A line with an uncorrectable word is dropped and the job fails.
  assign out_push = read_2_q.valid && !read_uncorrectable && !stop_q;

  rh_partition_queue #(
      .WIDTH ($bits(data_line_t)),
      .DEPTH (OUT_DEPTH),
      .PUSHES(1)
  ) u_out_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (out_push),
      .push_data   (out_line),
      .room        (unused_out_room),
      .pop_valid   (line_valid),
      .pop_ready   (line_ready),
      .pop_data    (out_head),
      .count       (out_count),
      .parity_error(out_parity_error)
  );

  always_comb begin
    line.line   = out_head.line;
    line.data   = out_head.data;
    line.strobe = word_strobe(out_head.first, out_head.last);
  end

  // ==========================================================================
  // ERRORS AND STATE
  // ==========================================================================
  always_comb begin
    combine_event = '0;
    combine_event.address = RAS_ADDRESS_W'({read_2_q.partition, read_2_q.half, error_bank});
    if (read_2_q.valid && read_uncorrectable) begin
      combine_event.valid = 1'b1;
      combine_event.kind  = RAS_UNCORRECTABLE;
    end else if (read_2_q.valid && read_correctable) begin
      combine_event.valid = 1'b1;
      combine_event.kind  = RAS_CORRECTABLE;
    end
  end

  assign parity_error = {out_parity_error, |bank_parity_bad_q, flush_parity_error};

  // After an uncorrectable word nothing more is read or written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (flush) begin
      stop_q <= 1'b0;
    end else if ((read_2_q.valid && read_uncorrectable) || (|parity_error)) begin
      stop_q <= 1'b1;
    end
  end

  logic unused_read;
  assign unused_read = (^bank_read_valid) ^ address_valid;

  always_comb begin
    idle = !queue_valid && !(|window_valid_q) && !read_1_q.valid && !read_2_q.valid && !line_valid;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (count_q[bank][lane] != '0) begin
          idle = 1'b0;
        end
      end
    end
  end

endmodule
