// The 512 KB run buffer: a pool of 2 KB chunks in sixteen banked SECDED slices, read by two drain lanes.
module rh_sort_run_buffer
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input logic     clk,
    input logic     rst_n,
    input logic     abort,
    input job_tag_t job,
    input logic     accepting,  // a pass reads leaf lines of this job
    input logic     wide,       // 24-byte records

    // Read engine data
    input  logic                      rd_data_valid,
    input  rd_data_t                  rd_data,
    output logic     [NUM_LEAVES-1:0] rd_ready,

    // Run formation lines
    input logic  group_write_valid,
    input leaf_t group_write_leaf,
    input line_t group_write_data,
    input logic  group_write_end,

    // Chunks
    input logic alloc_valid,
    input leaf_t alloc_leaf,
    input chunk_request_t alloc_request,
    output logic [NUM_LEAVES-1:0] leaf_room,
    output logic flight_full,
    input logic [NUM_LEAVES-1:0] discard,  // drop the leaf's chunks and lines in flight
    output leaf_count_t [NUM_LEAVES-1:0] leaf_lines,
    output held_t [NUM_LEAVES-1:0] leaf_flight,

    // Last record received per leaf
    output last_key_t [NUM_LEAVES-1:0] leaf_key,
    output logic [NUM_LEAVES-1:0] leaf_key_valid,

    // Drain reads
    input  logic [NUM_LEAVES-1:0]               read_want,
    output logic [NUM_LEAVES-1:0]               read_grant,
    output logic [NUM_LEAVES-1:0]               read_valid,
    output logic [NUM_LEAVES-1:0][BUFFER_W-1:0] read_data,
    output logic [NUM_LEAVES-1:0]               read_poison,

    // RAS
    input  ras_inject_t              inject,
    output logic                     inject_taken,
    output ras_event_t               ras_event,
    input  ras_scrub_t               scrub,
    output ras_event_t  [SLICES-1:0] scrub_events,
    output logic                     corrected
);

  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_LEAVES = NUM_LEAVES / LANES;
  localparam int unsigned LANE_W = $clog2(LANE_LEAVES);

  // ==========================================================================
  // READ ENGINE BEATS
  // ==========================================================================
  // Every line of a leaf command has a chunk, so the leaves are always
  // ready; beats of another job or outside a pass are dropped.
  logic  bus_valid_q;
  leaf_t bus_leaf_q;
  line_t bus_data_q;
  logic  bus_poison_q;
  logic  bus_is_leaf;

  assign rd_ready = '1;

  // Command ends are known from the chunk lists
  logic unused_last;
  assign unused_last = rd_data.last;
  assign bus_is_leaf = (rd_data.stream >= stream_t'(STREAM_LEAF)) &&
      (rd_data.stream < stream_t'(STREAM_LEAF + NUM_LEAVES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= 1'b0;
    end else begin
      bus_valid_q <= !abort && accepting && rd_data_valid && bus_is_leaf && (rd_data.job == job);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid) begin
      bus_leaf_q   <= leaf_t'(rd_data.stream - stream_t'(STREAM_LEAF));
      bus_data_q   <= rd_data.data;
      bus_poison_q <= rd_data.poison || rd_data.error;
    end
  end

  // ==========================================================================
  // CHUNK LISTS
  // ==========================================================================
  logic                            line_valid;
  leaf_t                           line_leaf;
  line_t                           line_data;
  logic                            line_poison;
  chunk_t                          line_chunk;
  chunk_count_t                    line_offset;
  chunk_request_t                  line_entry;
  logic                            line_keep;
  chunk_t         [NUM_LEAVES-1:0] read_chunk;
  chunk_count_t   [NUM_LEAVES-1:0] read_line;
  logic           [  CHUNKS_W-1:0] free_count;
  held_t          [NUM_LEAVES-1:0] held;
  logic           [           2:0] release_valid;
  chunk_t         [           2:0] release_chunk;
  chunk_t                          alloc_chunk;

  assign line_valid  = group_write_valid || bus_valid_q;
  assign line_leaf   = group_write_valid ? group_write_leaf : bus_leaf_q;
  assign line_data   = group_write_valid ? group_write_data : bus_data_q;
  assign line_poison = !group_write_valid && bus_poison_q;

  rh_sort_chunk_list u_chunks (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .alloc_valid    (alloc_valid),
      .alloc_leaf     (alloc_leaf),
      .alloc_request  (alloc_request),
      .leaf_room      (leaf_room),
      .flight_full    (flight_full),
      .write_valid    (line_valid),
      .write_leaf     (line_leaf),
      .write_formation(group_write_valid),
      .write_end      (group_write_end),
      .write_chunk    (line_chunk),
      .write_line     (line_offset),
      .write_info     (line_entry),
      .write_keep     (line_keep),
      .read_grant     (read_grant),
      .read_chunk     (read_chunk),
      .read_line      (read_line),
      .leaf_lines     (leaf_lines),
      .leaf_flight    (leaf_flight),
      .discard        (discard),
      .free_count     (free_count),
      .held           (held),
      .release_valid  (release_valid),
      .release_chunk  (release_chunk),
      .alloc_chunk    (alloc_chunk)
  );

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_chunk_view;
  assign unused_chunk_view = ^{free_count, held, release_valid, release_chunk, alloc_chunk,
                               line_entry.lines, line_entry.run_first};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // LAST RECORD KEY
  // ==========================================================================
  // The last record that lies wholly in each record line. Wide records
  // repeat their layout every three lines of a block, which begins after the
  // block's flag line, and the last record that begins in a line may end in
  // the next one, so the one before it is taken.
  logic [NUM_LEAVES-1:0][1:0] phase_q;
  logic [2:0] key_word;
  word_t [LINE_WORDS-1:0] line_words;
  logic line_record;
  last_key_t line_key;

  assign line_words  = line_data;
  assign line_record = bus_valid_q && !group_write_valid && line_keep && !line_entry.flag;

  always_comb begin
    key_word = 3'd6;
    if (wide) begin
      unique case (phase_q[line_leaf])
        2'd1: key_word = 3'd4;
        2'd2: key_word = 3'd5;
        default: key_word = 3'd3;
      endcase
    end
    line_key.key0  = line_words[key_word];
    line_key.key1  = wide ? line_words[key_word+3'd1] : '0;
    line_key.rowid = wide ? line_words[key_word+3'd2] : line_words[key_word+3'd1];
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_key
    logic here;

    assign here = (line_leaf == leaf_t'(leaf));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[leaf]        <= '0;
        leaf_key_valid[leaf] <= 1'b0;
      end else if (abort) begin
        phase_q[leaf]        <= '0;
        leaf_key_valid[leaf] <= 1'b0;
      end else begin
        if (bus_valid_q && here && line_keep && line_entry.flag) begin
          phase_q[leaf] <= '0;
        end else if (line_record && here) begin
          phase_q[leaf] <= (phase_q[leaf] == 2'd2) ? 2'd0 : phase_q[leaf] + 1'b1;
        end
        if (alloc_valid && (alloc_leaf == leaf_t'(leaf)) && alloc_request.run_first) begin
          leaf_key_valid[leaf] <= 1'b0;
        end else if (line_record && here && line_entry.key_first && (line_offset == '0)) begin
          leaf_key_valid[leaf] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (line_record && here) begin
        leaf_key[leaf] <= line_key;
      end
    end
  end

  // ==========================================================================
  // WRITE STAGE
  // ==========================================================================
  // Chunk c is placed in slice c mod 16, so a leaf's chunks spread over the
  // slices, and each slice is banked by line.
  logic                       write_valid_q;
  slice_t                     write_slice_q;
  slice_addr_t                write_address_q;
  logic        [BUFFER_W-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= line_valid && line_keep && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      write_slice_q   <= slice_t'(line_chunk);
      write_address_q <= {line_chunk[CHUNK_W-1:SLICE_W], line_offset[CHUNK_LINE_W-1:0]};
      write_data_q    <= {{(SIDE_W - 1) {1'b0}}, line_poison, line_data};
    end
  end

  // ==========================================================================
  // DRAIN LANES
  // ==========================================================================
  // Lane 0 serves the even leaves and lane 1 the odd ones, one line each a
  // cycle. A read never takes the bank that the write stage uses in the same
  // cycle, so the banks need no write skid. When both lanes pick one slice,
  // the lanes take turns.
  logic [LANES-1:0] lane_pick;
  logic [LANES-1:0][LANE_W-1:0] lane_index;
  logic [LANES-1:0][LANE_W-1:0] lane_pointer_q;
  logic [LANES-1:0] lane_go;
  leaf_t [LANES-1:0] lane_leaf;
  slice_t [LANES-1:0] lane_slice;
  slice_addr_t [LANES-1:0] lane_address;
  logic lane_turn_q;
  logic lane_clash;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [LANE_LEAVES-1:0] candidate;

    for (genvar index = 0; index < LANE_LEAVES; index++) begin : g_candidate
      localparam int unsigned LEAF = index * LANES + lane;
      logic bank_busy;

      assign bank_busy = write_valid_q && (slice_t'(read_chunk[LEAF]) == write_slice_q) &&
          (read_line[LEAF][0] == write_address_q[0]);
      assign candidate[index] = read_want[LEAF] && !bank_busy;
    end

    // Round robin from the leaf after the last one served
    always_comb begin
      lane_pick[lane]  = 1'b0;
      lane_index[lane] = '0;
      for (int step = LANE_LEAVES - 1; step >= 0; step--) begin
        logic [LANE_W-1:0] index;
        index = lane_pointer_q[lane] + LANE_W'(step);
        if (candidate[index]) begin
          lane_pick[lane]  = 1'b1;
          lane_index[lane] = index;
        end
      end
    end

    assign lane_leaf[lane] = leaf_t'({lane_index[lane], 1'b0}) | leaf_t'(lane);
    assign lane_slice[lane] = slice_t'(read_chunk[lane_leaf[lane]]);
    assign lane_address[lane] = {
      read_chunk[lane_leaf[lane]][CHUNK_W-1:SLICE_W], read_line[lane_leaf[lane]][CHUNK_LINE_W-1:0]
    };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_pointer_q[lane] <= '0;
      end else if (abort) begin
        lane_pointer_q[lane] <= '0;
      end else if (lane_go[lane]) begin
        lane_pointer_q[lane] <= lane_index[lane] + 1'b1;
      end
    end
  end

  assign lane_clash = lane_pick[0] && lane_pick[1] && (lane_slice[0] == lane_slice[1]);
  assign lane_go[0] = lane_pick[0] && !(lane_clash && lane_turn_q);
  assign lane_go[1] = lane_pick[1] && !(lane_clash && !lane_turn_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_turn_q <= 1'b0;
    end else if (lane_clash) begin
      lane_turn_q <= !lane_turn_q;
    end
  end

  always_comb begin
    read_grant = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[lane]) begin
        read_grant[lane_leaf[lane]] = 1'b1;
      end
    end
  end

  // Lane stages to the read data
  logic [LANES-1:0] lane_valid_s1_q;
  logic [LANES-1:0] lane_valid_s2_q;
  leaf_t [LANES-1:0] lane_leaf_s1_q;
  leaf_t [LANES-1:0] lane_leaf_s2_q;
  logic [LANES-1:0][SLICES-1:0] lane_slice_s1_q;  // one-hot

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s1_q <= '0;
      lane_valid_s2_q <= '0;
    end else begin
      lane_valid_s1_q <= lane_go;
      lane_valid_s2_q <= lane_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    lane_leaf_s1_q <= lane_leaf;
    lane_leaf_s2_q <= lane_leaf_s1_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_slice_s1_q[lane] <= SLICES'(1) << lane_slice[lane];
    end
  end

  // ==========================================================================
  // RAMS
  // ==========================================================================
  logic [SLICES-1:0] slice_read;
  slice_addr_t [SLICES-1:0] slice_read_address;
  logic [SLICES-1:0] write_enable;
  logic [SLICES-1:0] write_ready;
  logic [SLICES-1:0] slice_inject_taken;
  logic [SLICES-1:0] slice_correctable_s1;
  logic [SLICES-1:0] slice_uncorrectable_s1;
  logic [SLICES-1:0] slice_correctable;
  logic [SLICES-1:0] slice_uncorrectable;
  logic [SLICES-1:0][BUFFER_W-1:0] slice_data_s1;
  slice_addr_t [SLICES-1:0] read_address_s1;
  slice_addr_t [SLICES-1:0] read_address_s2;

  always_comb begin
    slice_read = '0;
    slice_read_address = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[lane]) begin
        slice_read[lane_slice[lane]] = 1'b1;
        slice_read_address[lane_slice[lane]] = lane_address[lane];
      end
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_ram
    ras_inject_t slice_inject;
    ras_event_t  scrub_event;
    logic        unused_read_valid;

    assign write_enable[slice] = write_valid_q && (write_slice_q == slice_t'(slice));
    assign slice_inject = write_enable[slice] ? inject : '0;

    rh_ram_banked #(
        .DATA_W         (BUFFER_W),
        .DEPTH          (SLICE_LINES),
        .BANKS          (BANKS),
        .SKID_DEPTH     (0),
        .MEMORY         (MEM_RUN_BUFFER),
        .OUTPUT_REGISTER(1'b0)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .read_enable       (slice_read[slice]),
        .read_address      (slice_read_address[slice]),
        .write_enable      (write_enable[slice]),
        .write_ready       (write_ready[slice]),
        .write_address     (write_address_q),
        .write_data        (write_data_q),
        .inject            (slice_inject),
        .inject_taken      (slice_inject_taken[slice]),
        .scrub             (scrub),
        .scrub_event       (scrub_event),
        .read_valid        (unused_read_valid),
        .read_data         (slice_data_s1[slice]),
        .read_correctable  (slice_correctable_s1[slice]),
        .read_uncorrectable(slice_uncorrectable_s1[slice])
    );

    // Log the chunk and its line, chunk c being row c / 16 of slice c mod 16
    always_comb begin
      scrub_events[slice] = scrub_event;
      scrub_events[slice].address = 24'({
        scrub_event.address[SLICE_ADDR_W-1:CHUNK_LINE_W],
        slice_t'(slice),
        scrub_event.address[CHUNK_LINE_W-1:0]
      });
    end

    always_ff @(posedge clk) begin
      if (slice_read[slice]) begin
        read_address_s1[slice] <= slice_read_address[slice];
      end
      read_address_s2[slice] <= read_address_s1[slice];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_correctable   <= '0;
      slice_uncorrectable <= '0;
    end else begin
      slice_correctable   <= slice_correctable_s1;
      slice_uncorrectable <= slice_uncorrectable_s1;
    end
  end

  assign inject_taken = |slice_inject_taken;

  // Lane data to the leaves. The slices decode in stage 1 and only the two
  // lanes register the line, rather than every slice.
  logic [LANES-1:0][BUFFER_W-1:0] lane_data;
  logic [LANES-1:0] lane_poison;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_data
    logic [BUFFER_W-1:0] data_s1;
    logic                poison_s1;

    always_comb begin
      data_s1   = '0;
      poison_s1 = 1'b0;
      for (int slice = 0; slice < SLICES; slice++) begin
        data_s1 |= {BUFFER_W{lane_slice_s1_q[lane][slice]}} & slice_data_s1[slice];
        poison_s1 |= lane_slice_s1_q[lane][slice] && slice_uncorrectable_s1[slice];
      end
      poison_s1 = poison_s1 || data_s1[AXI_DATA_W+SIDE_POISON];
    end

    always_ff @(posedge clk) begin
      if (lane_valid_s1_q[lane]) begin
        lane_data[lane]   <= data_s1;
        lane_poison[lane] <= poison_s1;
      end
    end
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf_data
    assign read_valid[leaf] = lane_valid_s2_q[leaf%LANES] &&
        (lane_leaf_s2_q[leaf%LANES] == leaf_t'(leaf));
    assign read_data[leaf] = lane_data[leaf%LANES];
    assign read_poison[leaf] = lane_poison[leaf%LANES];
  end

  // ==========================================================================
  // RAS EVENTS
  // ==========================================================================
  // Uncorrectable errors win; among slices the lowest reports and the others
  // of the same cycle are only counted as corrected in FLAGS.
  logic   event_found;
  slice_t event_slice;
  logic   event_uncorrectable;

  always_comb begin
    event_found = 1'b0;
    event_slice = '0;
    event_uncorrectable = 1'b0;
    for (int slice = SLICES - 1; slice >= 0; slice--) begin
      if (slice_uncorrectable[slice]) begin
        event_found = 1'b1;
        event_slice = slice_t'(slice);
        event_uncorrectable = 1'b1;
      end
    end
    if (!event_uncorrectable) begin
      for (int slice = SLICES - 1; slice >= 0; slice--) begin
        if (slice_correctable[slice]) begin
          event_found = 1'b1;
          event_slice = slice_t'(slice);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_event <= '0;
      corrected <= 1'b0;
    end else begin
      ras_event.valid <= event_found;
      ras_event.kind <= event_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      ras_event.unit <= UNIT_SORT;
      ras_event.memory <= MEM_RUN_BUFFER;
      ras_event.address <= 24'({
        read_address_s2[event_slice][SLICE_ADDR_W-1:CHUNK_LINE_W],
        event_slice,
        read_address_s2[event_slice][CHUNK_LINE_W-1:0]
      });
      corrected <= |slice_correctable;
    end
  end

  // Write ready is checked by the bound checker: no read takes the bank of
  // the write stage, so a write never waits in a bank skid behind a read.
  logic unused_write_ready;
  assign unused_write_ready = ^write_ready;

endmodule
