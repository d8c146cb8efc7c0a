// Null array of the partitioned records, gathered per partition into output 2 lines.
module rh_partition_nulls
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned PARTITIONS = 256,
    parameter  int unsigned OP_DEPTH   = 16,
    parameter  int unsigned OUT_DEPTH  = 4,
    localparam int unsigned INDEX_W    = $clog2(PARTITIONS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   enable,
    input  logic                                   init_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Each consumer takes its own fields of the prefix result.
    input  part_init_t                             init,
    // verilator lint_on UNUSEDSIGNAL
    // Rows placed by the scatter stage this cycle
    input  logic        [   LANES-1:0]             lane_accept,
    input  part_t       [   LANES-1:0]             lane_partition,
    input  logic        [   LANES-1:0][RANK_W-1:0] lane_rank,
    input  logic        [   LANES-1:0][NULL_W-1:0] lane_flags,
    output logic                                   room,
    // Last partial lines after the pass
    input  logic                                   end_valid,
    input  part_t                                  end_partition,
    // Lines out
    output logic                                   line_valid,
    input  logic                                   line_ready,
    output part_line_t                             line,
    // Errors and state
    output part_event_t                            null_event,
    output logic        [         2:0]             parity_error,    // op, output, staging
    output logic                                   idle,
    input  ras_scrub_t                             scrub,
    output ras_event_t  [LINE_WORDS:0]             scrub_events     // banks, then the line table
);

  localparam int unsigned POSITION_W = LINE_OFFSET_W + 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Null line as it waits for the output, two flag bits a byte
  typedef struct packed {
    line_addr_t                        line;
    logic [LINE_OFFSET_W-1:0]          first;
    logic [LINE_OFFSET_W-1:0]          last;
    logic [LINE_BYTES-1:0][NULL_W-1:0] flags;
  } null_line_t;

  // ==========================================================================
  // INPUT STAGE
  // ==========================================================================
  // Placed rows are taken a cycle late, so the scatter stage's accept logic
  // stays off the partition state. The op queue's room covers the rows and
  // ops still on their way to it.
  logic  [LANES-1:0]                 lane_valid_q;
  part_t [LANES-1:0]                 lane_partition_q;
  logic  [LANES-1:0][    RANK_W-1:0] lane_rank_q;
  logic  [LANES-1:0][    NULL_W-1:0] lane_flags_q;
  logic                              end_valid_q;
  logic  [LANES-1:0][PARTITIONS-1:0] lane_select;
  logic  [LANES-1:0][     LANES-1:0] lane_rank_hot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      end_valid_q  <= 1'b0;
    end else if (flush) begin
      lane_valid_q <= '0;
      end_valid_q  <= 1'b0;
    end else begin
      lane_valid_q <= enable ? lane_accept : '0;
      end_valid_q  <= enable && end_valid;
    end
  end

  // The end of the pass places no rows, so lane 0 carries the partition
  // whose open line is closed and its read mux serves the end op.
  always_ff @(posedge clk) begin
    if (end_valid) begin
      lane_partition_q[0] <= end_partition;
    end else if (lane_accept[0]) begin
      lane_partition_q[0] <= lane_partition[0];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_accept[lane]) begin
        lane_rank_q[lane]  <= lane_rank[lane];
        lane_flags_q[lane] <= lane_flags[lane];
      end
      if ((lane > 0) && lane_accept[lane]) begin
        lane_partition_q[lane] <= lane_partition[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_select[lane]   = PARTITIONS'(1) << lane_partition_q[lane][INDEX_W-1:0];
      lane_rank_hot[lane] = LANES'(1) << lane_rank_q[lane];
    end
  end

  // ==========================================================================
  // PARTITION STATE
  // ==========================================================================
  // Null bytes of a partition's open word wait in flops. Whole words go to
  // the line buffer, and whole lines go out. The first byte of a line is
  // kept with its address in the line table.
  logic [PARTITIONS-1:0][LINE_OFFSET_W-1:0]             position_q;  // byte of the next record
  logic [PARTITIONS-1:0][   WORD_BYTES-1:0][NULL_W-1:0] staging_q;
  logic [PARTITIONS-1:0]                                staging_parity_q;

  // LANE READ
  // Only the ops read a partition's state through the mux, and they end in
  // registers. The state update below works from each partition's own flops.
  logic [     LANES-1:0][LINE_OFFSET_W-1:0]             lane_base;
  logic [     LANES-1:0][   WORD_BYTES-1:0][NULL_W-1:0] lane_staging;
  logic [     LANES-1:0][   POSITION_W-1:0]             lane_position;
  logic [     LANES-1:0]                                lane_staging_parity;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_base[lane] = '0;
      lane_staging[lane] = '0;
      lane_staging_parity[lane] = 1'b0;
      for (int part = 0; part < PARTITIONS; part++) begin
        lane_base[lane] |= lane_select[lane][part] ? position_q[part] : '0;
        lane_staging[lane] |= lane_select[lane][part] ? staging_q[part] : '0;
        lane_staging_parity[lane] |= lane_select[lane][part] && staging_parity_q[part];
      end
      lane_position[lane] = POSITION_W'(lane_base[lane]) + POSITION_W'(lane_rank_q[lane]);
    end
  end

  // ==========================================================================
  // WORD AND LINE OPERATIONS
  // ==========================================================================
  // A lane that fills byte 7 of a word stores the word, taking the bytes of
  // earlier lanes of its partition in this cycle and the rest from staging.
  logic     [        LANES-1:0] op_valid;
  null_op_t [        LANES-1:0] op;
  logic     [LINE_OFFSET_W-1:0] end_position;

  assign end_position = lane_base[0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      op_valid[lane] = lane_valid_q[lane] && (lane_position[lane][WORD_INDEX_W-1:0] == '1);
      op[lane].partition = lane_partition_q[lane];
      op[lane].word = lane_position[lane][LINE_OFFSET_W-1:WORD_INDEX_W];
      op[lane].flags = lane_staging[lane];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (lane_valid_q[earlier] && (lane_partition_q[earlier] == lane_partition_q[lane])) begin
          op[lane].flags[lane_position[earlier][WORD_INDEX_W-1:0]] = lane_flags_q[earlier];
        end
      end
      op[lane].flags[WORD_BYTES-1] = lane_flags_q[lane];
      op[lane].write = 1'b1;
      op[lane].flush = lane_position[lane] == POSITION_W'(LINE_BYTES - 1);
      op[lane].last = LINE_OFFSET_W'(LINE_BYTES - 1);
      op[lane].advance = 1'b1;
    end

    // A partition with no row in its open line yields an empty byte range,
    // and its line is dropped after the table read.
    if (end_valid_q) begin
      op_valid[0] = end_position != '0;
      op[0].word = end_position[LINE_OFFSET_W-1:WORD_INDEX_W];
      op[0].flags = lane_staging[0];
      op[0].write = end_position[WORD_INDEX_W-1:0] != '0;
      op[0].flush = 1'b1;
      op[0].last = end_position - 1'b1;
      op[0].advance = 1'b0;
    end
  end

  // ==========================================================================
  // STATE UPDATE
  // ==========================================================================
  // Each partition gathers the flags of its own rows by rank and places them
  // from its own position, so no read mux is in front of these flops.
  logic [PARTITIONS-1:0][      RANK_W:0]             part_count;
  logic [PARTITIONS-1:0][WORD_BYTES-1:0]             part_byte_write;
  logic [PARTITIONS-1:0][WORD_BYTES-1:0][NULL_W-1:0] part_byte_flags;

  for (genvar part = 0; part < PARTITIONS; part++) begin : g_part
    logic [LANES-1:0][NULL_W-1:0] gathered;  // flags of this partition's rows by rank

    always_comb begin
      gathered = '0;
      part_count[part] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_valid_q[lane] && lane_select[lane][part]) begin
          part_count[part] = part_count[part] + 1'b1;
          for (int rank = 0; rank <= lane; rank++) begin
            gathered[rank] |= lane_rank_hot[lane][rank] ? lane_flags_q[lane] : '0;
          end
        end
      end
      for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
        logic [WORD_INDEX_W-1:0] offset;
        offset = WORD_INDEX_W'(byte_index) - position_q[part][WORD_INDEX_W-1:0];
        part_byte_write[part][byte_index] = (RANK_W + 1)'(offset) < part_count[part];
        part_byte_flags[part][byte_index] = gathered[offset[RANK_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else begin
      for (int part = 0; part < PARTITIONS; part++) begin
        if (init_valid && !init.last && (init.index[INDEX_W-1:0] == INDEX_W'(part))) begin
          position_q[part] <= init.start_rows[LINE_OFFSET_W-1:0];
        end else if (part_count[part] != '0) begin
          position_q[part] <= position_q[part] + LINE_OFFSET_W'(part_count[part]);
        end
      end
    end
  end

  // Every open word is cleared with its partition's start, so its parity
  // covers all of its bytes, also those below the first record of a line.
  logic [PARTITIONS-1:0]                             part_init;
  logic [PARTITIONS-1:0][WORD_BYTES-1:0][NULL_W-1:0] staging_next;

  always_comb begin
    for (int part = 0; part < PARTITIONS; part++) begin
      part_init[part] = init_valid && !init.last && (init.index[INDEX_W-1:0] == INDEX_W'(part));
      for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
        staging_next[part][byte_index] = part_byte_write[part][byte_index] ?
            part_byte_flags[part][byte_index] : staging_q[part][byte_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTITIONS; part++) begin
      if (part_init[part]) begin
        staging_q[part]        <= '0;
        staging_parity_q[part] <= 1'b0;
      end else if (part_byte_write[part] != '0) begin
        staging_q[part]        <= staging_next[part];
        staging_parity_q[part] <= ^staging_next[part];
      end
    end
  end

  // STAGING CHECK
  // The words read for the ops are checked from registers a cycle later, and
  // the result is registered again, to keep the parity tree off the read mux.
  // The damaged op is then still ahead of its line read, which the error stops.
  logic [LANES-1:0]                             check_valid_q;
  logic [LANES-1:0][WORD_BYTES-1:0][NULL_W-1:0] check_word_q;
  logic [LANES-1:0]                             check_parity_q;
  logic                                         staging_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q   <= '0;
      staging_error_q <= 1'b0;
    end else if (flush) begin
      check_valid_q   <= '0;
      staging_error_q <= 1'b0;
    end else begin
      check_valid_q   <= lane_valid_q | LANES'(end_valid_q);
      staging_error_q <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (check_valid_q[lane] && (check_parity_q[lane] ^ (^check_word_q[lane]))) begin
          staging_error_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid_q[lane] || ((lane == 0) && end_valid_q)) begin
        check_word_q[lane]   <= lane_staging[lane];
        check_parity_q[lane] <= lane_staging_parity[lane];
      end
    end
  end

  // ==========================================================================
  // OPERATION QUEUE
  // ==========================================================================
  logic     [LANES-1:0] op_valid_q;
  null_op_t [LANES-1:0] op_q;

  // Ops wait a cycle before they enter the queue, to split the read mux and
  // the queue's lane packing over two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= '0;
    end else if (flush) begin
      op_valid_q <= '0;
    end else begin
      op_valid_q <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid_q[lane] || ((lane == 0) && end_valid_q)) begin
        op_q[lane] <= op[lane];
      end
    end
  end

  logic head_valid;
  null_op_t head;
  logic head_pop;
  logic op_parity_error;
  logic phase_q;  // the word of the head is stored, its line read is next
  logic stop_q;
  logic do_write;
  logic do_read;
  logic out_room;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [$clog2(OP_DEPTH+1)-1:0] unused_op_count;

  rh_partition_queue #(
      .WIDTH  ($bits(null_op_t)),
      .DEPTH  (OP_DEPTH),
      .PUSHES (LANES),
      .RESERVE(3 * LANES)
  ) u_op_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (op_valid_q),
      .push_data   (op_q),
      .room        (room),
      .pop_valid   (head_valid),
      .pop_ready   (head_pop),
      .pop_data    (head),
      .count       (unused_op_count),
      .parity_error(op_parity_error)
  );

  typedef struct packed {
    logic                     valid;
    logic [LINE_OFFSET_W-1:0] last;
    part_t                    partition;
  } read_stage_t;

  read_stage_t read_1_q;
  read_stage_t read_2_q;

  assign out_room = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_1_q.valid) +
      (OUT_COUNT_W + 1)'(read_2_q.valid) < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign do_write = head_valid && head.write && !phase_q && !stop_q;
  assign do_read = head_valid && head.flush && (phase_q || !head.write) && out_room && !stop_q;
  assign head_pop = (do_write && !head.flush) || do_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (flush) begin
      phase_q <= 1'b0;
    end else if (do_write && head.flush) begin
      phase_q <= 1'b1;
    end else if (do_read) begin
      phase_q <= 1'b0;
    end
  end

  // ==========================================================================
  // LINE BUFFER
  // ==========================================================================
  logic  [LINE_WORDS-1:0]             bank_read_valid;
  logic  [LINE_WORDS-1:0][WORD_W-1:0] bank_read_data;
  logic  [LINE_WORDS-1:0]             bank_correctable;
  logic  [LINE_WORDS-1:0]             bank_uncorrectable;
  word_t                              head_bytes;

  always_comb begin
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      head_bytes[byte_index*8+:8] = 8'(head.flags[byte_index]);
    end
  end

  for (genvar bank = 0; bank < LINE_WORDS; bank++) begin : g_bank
    logic       write;
    logic       unused_inject_taken;
    ras_event_t scrub_event;

    assign write = do_write && (head.word == WORD_INDEX_W'(bank));

    rh_ram_1rw #(
        .DATA_W(WORD_W),
        .DEPTH (PARTITIONS),
        .MEMORY(MEM_PARTITION)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .req               (write || do_read),
        .write             (write),
        .address           (head.partition[INDEX_W-1:0]),
        .write_data        (head_bytes),
        .inject            ('0),
        .inject_taken      (unused_inject_taken),
        .scrub             (scrub),
        .scrub_event       (scrub_event),
        .read_valid        (bank_read_valid[bank]),
        .read_data         (bank_read_data[bank]),
        .read_correctable  (bank_correctable[bank]),
        .read_uncorrectable(bank_uncorrectable[bank])
    );

    always_comb begin
      scrub_events[bank] = scrub_event;
      scrub_events[bank].address = 24'({WORD_INDEX_W'(bank), scrub_event.address[INDEX_W-1:0]});
    end
  end

  // ==========================================================================
  // LINE ADDRESSES AND ASSEMBLY
  // ==========================================================================
  logic                           address_valid;
  line_addr_t                     address_line;
  logic       [LINE_OFFSET_W-1:0] address_first;
  logic                           address_correctable;
  logic                           address_uncorrectable;
  logic                           line_empty;
  logic                           read_correctable;
  logic                           read_uncorrectable;
  logic                           out_push;
  null_line_t                     out_entry;
  null_line_t                     out_head;
  logic                           unused_out_room;
  logic                           out_parity_error;

  rh_partition_line_table #(
      .PARTITIONS(PARTITIONS)
  ) u_line_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .init_valid          (init_valid && !init.last),
      .init_index          (init.index[INDEX_W-1:0]),
      .init_line           (init.null_line),
      .init_first          (init.start_rows[LINE_OFFSET_W-1:0]),
      .lookup_valid        (do_read),
      .lookup_index        (head.partition[INDEX_W-1:0]),
      .lookup_advance      (head.advance),
      .result_valid        (address_valid),
      .result_line         (address_line),
      .result_first        (address_first),
      .result_correctable  (address_correctable),
      .result_uncorrectable(address_uncorrectable),
      .scrub               (scrub),
      .scrub_event         (scrub_events[LINE_WORDS])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else if (flush) begin
      read_1_q <= '0;
      read_2_q <= '0;
    end else begin
      read_1_q.valid     <= do_read;
      read_1_q.last      <= head.last;
      read_1_q.partition <= head.partition;
      read_2_q           <= read_1_q;
    end
  end

  always_comb begin
    line_empty = address_first > read_2_q.last;
    out_entry.line = address_line;
    out_entry.first = address_first;
    out_entry.last = read_2_q.last;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      out_entry.flags[byte_index] =
          bank_read_data[byte_index/WORD_BYTES][(byte_index%WORD_BYTES)*8+:NULL_W];
    end
    read_correctable   = address_correctable;
    read_uncorrectable = address_uncorrectable;
    // Words outside the strobes may never have been written in this job.
    for (int word = 0; word < LINE_WORDS; word++) begin
      if (!line_empty && (WORD_INDEX_W'(word) >= address_first[LINE_OFFSET_W-1:WORD_INDEX_W]) &&
          (WORD_INDEX_W'(word) <= read_2_q.last[LINE_OFFSET_W-1:WORD_INDEX_W])) begin
        read_correctable   = read_correctable || bank_correctable[word];
        read_uncorrectable = read_uncorrectable || bank_uncorrectable[word];
      end
    end
  end

  assign out_push = read_2_q.valid && !line_empty && !read_uncorrectable && !stop_q;

  rh_partition_queue #(
      .WIDTH ($bits(null_line_t)),
      .DEPTH (OUT_DEPTH),
      .PUSHES(1)
  ) u_out_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (out_push),
      .push_data   (out_entry),
      .room        (unused_out_room),
      .pop_valid   (line_valid),
      .pop_ready   (line_ready),
      .pop_data    (out_head),
      .count       (out_count),
      .parity_error(out_parity_error)
  );

  always_comb begin
    line.line   = out_head.line;
    line.strobe = byte_strobe(out_head.first, out_head.last);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      line.data[byte_index*8+:8] = 8'(out_head.flags[byte_index]);
    end
  end

  // ==========================================================================
  // ERRORS AND STATE
  // ==========================================================================
  always_comb begin
    null_event = '0;
    null_event.address = RAS_ADDRESS_W'({1'b1, read_2_q.partition});
    if (read_2_q.valid && read_uncorrectable) begin
      null_event.valid = 1'b1;
      null_event.kind  = RAS_UNCORRECTABLE;
    end else if (read_2_q.valid && read_correctable) begin
      null_event.valid = 1'b1;
      null_event.kind  = RAS_CORRECTABLE;
    end
  end

  assign parity_error = {staging_error_q, out_parity_error, op_parity_error};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (flush) begin
      stop_q <= 1'b0;
    end else if ((read_2_q.valid && read_uncorrectable) || (|parity_error)) begin
      stop_q <= 1'b1;
    end
  end

  assign idle = (lane_valid_q == '0) && !end_valid_q && (op_valid_q == '0) && !head_valid &&
      !read_1_q.valid && !read_2_q.valid && !line_valid;

  // Each stored byte holds two flag bits
  logic unused_read;
  always_comb begin
    unused_read = (^bank_read_valid) ^ address_valid;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      unused_read ^= ^bank_read_data[byte_index/WORD_BYTES][(byte_index%WORD_BYTES)*8+NULL_W+:8-NULL_W];
    end
  end

endmodule
