// Unit testbench of the sort unit with decoder, read engine and write engine models.
module tb;

  import rh_pkg::*;

  localparam longint unsigned OUTPUT0_BASE = 64'h0000_1000_0000;
  localparam longint unsigned OUTPUT2_BASE = 64'h0000_2000_0000;
  localparam longint unsigned SCRATCH_BASE = 64'h0000_3000_0000;

  // Moves output 0 and scratch off their 4 KB alignment (+base_offset=bytes)
  longint unsigned base_offset = 0;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned BUSY_HOLD = 40;  // cycles a write stays unacknowledged

  typedef struct {
    bit              key0_null;
    bit              key1_null;
    longint unsigned key0;
    longint unsigned key1;
    longint unsigned rowid;
  } row_s;

  typedef logic [193:0] order_t;  // sort order of the specification

  // ==========================================================================
  // OPTIONS
  // ==========================================================================
  string test_name;
  int unsigned seed;
  int unsigned rows_a;
  int unsigned rows_b;
  int unsigned latency;
  int unsigned latency_spread;  // each burst waits up to this many cycles more
  int unsigned null_percent;
  int unsigned stall_percent;
  int unsigned abort_at;
  bit two_keys;
  bit page_input;
  bit page_input_b;
  bit output_nulls;
  bit scratch_short;
  bit measure_rate;
  bit inject_single;
  bit inject_double;
  bit decoder_poison;
  bit measure_reread;
  bit inject_group;
  int damage_side;  // side whose sorted run is damaged before the join pass, else -1
  string flip_queue;  // record queue that takes one flipped bit in the first job, else ""
  string pattern;
  string join_name;
  real min_rate;
  longint unsigned watchdog;
  int unsigned group_rows;  // patterns group and near: side B rows of the repeated key
  int unsigned probe_rows;  // patterns group and near: side A rows of the repeated key

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                                  job_valid = 1'b0;
  logic                                  job_ready;
  unit_job_t                             job = '0;
  logic                                  abort = 1'b0;
  logic                                  done_valid;
  unit_done_t                            done;
  logic                                  dec_cmd_valid;
  logic                                  dec_cmd_ready;
  dec_cmd_t                              dec_cmd;
  logic                                  dec_done_valid = 1'b0;
  unit_done_t                            dec_done = '0;
  logic                                  row_valid = 1'b0;
  logic                                  row_ready;
  row_beat_t                             row_beat = '0;
  logic        [NUM_LEAVES-1:0]          rd_cmd_valid;
  logic        [NUM_LEAVES-1:0]          rd_cmd_ready;
  rd_cmd_t     [NUM_LEAVES-1:0]          rd_cmd;
  logic                                  rd_data_valid = 1'b0;
  rd_data_t                              rd_data = '0;
  logic        [NUM_LEAVES-1:0]          rd_ready;
  logic        [NUM_WR_STREAMS-1:0]      wr_open_valid;
  logic        [NUM_WR_STREAMS-1:0]      wr_open_ready = '0;
  wr_open_t    [NUM_WR_STREAMS-1:0]      wr_open;
  logic        [NUM_WR_STREAMS-1:0]      wr_valid;
  logic        [NUM_WR_STREAMS-1:0]      wr_ready = '0;
  wr_bytes_t   [NUM_WR_STREAMS-1:0]      wr_bytes;
  logic        [NUM_JOB_TAGS-1:0]        wr_job_busy;
  ras_report_t                           ras_report;
  ras_event_t                            ras_event;

  assign ras_event = ras_report.first;
  ras_inject_t                           ras_inject = '0;
  logic                                  ras_inject_taken;
  ras_inject_t                           ras_inject_group = '0;
  logic                                  ras_inject_taken_group;
  logic                                  join_active;

  rh_sort_unit u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_sort_job_valid   (job_valid),
      .sort_seq_job_ready   (job_ready),
      .seq_sort_job         (job),
      .seq_sort_abort       (abort),
      .sort_seq_done_valid  (done_valid),
      .sort_seq_done        (done),
      .sort_dec_cmd_valid   (dec_cmd_valid),
      .dec_sort_cmd_ready   (dec_cmd_ready),
      .sort_dec_cmd         (dec_cmd),
      .dec_sort_done_valid  (dec_done_valid),
      .dec_sort_done        (dec_done),
      .row_sort_valid       (row_valid),
      .sort_row_ready       (row_ready),
      .row_sort_beat        (row_beat),
      .sort_rd_cmd_valid    (rd_cmd_valid),
      .rd_sort_cmd_ready    (rd_cmd_ready),
      .sort_rd_cmd          (rd_cmd),
      .rd_sort_data_valid   (rd_data_valid),
      .rd_sort_data         (rd_data),
      .sort_rd_ready        (rd_ready),
      .sort_wr_open_valid   (wr_open_valid),
      .wr_sort_open_ready   (wr_open_ready),
      .sort_wr_open         (wr_open),
      .sort_wr_valid        (wr_valid),
      .wr_sort_ready        (wr_ready),
      .sort_wr_bytes        (wr_bytes),
      .wr_sort_job_busy     (wr_job_busy),
      .sort_ras_report      (ras_report),
      .ras_sort_inject      (ras_inject),
      .sort_ras_inject_taken(ras_inject_taken),
      .ras_sort_inject_group(ras_inject_group),
      .sort_ras_inject_taken_group(ras_inject_taken_group),
      .ras_sort_inject_tree('0),
      .sort_ras_inject_taken_tree(),
      .sort_rcv_join_active (join_active),
      .ras_sort_scrub       ('0)
  );

  // ==========================================================================
  // BENCH STATE
  // ==========================================================================
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  row_s side_rows[2][$];
  byte unsigned memory[longint unsigned];
  job_tag_t current_job = '0;
  bit aborting = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : ($urandom % limit);
  endfunction

  task automatic fail(input string message);
    /*verilator no_inline_task*/
    errors++;
    $display("ERROR (cycle %0d): %s", cycle, message);
  endtask

  // ==========================================================================
  // DECODER MODEL
  // ==========================================================================
  // Plays the side's rows after each command, up to eight a beat, with short
  // beats and idle cycles mixed in, then answers with its done.
  logic dec_busy = 1'b0;
  int unsigned dec_side = 0;
  int unsigned dec_next = 0;
  int unsigned dec_done_delay = 0;
  bit dec_last_sent = 1'b0;

  assign dec_cmd_ready = !dec_busy && !aborting;

  always @(posedge clk) begin
    dec_done_valid <= 1'b0;
    if (aborting) begin
      dec_busy <= 1'b0;
      row_valid <= 1'b0;
    end else if (dec_cmd_valid && dec_cmd_ready) begin
      dec_busy <= 1'b1;
      dec_side = dec_cmd.side;
      dec_next = 0;
      dec_last_sent = 1'b0;
      row_valid <= 1'b0;
      if (dec_cmd.job != current_job) fail("decoder command with another job tag");
    end else if (dec_busy) begin
      if (row_valid && row_ready && row_beat.last) begin
        row_valid <= 1'b0;
        dec_last_sent = 1'b1;
        dec_done_delay = 3 + random_below(20);
      end else if (dec_last_sent) begin
        if (dec_done_delay == 0) begin
          dec_done_valid <= 1'b1;
          dec_done.code <= CC_SUCCESS;
          dec_done.rows_out <= 64'(side_rows[dec_side].size());
          dec_busy <= 1'b0;
        end else begin
          dec_done_delay--;
        end
      end else if (!row_valid || row_ready) begin
        if (random_below(100) < stall_percent) begin
          row_valid <= 1'b0;
        end else begin
          int unsigned lanes;
          int unsigned total;
          row_beat_t beat;
          total = side_rows[dec_side].size();
          lanes = (random_below(4) == 0) ? 1 + random_below(ROW_LANES) : ROW_LANES;
          if (lanes > total - dec_next) lanes = total - dec_next;
          beat = '0;
          for (int unsigned lane = 0; lane < lanes; lane++) begin
            row_s row;
            row = side_rows[dec_side][dec_next+lane];
            beat.lane_valid[lane] = 1'b1;
            beat.rows[lane].key0 = row.key0_null ? '0 : row.key0;
            beat.rows[lane].key1 = row.key1_null ? '0 : row.key1;
            beat.rows[lane].key0_null = row.key0_null;
            beat.rows[lane].key1_null = row.key1_null;
            beat.rows[lane].rowid = row.rowid;
          end
          dec_next += lanes;
          beat.last = (dec_next == total);
          beat.poison = decoder_poison && (dec_next >= total / 2) && (dec_next - lanes < total / 2);
          row_beat <= beat;
          row_valid <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // READ ENGINE MODEL
  // ==========================================================================
  // One command per leaf at a time, cut into bursts of up to 32 lines that
  // never cross 4 KB, one burst issued every two cycles while a slot is free
  // beyond the one kept for the front end. A burst's lines return from the
  // latency on, in order per leaf, one line a cycle on the shared bus.
  typedef struct {
    job_tag_t        job;
    longint unsigned address;
    int unsigned     lines;
    longint unsigned ready_at;
    bit              command_last;
  } burst_s;

  rd_cmd_t leaf_command[NUM_LEAVES];
  bit leaf_command_valid[NUM_LEAVES];
  int unsigned leaf_command_issued[NUM_LEAVES];
  burst_s leaf_bursts[NUM_LEAVES][$];
  int unsigned leaf_delivered[NUM_LEAVES];
  int unsigned slots_used = 0;
  int unsigned issue_pointer = 0;
  int unsigned deliver_pointer = 0;
  bit issue_phase = 1'b0;
  int unsigned skid_left[NUM_LEAVES];
  longint unsigned lines_delivered = 0;
  bit poison_line_armed = 1'b0;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_cmd_ready
    assign rd_cmd_ready[leaf] = !leaf_command_valid[leaf];
  end

  function automatic line_t memory_line(input longint unsigned address);
    line_t line;
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      longint unsigned byte_address;
      byte_address = address + index;
      line[index*8+:8] = memory.exists(byte_address) ? memory[byte_address] : 8'hA5;
    end
    return line;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
        leaf_command_valid[leaf] = 1'b0;
        leaf_delivered[leaf] = 0;
        skid_left[leaf] = RD_DRAIN_SKID;
      end
      rd_data_valid <= 1'b0;
    end else begin
      // Commands
      for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
        if (rd_cmd_valid[leaf] && rd_cmd_ready[leaf]) begin
          if (rd_cmd[leaf].stream != stream_t'(STREAM_LEAF + leaf))
            fail($sformatf("leaf %0d command on stream %0d", leaf, rd_cmd[leaf].stream));
          if (rd_cmd[leaf].lines == 0 || rd_cmd[leaf].lines > MAX_BURST_BEATS)
            fail($sformatf("leaf %0d command of %0d lines", leaf, rd_cmd[leaf].lines));
          if (rd_cmd[leaf].address[5:0] != 0) fail("unaligned leaf command");
          if (aborting) fail("leaf command issued after the abort");
          leaf_command[leaf] = rd_cmd[leaf];
          leaf_command_valid[leaf] = 1'b1;
          leaf_command_issued[leaf] = 0;
        end
      end

      // Bursts
      issue_phase = !issue_phase;
      if (issue_phase && (slots_used < SLOTS - 1)) begin
        for (int step = 0; step < NUM_LEAVES; step++) begin
          int leaf;
          leaf = (issue_pointer + step) % NUM_LEAVES;
          if (leaf_command_valid[leaf]) begin
            burst_s burst;
            longint unsigned address;
            int unsigned to_page;
            int unsigned remaining;
            address = leaf_command[leaf].address + 64 * leaf_command_issued[leaf];
            remaining = leaf_command[leaf].lines - leaf_command_issued[leaf];
            to_page = (4096 - (address % 4096)) / 64;
            burst.job = leaf_command[leaf].job;
            burst.address = address;
            burst.lines = (remaining < to_page) ? remaining : to_page;
            burst.ready_at = cycle + latency +
                ((latency_spread == 0) ? 0 : random_below(latency_spread + 1));
            burst.command_last = (burst.lines == remaining);
            leaf_bursts[leaf].push_back(burst);
            leaf_command_issued[leaf] += burst.lines;
            slots_used++;
            if (burst.command_last) leaf_command_valid[leaf] = 1'b0;
            issue_pointer = leaf + 1;
            break;
          end
        end
      end

      // Data
      rd_data_valid <= 1'b0;
      for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
        if (rd_ready[leaf]) skid_left[leaf] = RD_DRAIN_SKID;
      end
      for (int step = 0; step < NUM_LEAVES; step++) begin
        int leaf;
        leaf = (deliver_pointer + step) % NUM_LEAVES;
        if (leaf_bursts[leaf].size() != 0 && leaf_bursts[leaf][0].ready_at <= cycle &&
            (rd_ready[leaf] || skid_left[leaf] != 0)) begin
          burst_s burst;
          rd_data_t beat;
          burst = leaf_bursts[leaf][0];
          if (!rd_ready[leaf]) skid_left[leaf]--;
          beat = '0;
          beat.stream = stream_t'(STREAM_LEAF + leaf);
          beat.job = burst.job;
          beat.data = memory_line(burst.address + 64 * leaf_delivered[leaf]);
          beat.last = burst.command_last && (leaf_delivered[leaf] + 1 == burst.lines);
          beat.poison = poison_line_armed;
          poison_line_armed = 1'b0;
          rd_data <= beat;
          rd_data_valid <= 1'b1;
          lines_delivered++;
          leaf_delivered[leaf]++;
          if (leaf_delivered[leaf] == burst.lines) begin
            leaf_delivered[leaf] = 0;
            void'(leaf_bursts[leaf].pop_front());
            slots_used--;
          end
          deliver_pointer = leaf + 1;
          break;
        end
      end
    end
  end

  // ==========================================================================
  // WRITE ENGINE MODEL
  // ==========================================================================
  // Opens a stream on a buffer of the job, writes its bytes into the bench
  // memory, refuses every byte past the capacity and keeps the job busy
  // until its writes would have their responses.
  typedef struct {
    longint unsigned base;
    longint unsigned capacity;
  } region_s;

  bit stream_open[NUM_WR_STREAMS];
  longint unsigned stream_base[NUM_WR_STREAMS];
  longint unsigned stream_capacity[NUM_WR_STREAMS];
  longint unsigned stream_written[NUM_WR_STREAMS];
  longint unsigned bytes_to[4];  // bytes written per buffer: output 0, 1, 2, scratch
  region_s regions[4];
  int unsigned busy_count = 0;
  int unsigned refused = 0;
  int unsigned opens = 0;
  longint unsigned bytes_total = 0;

  assign wr_job_busy = (busy_count != 0) ? NUM_JOB_TAGS'(1) << current_job : '0;

  function automatic int region_of(input longint unsigned address, input longint unsigned bytes);
    for (int region = 0; region < 4; region++) begin
      if (address >= regions[region].base &&
          address + bytes <= regions[region].base + regions[region].capacity)
        return region;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) stream_open[stream] = 1'b0;
      wr_open_ready <= '0;
      wr_ready <= '0;
    end else begin
      if (busy_count != 0) busy_count--;
      for (int stream = 0; stream < NUM_WR_STREAMS; stream++) begin
        if (wr_open_valid[stream] && wr_open_ready[stream]) begin
          if (stream_open[stream]) fail($sformatf("stream %0d opened twice", stream));
          if (wr_open[stream].job != current_job) fail("stream opened with another job tag");
          if (wr_open[stream].address[5:0] != 0) fail("unaligned stream");
          if (aborting) fail("stream opened after the abort");
          // The join flag tells recovery which opens carry output 0 of an SMJ
          if (join_active != ((job.opcode == OP_SMJ) && (stream == 0) &&
                              (wr_open[stream].address == OUTPUT0_BASE + base_offset)))
            fail($sformatf("stream %0d opened at 0x%0h with the join flag %0b", stream,
                           wr_open[stream].address, join_active));
          if (region_of(wr_open[stream].address, wr_open[stream].capacity) < 0)
            fail($sformatf("stream %0d at 0x%0h of %0d bytes outside the buffers", stream,
                           wr_open[stream].address, wr_open[stream].capacity));
          stream_open[stream] = 1'b1;
          stream_base[stream] = wr_open[stream].address;
          stream_capacity[stream] = wr_open[stream].capacity;
          stream_written[stream] = 0;
          opens++;
          busy_count = BUSY_HOLD;
        end
        if (wr_valid[stream] && wr_ready[stream]) begin
          if (!stream_open[stream]) fail($sformatf("bytes on closed stream %0d", stream));
          if (wr_bytes[stream].count > 64) fail("beat of more than 64 bytes");
          for (int unsigned index = 0; index < wr_bytes[stream].count; index++) begin
            longint unsigned address;
            int region;
            address = stream_base[stream] + stream_written[stream];
            if (stream_written[stream] >= stream_capacity[stream]) begin
              refused++;
            end else begin
              memory[address] = wr_bytes[stream].data[index*8+:8];
              region = region_of(address, 1);
              if (region >= 0) bytes_to[region]++;
            end
            stream_written[stream]++;
          end
          bytes_total += wr_bytes[stream].count;
          busy_count = BUSY_HOLD;
          if (wr_bytes[stream].last) stream_open[stream] = 1'b0;
        end
        wr_open_ready[stream] <= wr_open_valid[stream] && !wr_open_ready[stream] &&
            (random_below(4) != 0);
        wr_ready[stream] <= (random_below(100) >= stall_percent);
      end
    end
  end

  // ==========================================================================
  // INPUT DATA
  // ==========================================================================
  function automatic longint unsigned random_key(input int unsigned index, input int unsigned count);
    longint unsigned value;
    value = {$urandom, $urandom};
    case (pattern)
      "equal": value = 64'h1234_5678_9ABC_DEF0;
      "sorted": value = 64'(index) * 64'd3;
      "reverse": value = 64'(count - index) * 64'd3;
      "few": value = 64'(random_below(5));
      "few16": value = 64'(random_below(16));
      "edge": value = (random_below(3) == 0) ? '1 : ((random_below(2) == 0) ? '0 : value);
      default: ;
    endcase
    return value;
  endfunction

  localparam longint unsigned NEAR_KEY = 64'd1_000_000;

  task automatic make_side(input int side, input int unsigned count, input longint unsigned base);
    /*verilator no_inline_task*/
    longint unsigned identifiers[$];
    // Identifiers are unique but not in input order
    for (int unsigned index = 0; index < count; index++) identifiers.push_back(base + index);
    identifiers.shuffle();
    side_rows[side].delete();
    for (int unsigned index = 0; index < count; index++) begin
      row_s row;
      row.key0 = random_key(index, count);
      // One key group on both sides, the other keys spread above it
      if (pattern == "group") begin
        row.key0 = (index < ((side == 1) ? group_rows : probe_rows)) ? 64'd100 :
            64'd1000 + 64'(random_below(1 << 20));
      end
      // The group among keys within 500 of it on both sides, side A also with random keys
      if (pattern == "near") begin
        if (index < ((side == 1) ? group_rows : probe_rows)) begin
          row.key0 = NEAR_KEY;
        end else if (side == 1 || random_below(2) == 0) begin
          row.key0 = (random_below(2) == 0) ? NEAR_KEY - 64'(1 + random_below(500)) :
              NEAR_KEY + 64'(1 + random_below(500));
        end
      end
      row.key1 = (pattern == "random" || pattern == "few") ? 64'(random_below(3)) :
          random_key(index, count);
      row.key0_null = random_below(100) < null_percent;
      if (pattern == "near" && index < ((side == 1) ? group_rows : probe_rows))
        row.key0_null = 1'b0;
      row.key1_null = two_keys && (random_below(100) < null_percent);
      if (row.key0_null) row.key0 = 0;
      if (row.key1_null || !two_keys) row.key1 = 0;
      row.rowid = identifiers[index];
      side_rows[side].push_back(row);
    end
  endtask

  function automatic order_t order_of(input row_s row);
    return {!row.key0_null, row.key0_null ? 64'd0 : row.key0,
            two_keys && !row.key1_null, (two_keys && !row.key1_null) ? row.key1 : 64'd0,
            row.rowid};
  endfunction

  function automatic bit keys_match(input row_s a, input row_s b);
    if (a.key0_null || b.key0_null) return 0;
    if (two_keys && (a.key1_null || b.key1_null)) return 0;
    return a.key0 == b.key0 && (!two_keys || a.key1 == b.key1);
  endfunction

  task automatic sorted_side(input int side, output row_s rows[$]);
    /*verilator no_inline_task*/
    order_t keys[$];
    row_s by_key[order_t];
    foreach (side_rows[side][index]) begin
      order_t key;
      key = order_of(side_rows[side][index]);
      keys.push_back(key);
      by_key[key] = side_rows[side][index];
    end
    keys.sort();
    rows.delete();
    foreach (keys[index]) rows.push_back(by_key[keys[index]]);
  endtask

  // ==========================================================================
  // JOB
  // ==========================================================================
  int unsigned record_bytes;
  longint unsigned output0_capacity;
  longint unsigned output2_capacity;
  longint unsigned scratch_capacity;
  byte unsigned expected0[$];
  byte unsigned expected2[$];

  function automatic longint unsigned side_need(input int unsigned count);
    return 64'(count) * 64'(record_bytes + 1) + 64'(SORT_SCRATCH_SLACK);
  endfunction

  task automatic push_word(input longint unsigned word);
    /*verilator no_inline_task*/
    for (int index = 0; index < 8; index++) expected0.push_back(word[index*8+:8]);
  endtask

  task automatic build_expected(input bit smj, input join_e join_type);
    /*verilator no_inline_task*/
    row_s sorted_a[$];
    row_s sorted_b[$];
    expected0.delete();
    expected2.delete();
    sorted_side(0, sorted_a);
    if (!smj) begin
      foreach (sorted_a[index]) begin
        push_word(sorted_a[index].key0);
        if (two_keys) push_word(sorted_a[index].key1);
        push_word(sorted_a[index].rowid);
        expected2.push_back({6'd0, two_keys && sorted_a[index].key1_null, sorted_a[index].key0_null});
      end
      return;
    end
    sorted_side(1, sorted_b);
    foreach (sorted_a[index]) begin
      bit matched;
      matched = 0;
      foreach (sorted_b[other]) begin
        if (keys_match(sorted_a[index], sorted_b[other])) begin
          matched = 1;
          if (join_type == JOIN_INNER) begin
            push_word(sorted_a[index].rowid);
            push_word(sorted_b[other].rowid);
          end
        end
      end
      if ((join_type == JOIN_SEMI && matched) || (join_type == JOIN_ANTI && !matched))
        push_word(sorted_a[index].rowid);
    end
  endtask

  task automatic prepare_job(input job_tag_t tag, input bit smj, input join_e join_type);
    /*verilator no_inline_task*/
    unit_job_t next;
    longint unsigned part;
    record_bytes = two_keys ? RECORD2_BYTES : RECORD1_BYTES;
    build_expected(smj, join_type);
    output0_capacity = expected0.size();
    output2_capacity = output_nulls ? expected2.size() : 0;
    if (smj) begin
      part = side_need(rows_a) > side_need(rows_b) ? side_need(rows_a) : side_need(rows_b);
      part = (part + 63) / 64 * 64;
      scratch_capacity = 4 * part;
    end else begin
      scratch_capacity = side_need(rows_a);
    end
    if (scratch_short) scratch_capacity = scratch_capacity - 1;

    next = '0;
    next.job = tag;
    next.opcode = smj ? OP_SMJ : OP_SORT;
    next.join_type = join_type;
    next.output0.address = OUTPUT0_BASE + base_offset;
    next.output0.capacity = output0_capacity;
    next.params.output0 = next.output0;
    next.params.output2.address = OUTPUT2_BASE;
    next.params.output2.capacity = output2_capacity;
    next.params.scratch.address = SCRATCH_BASE + base_offset;
    next.params.scratch.capacity = scratch_capacity;
    next.params.config_word.key1_enable = two_keys;
    next.params.config_word.side_a_records = !page_input;
    next.params.config_word.side_b_records = !page_input_b;
    next.params.config_word.output_nulls = output_nulls;
    next.params.side_a_columns[0].address = 64'h0000_4000_0000;
    next.params.side_a_columns[0].length = page_input ? 64'd4096 :
        64'(rows_a) * 64'(record_bytes);
    next.params.side_b_columns[0].address = 64'h0000_5000_0000;
    next.params.side_b_columns[0].length = page_input_b ? 64'd4096 :
        64'(rows_b) * 64'(record_bytes);
    job = next;

    regions[0] = '{OUTPUT0_BASE + base_offset, output0_capacity};
    regions[1] = '{64'h0000_6000_0000, 0};
    regions[2] = '{OUTPUT2_BASE, output2_capacity};
    regions[3] = '{SCRATCH_BASE + base_offset, scratch_capacity};
    for (int region = 0; region < 4; region++) bytes_to[region] = 0;
    memory.delete();
    refused = 0;
    opens = 0;
    bytes_total = 0;
    current_job = tag;
  endtask

  task automatic submit();
    /*verilator no_inline_task*/
    @(posedge clk);
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
  endtask

  task automatic wait_done(output unit_done_t result);
    /*verilator no_inline_task*/
    longint unsigned start;
    start = cycle;
    while (!done_valid) begin
      @(posedge clk);
      if (cycle - start > watchdog) begin
        fail("watchdog: no done");
        return;
      end
    end
    result = done;
  endtask

  task automatic check_bytes(input string name, input longint unsigned base,
                             input byte unsigned expected[$]);
    /*verilator no_inline_task*/
    int unsigned shown = 0;
    foreach (expected[index]) begin
      longint unsigned address;
      address = base + index;
      if (!memory.exists(address) || memory[address] != expected[index]) begin
        if (shown < 8) begin
          fail($sformatf("%s byte %0d: 0x%02h, expected 0x%02h", name, index,
                         memory.exists(address) ? memory[address] : 0, expected[index]));
        end
        shown++;
      end
    end
    if (shown != 0) fail($sformatf("%s: %0d bytes differ", name, shown));
  endtask

  // ==========================================================================
  // RATE
  // ==========================================================================
  // Merge passes are timed from their start to the writer's close, so the
  // read latency of every pass is inside the figure.
  longint unsigned merge_cycles = 0;
  longint unsigned merge_records = 0;
  longint unsigned merge_lines = 0;
  longint unsigned merge_tree_beats = 0;
  longint unsigned merge_tree_stalls = 0;
  longint unsigned merge_tree_idle = 0;
  bit in_merge = 1'b0;

  always @(posedge clk) begin
    if (in_merge) begin
      if (rd_data_valid) merge_lines <= merge_lines + 1;
      if (u_dut.tree_out_valid && u_dut.tree_out_ready) merge_tree_beats <= merge_tree_beats + 1;
      if (u_dut.tree_out_valid && !u_dut.tree_out_ready) merge_tree_stalls <= merge_tree_stalls + 1;
      if (!u_dut.tree_out_valid) merge_tree_idle <= merge_tree_idle + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_control.state_q == u_dut.u_control.ST_PASS_START) begin
        in_merge <= 1'b1;
        merge_records <= merge_records + 64'(u_dut.u_control.rows_q[u_dut.u_control.side_q]);
      end
      if (in_merge) merge_cycles <= merge_cycles + 1;
      if (in_merge && u_dut.u_writer.done) begin
        in_merge <= 1'b0;
        if (measure_rate) $display("merge pass ends at cycle %0d", cycle);
      end
    end
  end

  // ==========================================================================
  // BUILD GROUP RE-READS
  // ==========================================================================
  // Lines delivered to leaf 1 (side B of the join) from one rewind of the
  // join to the next, and the join pass's length.
  longint unsigned reread_lines[$];
  longint unsigned reread_count = 0;
  longint unsigned join_cycles = 0;
  bit in_join = 1'b0;
  bit rewound = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.join_start) in_join <= 1'b1;
      if (u_dut.join_done) in_join <= 1'b0;
      if (in_join) join_cycles <= join_cycles + 1;
      if (rd_data_valid && rd_data.stream == stream_t'(STREAM_LEAF + 1) && rewound)
        reread_count = reread_count + 1;
      if (u_dut.u_side_b.rewind_take) begin
        if (rewound) reread_lines.push_back(reread_count);
        rewound = 1'b1;
        reread_count = 0;
      end
    end
  end

  // Each re-read must take the group's record and flag lines and at most
  // one burst beyond them. A re-read cut short by the next rewind is not
  // checked against the lower bound.
  task automatic check_rereads(input longint unsigned pairs);
    /*verilator no_inline_task*/
    longint unsigned group_lines;
    longint unsigned record_bytes;
    record_bytes = two_keys ? 24 : 16;
    group_lines = (longint'(group_rows) * record_bytes + 63) / 64 + (group_rows + 255) / 256;
    if (reread_lines.size() == 0) fail("no build group re-read was measured");
    foreach (reread_lines[index]) begin
      if (reread_lines[index] > group_lines + 32)
        fail($sformatf("re-read %0d read %0d lines, the group holds %0d", index,
                       reread_lines[index], group_lines));
    end
    $display("build group re-reads: %0d measured, group of %0d lines, largest re-read %0d lines",
             reread_lines.size(), group_lines, reread_lines.max()[0]);
    $display("join pass: %0d pairs in %0d cycles, %0.3f pairs per cycle", pairs, join_cycles,
             (join_cycles == 0) ? 0.0 : real'(pairs) / real'(join_cycles));
  endtask

  // ==========================================================================
  // RAS
  // ==========================================================================
  int unsigned corrected_events = 0;
  int unsigned uncorrectable_events = 0;
  int unsigned group_events = 0;
  int unsigned fifo_events = 0;

  bit arm_single = 1'b0;
  bit arm_double = 1'b0;
  bit arm_group = 1'b0;

  always @(posedge clk) begin
    if (ras_inject_taken) begin
      ras_inject <= '0;
    end else if (arm_single || arm_double) begin
      ras_inject.single_bit <= arm_single;
      ras_inject.double_bit <= arm_double;
      arm_single = 1'b0;
      arm_double = 1'b0;
    end
    // The group buffer's flip lands on its next write, the first row of a key group
    if (ras_inject_taken_group) begin
      ras_inject_group <= '0;
    end else if (arm_group) begin
      ras_inject_group.single_bit <= 1'b1;
      arm_group = 1'b0;
    end
    if (rst_n && ras_event.valid) begin
      if (ras_event.unit != UNIT_SORT || !(ras_event.memory == MEM_RUN_BUFFER ||
          (inject_group && ras_event.memory == MEM_MERGE_GROUP) ||
          (flip_queue != "" && ras_event.memory == MEM_FIFO)))
        fail("RAS event with the wrong unit or memory");
      if (ras_event.memory == MEM_MERGE_GROUP) group_events++;
      if (ras_event.memory == MEM_FIFO) begin
        fifo_events++;
        if (debug_trace) $display("FIFO event %0d in cycle %0d", ras_event.address, cycle);
        if (ras_event.kind != RAS_PARITY || ras_event.address != 24'(flip_fifo))
          fail($sformatf("FIFO event of kind %0d and FIFO %0d, expected parity in FIFO %0d",
                         ras_event.kind, ras_event.address, flip_fifo));
      end
      corrected_events += ras_report.corrected;
      uncorrectable_events += ras_report.uncorrected;
    end
  end

  // ==========================================================================
  // SCRATCH DAMAGE
  // ==========================================================================
  // As the join pass starts, the first key of the eleventh record line of the
  // damaged side is raised above every other key, so the record after it in
  // the same line is out of order.
  always @(posedge clk) begin
    if (rst_n && damage_side >= 0 && u_dut.join_start) begin
      longint unsigned address;
      address = 64'(u_dut.u_control.sorted_store_q[damage_side].record_line) * 64 + 10 * 64;
      for (int index = 0; index < 8; index++) memory[address + 64'(index)] = 8'hFF;
      $display("side %0d damaged at 0x%0h", damage_side, address);
    end
  end

  bit debug_trace;
  longint unsigned trace_from;
  initial begin
    debug_trace = $value$plusargs("trace=%d", trace_from);
  end
  always @(negedge clk) begin
    if (debug_trace && (cycle % 500 == 0))
      $display("%0d state %0d side %0d pass %0d/%0d walker %0d writer %b %b", cycle,
               u_dut.u_control.state_q, u_dut.u_control.side_q, u_dut.u_control.pass_q,
               u_dut.u_control.passes_q, u_dut.u_walker.state_q, u_dut.u_writer.active_q,
               u_dut.u_writer.done);
    if (debug_trace && u_dut.join_mode && u_dut.drain_valid[0] && u_dut.join_a_ready)
      $display("%0d A %b %h %h end %b", cycle, u_dut.drain_lane_valid[0],
               u_dut.drain_records[0][0].key, u_dut.drain_records[0][1].key, u_dut.drain_run_end[0]);
    if (debug_trace && u_dut.join_mode && u_dut.drain_valid[1] && u_dut.join_b_ready)
      $display("%0d B %b %h %h end %b", cycle, u_dut.drain_lane_valid[1],
               u_dut.drain_records[1][0].key, u_dut.drain_records[1][1].key, u_dut.drain_run_end[1]);
    if (debug_trace && u_dut.g_drain[1].run_push)
      $display("%0d leaf 1 run: formation %b empty %b group %b blocks %0d last %0d", cycle,
               u_dut.formation, u_dut.g_drain[1].run_in.empty, u_dut.g_drain[1].run_in.group,
               u_dut.g_drain[1].run_in.blocks, u_dut.g_drain[1].run_in.last_records);
    if (debug_trace && u_dut.walker_start)
      $display("%0d walker start join %b zero %b %b last %0d %0d", cycle, u_dut.walker_join,
               u_dut.walker_zero, u_dut.walker_zero_b, u_dut.walker_last, u_dut.walker_last_b);
    if (debug_trace && u_dut.tree_out_valid && u_dut.tree_out_ready && u_dut.tree_out_run_end)
      $display("%0d tree run end", cycle);
    if (debug_trace && (cycle % 100 == 0) && u_dut.reading) begin
      string leaves;
      leaves = "";
      for (int leaf = 0; leaf < NUM_LEAVES; leaf++)
        leaves = {leaves, $sformatf(" %0d:%0d/%0d%s%s", leaf, u_dut.u_run_buffer.held[leaf],
                  u_dut.leaf_lines[leaf], u_dut.drain_valid[leaf] ? "v" : "-",
                  u_dut.fill_active[leaf] ? "a" : "-")};
      $display("%0d flight %0d rank %b %0d tree %b%s", cycle,
               u_dut.u_run_buffer.u_chunks.flight_total_q, u_dut.u_schedule.rank_valid,
               u_dut.u_schedule.rank_leaf, u_dut.tree_out_valid, leaves);
    end
    if (debug_trace && cycle > trace_from && cycle < trace_from + 40)
      $display("%0d v=%b r=%b tr=%b lanes=%b end=%b rec0=%h st=%0d free=%b emit=%b hold=%0d pend=%b", cycle,
        u_dut.drain_valid[1], u_dut.drain_ready[1], u_dut.tree_leaf_ready[1],
        u_dut.drain_lane_valid[1], u_dut.drain_run_end[1], u_dut.drain_records[1][0],
        u_dut.g_drain[1].u_drain.state_q, u_dut.g_drain[1].u_drain.out_free,
        u_dut.g_drain[1].u_drain.emit, u_dut.g_drain[1].u_drain.hold_count_q,
        u_dut.g_drain[1].u_drain.end_pending_q);
    if (debug_trace && cycle > trace_from && cycle < trace_from + 40)
      $display("   beat %h", u_dut.u_tree.u_checker.g_input[1].beat);
  end

  // ==========================================================================
  // QUEUE FLIPS
  // ==========================================================================
  // Each flip inverts one bit of an entry that a queue or hold already
  // stores, with a nonblocking write at a falling edge. The entry keeps that bit
  // until the design next writes the place, after the entry has left, so it is
  // checked exactly once. Nothing is forced, because a released force of a
  // combinational vector keeps its value until that logic is evaluated again
  // and can be stored a second time. Queues of run formation are damaged once
  // half the input has been taken.
  localparam int unsigned FLIP_BIT = 20;  // of a row identifier or word
  localparam int unsigned FLIP_LEAF = 5;

  int flip_fifo = -1;
  bit flip_done = 1'b0;

  function automatic int fifo_of(input string queue);
    case (queue)
      "drain_runs": return int'(rh_sort_pkg::QUEUE_DRAIN_RUNS + FLIP_LEAF);
      "bitonic_groups": return int'(rh_sort_pkg::QUEUE_BITONIC_GROUPS);
      "bitonic_out": return int'(rh_sort_pkg::QUEUE_BITONIC_OUT);
      "record_in": return int'(rh_sort_pkg::QUEUE_RECORD_IN);
      "writer": return int'(rh_sort_pkg::QUEUE_WRITER);
      "drain_hold": return int'(rh_sort_pkg::QUEUE_DRAIN_HOLDS);
      "bitonic_holds": return int'(rh_sort_pkg::QUEUE_BITONIC_HOLDS);
      "bitonic_upper": return int'(rh_sort_pkg::QUEUE_BITONIC_UPPER);
      "writer_beat": return int'(rh_sort_pkg::QUEUE_WRITER_BEAT);
      "writer_packer": return int'(rh_sort_pkg::QUEUE_WRITER_PACKER);
      "fill_packer": return int'(rh_sort_pkg::QUEUE_FILL_PACKER);
      default: return -1;
    endcase
  endfunction

  task automatic flip_entry();
    /*verilator no_inline_task*/
    bit half_in;
    forever begin
      @(negedge clk);
      if (flip_done || !rst_n) continue;
      half_in = u_dut.formation && (u_dut.input_rows >= 64'(rows_a / 2));
      case (flip_queue)
        // The null flag of key 0 of the first record of a run formation group
        "drain_runs": begin
          if (half_in && (u_dut.g_drain[FLIP_LEAF].u_drain.run_count_q != '0) &&
              u_dut.g_drain[FLIP_LEAF].u_drain.run_head.group) begin
            u_dut.g_drain[FLIP_LEAF].u_drain.runs_q[u_dut.g_drain[FLIP_LEAF].u_drain.run_read_q][0] <=
                !u_dut.g_drain[FLIP_LEAF].u_drain.runs_q[u_dut.g_drain[FLIP_LEAF].u_drain.run_read_q][0];
            flip_done = 1'b1;
          end
        end
        // The stored parity of the group size at the head
        "bitonic_groups": begin
          if (half_in && (u_dut.u_bitonic.group_level_q != '0)) begin
            u_dut.u_bitonic.group_parity_q[u_dut.u_bitonic.group_read_q] <=
                !u_dut.u_bitonic.group_parity_q[u_dut.u_bitonic.group_read_q];
            flip_done = 1'b1;
          end
        end
        // The first record of the beat at the head
        "bitonic_out": begin
          if (half_in && (u_dut.u_bitonic.out_level_q != '0)) begin
            u_dut.u_bitonic.out_beat_q[u_dut.u_bitonic.out_read_q].records[0].key.rowid[FLIP_BIT] <=
                !u_dut.u_bitonic.out_beat_q[u_dut.u_bitonic.out_read_q].records[0].key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        // The stored parity of the first held row
        "record_in": begin
          if (half_in && (u_dut.u_record_in.hold_count_q != '0)) begin
            u_dut.u_record_in.hold_parity_q[0] <= !u_dut.u_record_in.hold_parity_q[0];
            flip_done = 1'b1;
          end
        end
        // The first held record of each unit below
        "writer": begin
          if (u_dut.u_writer.hold_count_q != '0) begin
            u_dut.u_writer.hold_q[0].key.rowid[FLIP_BIT] <=
                !u_dut.u_writer.hold_q[0].key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        "drain_hold": begin
          if (u_dut.g_drain[FLIP_LEAF].u_drain.hold_count_q != '0) begin
            u_dut.g_drain[FLIP_LEAF].u_drain.hold_q[0].key.rowid[FLIP_BIT] <=
                !u_dut.g_drain[FLIP_LEAF].u_drain.hold_q[0].key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        // The first beat of a pair of the second layer of distance four, as it is read
        "bitonic_holds": begin
          if (half_in && u_dut.u_bitonic.advance && u_dut.u_bitonic.g_layer[7].g_beats.pair_valid_q)
              begin
            u_dut.u_bitonic.g_layer[7].g_beats.hold_q[u_dut.u_bitonic.g_layer[7].g_beats.pair_hold_index][0].record.key.rowid[FLIP_BIT] <=
                !u_dut.u_bitonic.g_layer[7].g_beats.hold_q[u_dut.u_bitonic.g_layer[7].g_beats.pair_hold_index][0].record.key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        // The queued upper beat of the layer of distance eight, as it is popped
        "bitonic_upper": begin
          if (half_in && u_dut.u_bitonic.advance &&
              u_dut.u_bitonic.g_layer[6].g_beats.g_queue.queue_pop) begin
            u_dut.u_bitonic.g_layer[6].g_beats.g_queue.queue_slots_q[0][0].record.key.rowid[FLIP_BIT] <=
                !u_dut.u_bitonic.g_layer[6].g_beats.g_queue.queue_slots_q[0][0].record.key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        // The first record of the stored beat
        "writer_beat": begin
          if (u_dut.u_writer.beat_valid_q && (u_dut.u_writer.beat_count_q != '0)) begin
            u_dut.u_writer.beat_records_q[0].key.rowid[FLIP_BIT] <=
                !u_dut.u_writer.beat_records_q[0].key.rowid[FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        // The first held word of each packer below
        "writer_packer": begin
          if (u_dut.u_writer.u_packer.hold_count_q != '0) begin
            u_dut.u_writer.u_packer.hold_q[0][FLIP_BIT] <= !u_dut.u_writer.u_packer.hold_q[0][FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        "fill_packer": begin
          if (half_in && (u_dut.u_group_fill.u_packer.hold_count_q != '0)) begin
            u_dut.u_group_fill.u_packer.hold_q[0][FLIP_BIT] <=
                !u_dut.u_group_fill.u_packer.hold_q[0][FLIP_BIT];
            flip_done = 1'b1;
          end
        end
        default: ;
      endcase
    end
  endtask

  initial begin
    if ($value$plusargs("flip=%s", flip_queue)) begin
      flip_fifo = fifo_of(flip_queue);
      if (flip_fifo < 0) begin
        $display("unknown queue %s", flip_queue);
        $finish;
      end
      flip_entry();
    end else begin
      flip_queue = "";
    end
  end

  // ==========================================================================
  // TESTS
  // ==========================================================================
  task automatic run_job(input job_tag_t tag, input bit smj, input join_e join_type,
                         input bit expect_overflow);
    /*verilator no_inline_task*/
    unit_done_t result;
    prepare_job(tag, smj, join_type);
    arm_single = inject_single;
    arm_double = inject_double;
    arm_group = inject_group;
    submit();
    wait_done(result);
    // The sequencer aborts a job that failed
    if ((damage_side >= 0 || flip_queue != "") && result.code != CC_SUCCESS) begin
      repeat (2) @(posedge clk);
      abort <= 1'b1;
      aborting = (flip_queue != "");
      @(posedge clk);
      abort <= 1'b0;
      // The decoder model stops the damaged job's rows
      if (aborting) begin
        repeat (4) @(posedge clk);
        aborting = 1'b0;
      end
    end
    repeat (BUSY_HOLD + 4) @(posedge clk);
    $display("done: code %0h flags %0h rows in %0d rows out %0d, %0d bytes written",
             result.code, result.flags, result.rows_in, result.rows_out, bytes_total);
    if (refused != 0) fail($sformatf("%0d bytes refused past a stream's capacity", refused));
    if (expect_overflow) begin
      if (result.code != CC_OVERFLOW) fail($sformatf("code %0h, expected OVERFLOW", result.code));
      if (!page_input && opens != 0) fail("a record-input job that overflows opened a stream");
      if (bytes_to[0] != 0 || bytes_to[2] != 0) fail("an overflowing job wrote output 0 or 2");
      return;
    end
    if (damage_side >= 0) begin
      if (result.code != CC_SORT_ORDER) fail($sformatf("code %0h, expected SORT_ORDER", result.code));
      return;
    end
    if (inject_double || decoder_poison) begin
      if (result.code != CC_ECC_ERROR) fail($sformatf("code %0h, expected ECC_ERROR", result.code));
      return;
    end
    if (flip_queue != "") begin
      if (!flip_done) begin
        fail($sformatf("no entry of the %s queue was held to be flipped", flip_queue));
        return;
      end
      if (result.code != CC_ECC_ERROR) fail($sformatf("code %0h, expected ECC_ERROR", result.code));
      if (result.error_address != '0) fail("ERROR_ADDRESS not 0");
      if (fifo_events != 1 || uncorrectable_events != 1)
        fail($sformatf("%0d FIFO events and %0d uncorrectable errors, expected one", fifo_events,
                       uncorrectable_events));
      return;
    end
    if (result.code != CC_SUCCESS) fail($sformatf("code %0h, expected SUCCESS", result.code));
    if (result.rows_in != 64'(rows_a + (smj ? rows_b : 0)))
      fail($sformatf("rows in %0d, expected %0d", result.rows_in, rows_a + (smj ? rows_b : 0)));
    if (result.rows_out != 64'(smj ? expected0.size() / ((join_type == JOIN_INNER) ? 16 : 8) : rows_a))
      fail($sformatf("rows out %0d", result.rows_out));
    if (inject_single || inject_group) begin
      if (!result.flags[FLAG_CORRECTED]) fail("a corrected error did not set CORRECTED");
      if (corrected_events == 0) fail("no corrected RAS event");
      if (inject_group && group_events == 0) fail("no RAS event from the group buffer");
    end else if (result.flags[FLAG_CORRECTED]) begin
      fail("CORRECTED set without an error");
    end
    check_bytes("output 0", OUTPUT0_BASE + base_offset, expected0);
    if (output_nulls && !smj) check_bytes("output 2", OUTPUT2_BASE, expected2);
  endtask

  task automatic run_abort();
    /*verilator no_inline_task*/
    unit_done_t unused;
    longint unsigned abort_cycle;
    prepare_job(job_tag_t'(1), 1'b0, JOIN_INNER);
    submit();
    // Abort inside the first merge pass, with reads in flight
    while (u_dut.u_control.state_q != u_dut.u_control.ST_PASS_RUN) @(posedge clk);
    repeat (abort_at) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    aborting = 1'b1;
    abort_cycle = cycle;
    while (!job_ready) begin
      if (done_valid) fail("done after the abort");
      @(posedge clk);
    end
    if (cycle - abort_cycle > 16) fail($sformatf("idle %0d cycles after the abort", cycle - abort_cycle));
    repeat (4) @(posedge clk);
    aborting = 1'b0;
    for (int stream = 0; stream < NUM_WR_STREAMS; stream++) stream_open[stream] = 1'b0;
    // The next job runs while the aborted job's lines still arrive
    rows_a = 300;
    make_side(0, rows_a, 64'h100);
    run_job(job_tag_t'(2), 1'b0, JOIN_INNER, 1'b0);
    unused = '0;
  endtask

  // One job of a back-to-back sequence
  typedef struct {
    bit          smj;
    join_e       join_type;
    int unsigned rows_a;
    int unsigned rows_b;
    bit          pages;
    bit          pages_b;
    bit          keys2;
    bit          nulls;
    string       pattern;
    bit          short_scratch;
  } step_s;

  // Every kind of job behind every other, with nothing reset in between
  task automatic run_sequence();
    /*verilator no_inline_task*/
    step_s steps[$];
    steps.push_back('{0, JOIN_INNER, 0, 0, 0, 0, 0, 1, "random", 0});
    steps.push_back('{0, JOIN_INNER, 0, 0, 1, 0, 0, 1, "random", 0});
    steps.push_back('{0, JOIN_INNER, 1, 0, 0, 0, 0, 1, "random", 0});
    steps.push_back('{0, JOIN_INNER, 300, 0, 0, 0, 0, 0, "random", 0});
    steps.push_back('{1, JOIN_INNER, 300, 500, 0, 0, 0, 0, "few", 0});
    steps.push_back('{0, JOIN_INNER, 1, 0, 0, 0, 0, 1, "random", 0});
    steps.push_back('{0, JOIN_INNER, 1000, 0, 1, 0, 1, 1, "random", 0});
    steps.push_back('{1, JOIN_SEMI, 600, 300, 1, 0, 0, 0, "few", 0});
    steps.push_back('{1, JOIN_ANTI, 100, 0, 0, 0, 0, 0, "random", 0});
    steps.push_back('{0, JOIN_INNER, 1000, 0, 0, 0, 0, 0, "random", 1});
    steps.push_back('{0, JOIN_INNER, 4500, 0, 0, 0, 0, 1, "sorted", 0});
    steps.push_back('{1, JOIN_INNER, 5, 2600, 0, 0, 0, 0, "equal", 0});
    steps.push_back('{1, JOIN_INNER, 200, 300, 1, 0, 1, 0, "few", 0});
    steps.push_back('{0, JOIN_INNER, 257, 0, 1, 0, 0, 1, "random", 0});
    steps.push_back('{1, JOIN_SEMI, 40, 3000, 0, 0, 0, 0, "equal", 0});
    steps.push_back('{0, JOIN_INNER, 4097, 0, 0, 0, 1, 1, "random", 0});
    foreach (steps[index]) begin
      step_s step;
      step = steps[index];
      rows_a = step.rows_a;
      rows_b = step.rows_b;
      page_input = step.pages;
      page_input_b = step.pages_b;
      two_keys = step.keys2;
      output_nulls = step.nulls && !step.smj;
      null_percent = step.nulls ? 10 : 0;
      pattern = step.pattern;
      scratch_short = step.short_scratch;
      make_side(0, rows_a, 64'h1000 + 64'(index) * 64'h10_0000);
      make_side(1, rows_b, 64'h8000_0000 + 64'(index) * 64'h10_0000);
      $display("job %0d: %s rows %0d %0d", index, step.smj ? "SMJ" : "SORT", rows_a, rows_b);
      run_job(job_tag_t'(1 + index % 3), step.smj, step.join_type, step.short_scratch);
    end
  endtask

  initial begin
    unit_done_t unused;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sort";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rows=%d", rows_a)) rows_a = 100;
    if (!$value$plusargs("rows_b=%d", rows_b)) rows_b = 100;
    if (!$value$plusargs("latency=%d", latency)) latency = 200;
    if (!$value$plusargs("latency_spread=%d", latency_spread)) latency_spread = 0;
    if (!$value$plusargs("damage=%d", damage_side)) damage_side = -1;
    if (!$value$plusargs("nulls=%d", null_percent)) null_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 10;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 300;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "random";
    if (!$value$plusargs("join=%s", join_name)) join_name = "inner";
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 3.6;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if (!$value$plusargs("group_rows=%d", group_rows)) group_rows = 0;
    if (!$value$plusargs("probe_rows=%d", probe_rows)) probe_rows = 0;
    measure_reread = $test$plusargs("reread");
    two_keys = $test$plusargs("keys2");
    page_input = $test$plusargs("pages");
    page_input_b = $test$plusargs("pages_b");
    output_nulls = $test$plusargs("output_nulls");
    scratch_short = $test$plusargs("scratch_short");
    if (!$value$plusargs("base_offset=%d", base_offset)) base_offset = 0;
    measure_rate = $test$plusargs("rate");
    inject_single = $test$plusargs("inject_single");
    inject_double = $test$plusargs("inject_double");
    decoder_poison = $test$plusargs("decoder_poison");
    inject_group = $test$plusargs("inject_group");
    void'($urandom(seed));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    make_side(0, rows_a, 64'h1000);
    make_side(1, rows_b, 64'h8000_0000);
    case (test_name)
      "sort": run_job(job_tag_t'(1), 1'b0, JOIN_INNER, scratch_short);
      "smj": run_job(job_tag_t'(3), 1'b1,
                     (join_name == "semi") ? JOIN_SEMI : (join_name == "anti") ? JOIN_ANTI :
                     JOIN_INNER, scratch_short);
      "abort": run_abort();
      "smj_damage": begin
        // The failed job leaves its streams to the write engine, and the next one must be right
        run_job(job_tag_t'(3), 1'b1,
                (join_name == "semi") ? JOIN_SEMI : (join_name == "anti") ? JOIN_ANTI : JOIN_INNER,
                1'b0);
        for (int stream = 0; stream < NUM_WR_STREAMS; stream++) stream_open[stream] = 1'b0;
        damage_side = -1;
        make_side(0, rows_a, 64'h20_0000);
        make_side(1, rows_b, 64'h9000_0000);
        run_job(job_tag_t'(1), 1'b1,
                (join_name == "semi") ? JOIN_SEMI : (join_name == "anti") ? JOIN_ANTI : JOIN_INNER,
                1'b0);
      end
      "sequence": run_sequence();
      "queue_parity": begin
        // The damaged job fails, and the next one must be right
        run_job(job_tag_t'(1), 1'b0, JOIN_INNER, 1'b0);
        for (int stream = 0; stream < NUM_WR_STREAMS; stream++) stream_open[stream] = 1'b0;
        flip_queue = "";
        make_side(0, rows_a, 64'h20_0000);
        run_job(job_tag_t'(2), 1'b0, JOIN_INNER, 1'b0);
        if (flip_done && fifo_events != 1) fail("a FIFO event in the job after the flip");
      end
      "two_jobs": begin
        // A second job behind the first, with nothing reset in between
        run_job(job_tag_t'(1), 1'b0, JOIN_INNER, 1'b0);
        rows_a = rows_b;
        make_side(0, rows_a, 64'h40_0000);
        run_job(job_tag_t'(2), 1'b0, JOIN_INNER, 1'b0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (measure_reread) check_rereads(64'(expected0.size() / 16));
    if (measure_rate) begin
      real rate;
      rate = (merge_cycles == 0) ? 0.0 : real'(merge_records) / real'(merge_cycles);
      $display("merge rate: %0d records in %0d cycles, %0.3f records per cycle",
               merge_records, merge_cycles, rate);
      $display("merge passes: %0d lines read, %0d tree beats, %0d stalled, %0d idle",
               merge_lines, merge_tree_beats, merge_tree_stalls, merge_tree_idle);
      if (rate < min_rate) fail($sformatf("merge rate %0.3f below %0.2f", rate, min_rate));
    end
    unused = '0;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
