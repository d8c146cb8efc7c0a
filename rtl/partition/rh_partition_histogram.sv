// Per-partition row counts, their prefix sum, and the offset table lines.
module rh_partition_histogram
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned PARTITIONS   = 256,
    parameter  int unsigned OFFSET_DEPTH = 2,
    localparam int unsigned INDEX_W      = $clog2(PARTITIONS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    job_start,     // clears the counts
    input  logic        [      3:0]                 fanout_log2,
    input  logic                                    key1_enable,
    input  line_addr_t                              output0_line,
    input  line_addr_t                              output1_line,
    input  line_addr_t                              output2_line,
    input  logic                                    output0_odd,   // output 0 starts in an odd line
    // Counting
    input  logic                                    count_valid,
    input  logic        [LANES-1:0]                 lane_valid,
    input  logic        [LANES-1:0][PARTITIONS-1:0] lane_select,   // one-hot partition
    output logic                                    count_idle,
    // Prefix sum
    input  logic                                    prefix_start,
    output logic                                    prefix_done,
    output logic                                    init_valid,
    output part_init_t                              init,
    // Offset table
    output logic                                    offset_valid,
    input  logic                                    offset_ready,
    output part_line_t                              offset_line,
    // Errors
    output part_event_t                             hist_event,
    output logic                                    parity_error,
    input  ras_scrub_t                              scrub,
    output ras_event_t                              scrub_event
);

  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;
  localparam int unsigned INC_W = $clog2(LANES + 1);
  localparam int unsigned HALF_ROWS_W = COUNT_W / 2;
  localparam int unsigned HALF_BYTES_W = OFFSET_W / 2;
  localparam int unsigned HALF_LINE_W = LINE_ADDR_W / 2;
  localparam int unsigned GROUP_W = $clog2(LINE_WORDS);

  // ==========================================================================
  // LOW COUNTS
  // ==========================================================================
  // Each partition keeps the low bits of its count in flops. A wrap is
  // carried into the table below, and a partition wraps at most once in 64
  // cycles because it gains at most four rows a cycle.
  logic [PARTITIONS-1:0][LOW_W-1:0] low_q;
  logic [PARTITIONS-1:0]            carry_pending_q;
  logic [PARTITIONS-1:0]            high_valid_q;
  logic [PARTITIONS-1:0]            carry_now;
  logic [PARTITIONS-1:0][LOW_W-1:0] low_next;

  always_comb begin
    for (int part = 0; part < PARTITIONS; part++) begin
      logic [INC_W-1:0] increment;
      logic [  LOW_W:0] sum;
      increment = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        increment = increment + INC_W'(count_valid && lane_valid[lane] && lane_select[lane][part]);
      end
      sum = {1'b0, low_q[part]} + (LOW_W + 1)'(increment);
      low_next[part] = sum[LOW_W-1:0];
      carry_now[part] = sum[LOW_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else if (job_start) begin
      low_q <= '0;
    end else if (count_valid) begin
      low_q <= low_next;
    end
  end

  // ==========================================================================
  // CARRIES INTO THE HIGH COUNTS
  // ==========================================================================
  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = PARTITIONS / GROUP_SIZE;
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP_SIZE);

  logic                                     carry_take;
  logic [   INDEX_W-1:0]                    carry_index;
  logic [PARTITIONS-1:0]                    carry_hot;  // the pending carry taken
  logic                                     carry_1_q;
  logic                                     carry_2_q;
  logic [   INDEX_W-1:0]                    carry_index_1_q;
  logic [   INDEX_W-1:0]                    carry_index_2_q;
  logic                                     high_valid_2_q;  // high_valid_q of carry_index_2_q
  logic [    GROUPS-1:0]                    group_any;
  logic [    GROUPS-1:0]                    group_hot;
  logic [    GROUPS-1:0][   GROUP_SIZE-1:0] member_hot;
  logic [    GROUPS-1:0][GROUP_INDEX_W-1:0] member_index;

  // LOWEST PENDING CARRY
  // The lowest bit is isolated in groups of 16 and then across the groups,
  // which keeps the priority pick to two short levels.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_SIZE-1:0] pending;
      pending = carry_pending_q[group*GROUP_SIZE+:GROUP_SIZE];
      group_any[group] = |pending;
      member_hot[group] = pending & (~pending + 1'b1);
      member_index[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        member_index[group] |= member_hot[group][member] ? GROUP_INDEX_W'(member) : '0;
      end
    end
    group_hot   = group_any & (~group_any + 1'b1);
    carry_take  = |group_any;
    carry_index = '0;
    for (int group = 0; group < GROUPS; group++) begin
      carry_index |= group_hot[group] ?
          (INDEX_W'(group * GROUP_SIZE) | INDEX_W'(member_index[group])) : '0;
      carry_hot[group*GROUP_SIZE+:GROUP_SIZE] = group_hot[group] ? member_hot[group] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_pending_q <= '0;
      high_valid_q    <= '0;
      carry_1_q       <= 1'b0;
      carry_2_q       <= 1'b0;
      high_valid_2_q  <= 1'b0;
    end else if (flush || job_start) begin
      carry_pending_q <= '0;
      high_valid_q    <= '0;
      carry_1_q       <= 1'b0;
      carry_2_q       <= 1'b0;
      high_valid_2_q  <= 1'b0;
    end else begin
      for (int part = 0; part < PARTITIONS; part++) begin
        if (count_valid && carry_now[part]) begin
          carry_pending_q[part] <= 1'b1;
        end else if (carry_hot[part]) begin
          carry_pending_q[part] <= 1'b0;
        end
        if (carry_2_q && (carry_index_2_q == INDEX_W'(part))) begin
          high_valid_q[part] <= 1'b1;
        end
      end
      carry_1_q <= carry_take;
      carry_2_q <= carry_1_q;
      // The flag is looked up a stage early, with the write landing now, to
      // keep the 256-way select off the increment and the write encode.
      high_valid_2_q <= high_valid_q[carry_index_1_q] ||
          (carry_2_q && (carry_index_2_q == carry_index_1_q));
    end
  end

  always_ff @(posedge clk) begin
    carry_index_1_q <= carry_index;
    carry_index_2_q <= carry_index_1_q;
  end

  // ==========================================================================
  // HIGH COUNT TABLE
  // ==========================================================================
  logic               ram_read;
  logic [INDEX_W-1:0] ram_read_index;
  logic               ram_read_valid;
  logic [ WORD_W-1:0] ram_read_data;
  logic               ram_correctable;
  logic               ram_uncorrectable;
  logic [ HIGH_W-1:0] high_read;
  logic [ HIGH_W-1:0] high_next;
  logic               unused_inject_taken;
  logic               prefix_issue;
  logic [   PART_W:0] prefix_index_q;
  logic [   PART_W:0] fanout;

  assign high_read = high_valid_2_q ? ram_read_data[HIGH_W-1:0] : '0;
  assign high_next = high_read + 1'b1;
  assign ram_read = carry_take ||
      (prefix_issue && (prefix_index_q != fanout) && high_valid_q[prefix_index_q[INDEX_W-1:0]]);
  assign ram_read_index = carry_take ? carry_index : prefix_index_q[INDEX_W-1:0];

  rh_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (PARTITIONS),
      .MEMORY(MEM_PARTITION)
  ) u_high_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (carry_2_q),
      .write_address     (carry_index_2_q),
      .write_data        (WORD_W'(high_next)),
      .inject            ('0),
      .inject_taken      (unused_inject_taken),
      .scrub             (scrub),
      .scrub_event       (scrub_event),
      .read_enable       (ram_read),
      .read_address      (ram_read_index),
      .read_valid        (ram_read_valid),
      .read_data         (ram_read_data),
      .read_correctable  (ram_correctable),
      .read_uncorrectable(ram_uncorrectable)
  );

  assign count_idle = !(|carry_pending_q) && !carry_1_q && !carry_2_q;

  // ==========================================================================
  // PREFIX ISSUE
  // ==========================================================================
  // Index FANOUT reads nothing and yields the totals. A group of eight
  // entries starts only when its offset line has room.
  logic       prefix_running_q;
  logic [1:0] lines_in_flight_q;
  logic [1:0] offset_count;
  logic       offset_push;
  logic       group_start;
  logic       offset_room;

  assign fanout = (PART_W + 1)'(1) << fanout_log2;
  assign group_start = prefix_index_q[GROUP_W-1:0] == '0;
  assign offset_room = (3'(offset_count) + 3'(lines_in_flight_q)) < 3'(OFFSET_DEPTH);
  assign prefix_issue = prefix_running_q && !carry_take && (!group_start || offset_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_running_q  <= 1'b0;
      prefix_index_q    <= '0;
      lines_in_flight_q <= '0;
    end else if (flush) begin
      prefix_running_q  <= 1'b0;
      prefix_index_q    <= '0;
      lines_in_flight_q <= '0;
    end else begin
      if (prefix_start) begin
        prefix_running_q <= 1'b1;
        prefix_index_q   <= '0;
      end else if (prefix_issue) begin
        prefix_index_q <= prefix_index_q + 1'b1;
        if (prefix_index_q == fanout) begin
          prefix_running_q <= 1'b0;
        end
      end
      lines_in_flight_q <= lines_in_flight_q + 2'(prefix_issue && group_start) - 2'(offset_push);
    end
  end

  // ==========================================================================
  // PREFIX READ
  // ==========================================================================
  typedef struct packed {
    logic             valid;
    logic [PART_W:0]  index;
    logic             last;
    logic             high_valid;
    logic [LOW_W-1:0] low;
  } read_stage_t;

  read_stage_t read_1_q;
  read_stage_t read_2_q;
  logic [COUNT_W-1:0] count_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else if (flush) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else begin
      read_1_q.valid <= prefix_issue;
      read_1_q.index <= prefix_index_q;
      read_1_q.last <= prefix_index_q == fanout;
      read_1_q.high_valid <= (prefix_index_q != fanout) &&
          high_valid_q[prefix_index_q[INDEX_W-1:0]];
      read_1_q.low <= (prefix_index_q == fanout) ? '0 : low_q[prefix_index_q[INDEX_W-1:0]];
      read_2_q <= read_1_q;
    end
  end

  assign count_2 = {read_2_q.high_valid ? ram_read_data[HIGH_W-1:0] : HIGH_W'(0), read_2_q.low};

  // ==========================================================================
  // PREFIX SUM
  // ==========================================================================
  // The running sum is split into halves, the upper half one cycle behind
  // with the carry of the lower.
  logic [        HALF_ROWS_W-1:0] sum_low_q;
  logic [COUNT_W-HALF_ROWS_W-1:0] sum_high_q;
  logic [COUNT_W-HALF_ROWS_W-1:0] count_high_3_q;
  logic                           carry_3_q;
  logic [          HALF_ROWS_W:0] sum_low_next;
  logic                           sum_3_q;
  logic [               PART_W:0] index_3_q;
  logic                           last_3_q;
  logic [        HALF_ROWS_W-1:0] start_low_3_q;

  assign sum_low_next = {1'b0, sum_low_q} + {1'b0, count_2[HALF_ROWS_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
      sum_3_q    <= 1'b0;
    end else if (flush || prefix_start) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
      sum_3_q    <= 1'b0;
    end else begin
      sum_3_q <= read_2_q.valid;
      if (read_2_q.valid) begin
        sum_low_q <= sum_low_next[HALF_ROWS_W-1:0];
      end
      if (sum_3_q) begin
        sum_high_q <= sum_high_q + count_high_3_q + (COUNT_W - HALF_ROWS_W)'(carry_3_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_2_q.valid) begin
      count_high_3_q <= count_2[COUNT_W-1:HALF_ROWS_W];
      carry_3_q      <= sum_low_next[HALF_ROWS_W];
      index_3_q      <= read_2_q.index;
      last_3_q       <= read_2_q.last;
      start_low_3_q  <= sum_low_q;
    end
  end

  // ==========================================================================
  // BYTE OFFSETS AND LINES
  // ==========================================================================
  typedef struct packed {
    logic               valid;
    logic [PART_W:0]    index;
    logic               last;
    logic [COUNT_W-1:0] rows;
  } rows_stage_t;

  rows_stage_t                             rows_4_q;
  rows_stage_t                             rows_5_q;
  rows_stage_t                             rows_6_q;
  rows_stage_t                             rows_7_q;
  logic        [             OFFSET_W-1:0] sixteen_4;
  logic        [             OFFSET_W-1:0] eight_4;
  logic        [           HALF_BYTES_W:0] bytes_low_5_q;
  logic        [OFFSET_W-HALF_BYTES_W-1:0] sixteen_high_5_q;
  logic        [OFFSET_W-HALF_BYTES_W-1:0] eight_high_5_q;
  logic        [             OFFSET_W-1:0] bytes_6_q;
  logic        [             OFFSET_W-1:0] bytes_7_q;
  logic        [          LINE_ADDR_W-1:0] bytes_line_6;
  logic        [          LINE_ADDR_W-1:0] rows_line_6;
  logic        [            HALF_LINE_W:0] data_low_7_q;
  logic        [            HALF_LINE_W:0] null_low_7_q;
  logic        [LINE_ADDR_W-1:HALF_LINE_W] bytes_line_7_q;
  logic        [LINE_ADDR_W-1:HALF_LINE_W] rows_line_7_q;

  assign sixteen_4 = OFFSET_W'(rows_4_q.rows) << 4;
  assign eight_4 = key1_enable ? (OFFSET_W'(rows_4_q.rows) << 3) : '0;
  assign bytes_line_6 = LINE_ADDR_W'(bytes_6_q >> LINE_OFFSET_W);
  assign rows_line_6 = LINE_ADDR_W'(rows_6_q.rows >> LINE_OFFSET_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_4_q <= '0;
      rows_5_q <= '0;
      rows_6_q <= '0;
      rows_7_q <= '0;
    end else if (flush) begin
      rows_4_q <= '0;
      rows_5_q <= '0;
      rows_6_q <= '0;
      rows_7_q <= '0;
    end else begin
      rows_4_q.valid <= sum_3_q;
      rows_4_q.index <= index_3_q;
      rows_4_q.last  <= last_3_q;
      rows_4_q.rows  <= {sum_high_q, start_low_3_q};
      rows_5_q       <= rows_4_q;
      rows_6_q       <= rows_5_q;
      rows_7_q       <= rows_6_q;
    end
  end

  always_ff @(posedge clk) begin
    bytes_low_5_q <= {1'b0, sixteen_4[HALF_BYTES_W-1:0]} + {1'b0, eight_4[HALF_BYTES_W-1:0]};
    sixteen_high_5_q <= sixteen_4[OFFSET_W-1:HALF_BYTES_W];
    eight_high_5_q <= eight_4[OFFSET_W-1:HALF_BYTES_W];
    bytes_6_q <= {
      sixteen_high_5_q + eight_high_5_q + (OFFSET_W - HALF_BYTES_W)'(bytes_low_5_q[HALF_BYTES_W]),
      bytes_low_5_q[HALF_BYTES_W-1:0]
    };
    bytes_7_q <= bytes_6_q;
    data_low_7_q <= {1'b0, output0_line[HALF_LINE_W-1:0]} + {1'b0, bytes_line_6[HALF_LINE_W-1:0]};
    null_low_7_q <= {1'b0, output2_line[HALF_LINE_W-1:0]} + {1'b0, rows_line_6[HALF_LINE_W-1:0]};
    bytes_line_7_q <= bytes_line_6[LINE_ADDR_W-1:HALF_LINE_W];
    rows_line_7_q <= rows_line_6[LINE_ADDR_W-1:HALF_LINE_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_valid <= 1'b0;
    end else if (flush) begin
      init_valid <= 1'b0;
    end else begin
      init_valid <= rows_7_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rows_7_q.valid) begin
      init.index <= rows_7_q.index;
      init.last <= rows_7_q.last;
      init.start_rows <= rows_7_q.rows;
      init.start_bytes <= bytes_7_q;
      init.data_line <= {
        output0_line[LINE_ADDR_W-1:HALF_LINE_W] +
                         bytes_line_7_q +
                         (LINE_ADDR_W - HALF_LINE_W)'(data_low_7_q[HALF_LINE_W]),
        data_low_7_q[HALF_LINE_W-1:0]
      };
      init.null_line <= {
        output2_line[LINE_ADDR_W-1:HALF_LINE_W] +
                         rows_line_7_q +
                         (LINE_ADDR_W - HALF_LINE_W)'(null_low_7_q[HALF_LINE_W]),
        null_low_7_q[HALF_LINE_W-1:0]
      };
      init.data_slot <= {output0_odd ^ bytes_7_q[LINE_OFFSET_W], bytes_7_q[LINE_OFFSET_W-1:3]};
    end
  end

  // ==========================================================================
  // OFFSET TABLE
  // ==========================================================================
  line_t                    offset_data_q;
  line_addr_t               offset_address_q;
  logic                     offset_full_line;
  logic                     offset_parity_error;
  part_line_t               offset_push_line;
  logic       [GROUP_W-1:0] offset_word;
  logic                     offset_push_ready;
  logic                     unused_offset_ready;

  assign offset_word = rows_7_q.index[GROUP_W-1:0];
  assign offset_full_line = offset_word == GROUP_W'(LINE_WORDS - 1);
  assign offset_push = rows_7_q.valid && (offset_full_line || rows_7_q.last);

  always_comb begin
    offset_push_line.line = offset_address_q;
    offset_push_line.data = offset_data_q;
    offset_push_line.data[offset_word*WORD_W+:WORD_W] = WORD_W'(bytes_7_q);
    offset_push_line.strobe = word_strobe('0, offset_word);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_address_q <= '0;
    end else if (prefix_start) begin
      offset_address_q <= output1_line;
    end else if (offset_push) begin
      offset_address_q <= offset_address_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rows_7_q.valid) begin
      offset_data_q[offset_word*WORD_W+:WORD_W] <= WORD_W'(bytes_7_q);
    end
  end

  rh_partition_queue #(
      .WIDTH ($bits(part_line_t)),
      .DEPTH (OFFSET_DEPTH),
      .PUSHES(1)
  ) u_offset_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (offset_push),
      .push_data   (offset_push_line),
      .room        (offset_push_ready),
      .pop_valid   (offset_valid),
      .pop_ready   (offset_ready),
      .pop_data    (offset_line),
      .count       (offset_count),
      .parity_error(offset_parity_error)
  );

  assign unused_offset_ready = offset_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_done <= 1'b0;
    end else if (flush || prefix_start) begin
      prefix_done <= 1'b0;
    end else if (rows_7_q.valid && rows_7_q.last) begin
      prefix_done <= 1'b1;
    end
  end

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  // A count that never wrapped has nothing in the table to check.
  logic read_used;
  assign read_used = (carry_2_q && high_valid_2_q) ||
      (read_2_q.valid && read_2_q.high_valid);
  assign parity_error = offset_parity_error;

  logic unused_high;
  assign unused_high = ^ram_read_data[WORD_W-1:HIGH_W];

  always_comb begin
    hist_event = '0;
    hist_event.address = RAS_ADDRESS_W'(carry_2_q ? carry_index_2_q : read_2_q.index[INDEX_W-1:0]);
    if (ram_read_valid && read_used && ram_uncorrectable) begin
      hist_event.valid = 1'b1;
      hist_event.kind  = RAS_UNCORRECTABLE;
    end else if (ram_read_valid && read_used && ram_correctable) begin
      hist_event.valid = 1'b1;
      hist_event.kind  = RAS_CORRECTABLE;
    end
  end

endmodule
