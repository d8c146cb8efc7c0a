// PARTITION execution unit: histogram pass, prefix sum, offset table and scatter pass.
module rh_partitioner
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned MAX_FANOUT_LOG2 = 8,
    localparam int unsigned PARTITIONS      = 1 << MAX_FANOUT_LOG2,
    localparam int unsigned INDEX_W         = MAX_FANOUT_LOG2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Jobs
    input  logic                            seq_part_job_valid,
    output logic                            part_seq_job_ready,
    input  unit_job_t                       seq_part_job,
    input  logic                            seq_part_abort,
    output logic                            part_seq_done_valid,
    output unit_done_t                      part_seq_done,
    // Decoder
    output logic                            part_dec_cmd_valid,
    input  logic                            dec_part_cmd_ready,
    output dec_cmd_t                        part_dec_cmd,
    input  logic                            dec_part_done_valid,
    input  unit_done_t                      dec_part_done,
    // Hashed rows
    input  logic                            hash_part_valid,
    output logic                            part_hash_ready,
    input  hashed_beat_t                    hash_part_beat,
    // Write engine
    output logic                            part_wr_line_valid,
    input  logic                            wr_part_line_ready,
    output wr_line_t                        part_wr_line,
    input  logic         [NUM_JOB_TAGS-1:0] wr_part_job_busy,
    // RAS
    output ras_event_t                      part_ras_event,
    input  ras_inject_t                     ras_part_inject,
    output logic                            part_ras_inject_taken,
    input  ras_scrub_t                      ras_part_scrub,
    output ras_report_t                     part_ras_scrub_report,
    // Row offset of each partition, then the total, for the recovery controller
    output logic                            part_rcv_start_valid,
    output logic         [        PART_W:0] part_rcv_start_index,
    output logic         [     COUNT_W-1:0] part_rcv_start_rows
);

  if ((MAX_FANOUT_LOG2 < 4) || (MAX_FANOUT_LOG2 > PART_W)) begin : g_bad_fanout
    $error("rh_partitioner: MAX_FANOUT_LOG2 must be 4 to 8");
  end

  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned ROWS_STEP_W = $clog2(LANES + 1);
  localparam int unsigned CHECK_STEPS = 4;

  typedef enum logic [3:0] {
    PART_IDLE         = 4'd0,
    PART_HIST_COMMAND = 4'd1,
    PART_HIST         = 4'd2,
    PART_HIST_SETTLE  = 4'd3,
    PART_CHECK        = 4'd4,
    PART_PREFIX       = 4'd5,
    PART_SCATTER      = 4'd6,
    PART_END          = 4'd7,   // write out every partition's open line
    PART_DRAIN        = 4'd8,
    PART_FAIL         = 4'd9,   // let the presented line go, then report
    PART_REPORT       = 4'd10,
    PART_HALT         = 4'd11   // page error on the input, wait for the abort
  } state_e;

  // ==========================================================================
  // JOB
  // ==========================================================================
  typedef struct packed {
    job_tag_t                  job;
    opcode_e                   opcode;
    job_config_t               config_word;
    column_t [NUM_COLUMNS-1:0] columns;
    logic [63:0]               rowid_base;
    buffer_t                   output0;
    buffer_t                   output1;
    buffer_t                   output2;
  } job_t;

  state_e state_q;
  state_e state_next;
  job_t   job_q;
  logic   job_take;
  logic   abort;
  logic   fail_now;
  logic   unit_flush;
  logic   stage_fail_q;  // the job failed last cycle
  logic   stage_flush;

  assign abort = seq_part_abort;
  assign part_seq_job_ready = (state_q == PART_IDLE);
  assign job_take = seq_part_job_valid && part_seq_job_ready && !abort;
  assign unit_flush = abort || fail_now;

  // STAGE FLUSH
  // The histogram, combine and null stages flush a cycle after a failure,
  // because a late error reaches the fail too close to the end of the cycle
  // for the flush's fan-out. In that cycle everything they send out is
  // masked, so nothing more of the job leaves them, as if they had flushed
  // with the fail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_fail_q <= 1'b0;
    end else begin
      stage_fail_q <= fail_now;
    end
  end

  assign stage_flush = abort || stage_fail_q;

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_q.job         <= seq_part_job.job;
      job_q.opcode      <= seq_part_job.opcode;
      job_q.config_word <= seq_part_job.params.config_word;
      job_q.columns     <= seq_part_job.params.side_a_columns;
      job_q.rowid_base  <= seq_part_job.params.side_a_rowid_base;
      job_q.output0     <= seq_part_job.output0;
      job_q.output1     <= seq_part_job.params.output1;
      job_q.output2     <= seq_part_job.params.output2;
    end
  end

  logic             key1_enable;
  logic             output_nulls;
  logic  [     3:0] fanout_log2;
  logic  [     5:0] radix_shift;
  part_t            fanout_mask;
  logic  [PART_W:0] fanout;

  assign key1_enable  = job_q.config_word.key1_enable;
  assign output_nulls = job_q.config_word.output_nulls;
  assign fanout_log2  = job_q.config_word.fanout_log2;
  assign radix_shift  = job_q.config_word.radix_shift;
  assign fanout_mask  = PART_W'((9'd1 << fanout_log2) - 9'd1);
  assign fanout       = (PART_W + 1)'(1) << fanout_log2;

  // ==========================================================================
  // DECODER COMMANDS
  // ==========================================================================
  logic command_pending_q;  // a command of the current pass is still to be taken
  logic command_take;
  logic decoder_done_q;
  logic scatter_pass_q;

  assign part_dec_cmd_valid = command_pending_q;
  assign command_take = part_dec_cmd_valid && dec_part_cmd_ready;

  always_comb begin
    part_dec_cmd = '0;
    part_dec_cmd.side = 1'b0;
    part_dec_cmd.job = job_q.job;
    part_dec_cmd.opcode = job_q.opcode;
    part_dec_cmd.config_word = job_q.config_word;
    part_dec_cmd.columns = job_q.columns;
    part_dec_cmd.rowid_base = job_q.rowid_base;
  end

  // ==========================================================================
  // INPUT QUEUE
  // ==========================================================================
  logic                                     input_open;  // the current pass still takes beats
  logic                                     input_last_q;  // the pass's last beat is queued
  logic                                     input_valid;
  logic                                     input_pop;
  hashed_beat_t                             input_beat;
  logic                                     input_room;
  logic                                     input_parity_error;
  logic         [$clog2(INPUT_DEPTH+1)-1:0] unused_input_count;

  assign input_open = ((state_q == PART_HIST) ||
                       (scatter_pass_q && ((state_q == PART_PREFIX) ||
                                           (state_q == PART_SCATTER)))) && !input_last_q;
  assign part_hash_ready = input_open && input_room;

  rh_partition_queue #(
      .WIDTH ($bits(hashed_beat_t)),
      .DEPTH (INPUT_DEPTH),
      .PUSHES(1)
  ) u_input_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (unit_flush),
      .push_valid  (hash_part_valid && part_hash_ready),
      .push_data   (hash_part_beat),
      .room        (input_room),
      .pop_valid   (input_valid),
      .pop_ready   (input_pop),
      .pop_data    (input_beat),
      .count       (unused_input_count),
      .parity_error(input_parity_error)
  );

  // ==========================================================================
  // BEAT STAGE
  // ==========================================================================
  typedef struct packed {
    logic                                           error;
    logic                                           poison;
    part_t [LANES-1:0]                              partition;
    logic [LANES-1:0][RECORD_WORDS-1:0][WORD_W-1:0] words;
    logic [LANES-1:0][NULL_W-1:0]                   flags;
  } beat_t;

  logic                              beat_valid_q;
  logic                              beat_clean_q;  // beat_q has no error or poison
  logic                              beat_valid_next;
  logic                              beat_clean_next;
  logic  [LANES-1:0]                 beat_remaining_next;
  logic                              placing_q;  // scatter state and a beat with rows
  logic                              placing_next;
  logic  [LANES-1:0]                 place_lanes_q;  // beat_remaining_q while placing
  beat_t                             beat_q;
  logic  [LANES-1:0][PARTITIONS-1:0] beat_select_q;
  logic  [LANES-1:0]                 beat_remaining_q;
  beat_t                             beat_next;
  logic  [LANES-1:0][PARTITIONS-1:0] select_next;
  logic                              beat_rows;  // the beat carries rows to place
  logic                              beat_finish;
  logic  [LANES-1:0]                 lane_accept;
  logic  [LANES-1:0][    RANK_W-1:0] lane_rank;
  logic                              counting;
  logic                              placing;

  always_comb begin
    beat_next.error  = input_beat.error;
    beat_next.poison = input_beat.poison;
    for (int lane = 0; lane < LANES; lane++) begin
      hashed_row_t row;
      row = input_beat.rows[lane];
      beat_next.partition[lane] = PART_W'(row.hash[63:HASH_PART_LSB] >> radix_shift) & fanout_mask;
      beat_next.words[lane][0] = row.key0_null ? '0 : row.key0;
      beat_next.words[lane][1] = key1_enable ? (row.key1_null ? '0 : row.key1) : row.rowid;
      beat_next.words[lane][2] = row.rowid;
      beat_next.flags[lane] = {key1_enable && row.key1_null, row.key0_null};
      select_next[lane] = PARTITIONS'(1) << beat_next.partition[lane][INDEX_W-1:0];
    end
  end

  assign beat_rows = beat_valid_q && beat_clean_q;
  assign counting  = (state_q == PART_HIST) && beat_rows;

  always_comb begin
    beat_finish = 1'b0;
    if (beat_valid_q && (beat_q.poison || beat_q.error)) begin
      beat_finish = 1'b0;
    end else if (counting) begin
      beat_finish = 1'b1;
    end else if (placing) begin
      beat_finish = (beat_remaining_q & ~lane_accept) == '0;
    end
  end

  assign input_pop = input_valid && (!beat_valid_q || beat_finish) &&
      ((state_q == PART_HIST) || (state_q == PART_SCATTER));

  always_comb begin
    beat_valid_next     = beat_valid_q;
    beat_remaining_next = beat_remaining_q;
    if (unit_flush) begin
      beat_valid_next     = 1'b0;
      beat_remaining_next = '0;
    end else if (input_pop) begin
      beat_valid_next     = 1'b1;
      beat_remaining_next = input_beat.lane_valid;
    end else if (beat_finish) begin
      beat_valid_next     = 1'b0;
      beat_remaining_next = '0;
    end else if (placing) begin
      beat_remaining_next = beat_remaining_q & ~lane_accept;
    end
    beat_clean_next = input_pop ? (!input_beat.poison && !input_beat.error) : beat_clean_q;
    placing_next = (state_next == PART_SCATTER) && beat_valid_next && beat_clean_next;
  end

  // Placing and the lanes still to place come straight from flops, as the
  // scatter stage's accept and the next beat's load both follow them in the
  // same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q     <= 1'b0;
      beat_remaining_q <= '0;
      beat_clean_q     <= 1'b0;
      placing_q        <= 1'b0;
      place_lanes_q    <= '0;
    end else begin
      beat_valid_q     <= beat_valid_next;
      beat_remaining_q <= beat_remaining_next;
      beat_clean_q     <= beat_clean_next;
      placing_q        <= placing_next;
      place_lanes_q    <= placing_next ? beat_remaining_next : '0;
    end
  end

  assign placing = placing_q;

  always_ff @(posedge clk) begin
    if (input_pop) begin
      beat_q        <= beat_next;
      beat_select_q <= select_next;
    end
  end

  // ==========================================================================
  // ROW COUNTS
  // ==========================================================================
  logic [ROWS_STEP_W-1:0] count_step;
  logic [ROWS_STEP_W-1:0] place_step;
  logic [ROWS_STEP_W-1:0] place_step_q;
  logic [           63:0] rows_in;
  logic [           63:0] rows_out;
  logic                   rows_in_settled;
  logic                   unused_rows_out_settled;

  always_comb begin
    count_step = '0;
    place_step = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count_step = count_step + ROWS_STEP_W'(counting && beat_remaining_q[lane]);
      place_step = place_step + ROWS_STEP_W'(placing && lane_accept[lane]);
    end
  end

  rh_partition_counter #(
      .STEP_W(ROWS_STEP_W)
  ) u_rows_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (job_take),
      .step   (count_step),
      .value  (rows_in),
      .settled(rows_in_settled)
  );

  // The rows placed are counted a cycle late, which keeps the adder off the
  // scatter stage's accept. The report comes many cycles after the last one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_step_q <= '0;
    end else if (job_take) begin
      place_step_q <= '0;
    end else begin
      place_step_q <= place_step;
    end
  end

  rh_partition_counter #(
      .STEP_W(ROWS_STEP_W)
  ) u_rows_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (job_take),
      .step   (place_step_q),
      .value  (rows_out),
      .settled(unused_rows_out_settled)
  );

  // ==========================================================================
  // HISTOGRAM AND PREFIX SUM
  // ==========================================================================
  logic              count_idle;
  logic              prefix_start;
  logic              prefix_done;
  logic              init_valid;
  logic              hist_init_valid;
  logic              hist_offset_valid;
  part_event_t       hist_stage_event;
  logic              hist_stage_parity_error;
  part_init_t        init;
  logic              offset_valid;
  logic              offset_ready;
  part_line_t        offset_line;
  part_event_t       hist_event;
  logic              hist_parity_error;
  ras_event_t        hist_scrub_event;
  logic        [1:0] check_step_q;
  logic              check_fail;

  assign prefix_start = (state_q == PART_CHECK) && (check_step_q == 2'(CHECK_STEPS - 1)) &&
      !check_fail;

  rh_partition_histogram #(
      .PARTITIONS(PARTITIONS)
  ) u_histogram (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (stage_flush),
      .job_start   (job_take),
      .fanout_log2 (fanout_log2),
      .key1_enable (key1_enable),
      .output0_line(job_q.output0.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .output1_line(job_q.output1.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .output2_line(job_q.output2.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .output0_odd (job_q.output0.address[LINE_OFFSET_W]),
      .count_valid (counting),
      .lane_valid  (beat_remaining_q),
      .lane_select (beat_select_q),
      .count_idle  (count_idle),
      .prefix_start(prefix_start),
      .prefix_done (prefix_done),
      .init_valid  (hist_init_valid),
      .init        (init),
      .offset_valid(hist_offset_valid),
      .offset_ready(offset_ready),
      .offset_line (offset_line),
      .hist_event  (hist_stage_event),
      .parity_error(hist_stage_parity_error),
      .scrub       (ras_part_scrub),
      .scrub_event (hist_scrub_event)
  );

  assign init_valid = hist_init_valid && !stage_fail_q;
  assign offset_valid = hist_offset_valid && !stage_fail_q;
  assign part_rcv_start_valid = init_valid;

  always_comb begin
    hist_event = hist_stage_event;
    hist_event.valid = hist_stage_event.valid && !stage_fail_q;
  end

  assign hist_parity_error = hist_stage_parity_error && !stage_fail_q;
  assign part_rcv_start_index = init.index;
  assign part_rcv_start_rows  = init.start_rows;

  // ==========================================================================
  // SIZE CHECK
  // ==========================================================================
  rh_partition_size_check u_size_check (
      .clk         (clk),
      .enable      (state_q == PART_CHECK),
      .rows        (rows_in),
      .key1_enable (key1_enable),
      .output_nulls(output_nulls),
      .fanout      (fanout),
      .capacity0   (job_q.output0.capacity),
      .capacity1   (job_q.output1.capacity),
      .capacity2   (job_q.output2.capacity),
      .too_small   (check_fail)
  );

  // ==========================================================================
  // SCATTER
  // ==========================================================================
  logic                              flush_room;
  logic                              null_room;
  logic       [BANKS-1:0][LANES-1:0] slot_full;
  logic       [LANES-1:0]            record_valid;
  record_t    [LANES-1:0]            record;
  logic       [LANES-1:0]            flush_valid;
  flush_req_t [LANES-1:0]            flush_req;
  logic                              release_valid;
  part_t                             release_partition;
  logic                              release_half;
  logic                              wanted_valid;
  part_t                             wanted_partition;
  logic                              end_valid;
  logic       [ PART_W:0]            end_index_q;
  part_t                             end_partition;

  assign end_valid = (state_q == PART_END) && flush_room && null_room;
  assign end_partition = end_index_q[PART_W-1:0];

  rh_partition_scatter #(
      .PARTITIONS(PARTITIONS)
  ) u_scatter (
      .clk              (clk),
      .rst_n            (rst_n),
      .key1_enable      (key1_enable),
      .init_valid       (init_valid),
      .init             (init),
      .beat_valid       (placing),
      .lane_valid       (place_lanes_q),
      .lane_partition   (beat_q.partition),
      .lane_select      (beat_select_q),
      .load             (input_pop),
      .load_partition   (beat_next.partition),
      .load_select      (select_next),
      .lane_words       (beat_q.words),
      .lane_accept      (lane_accept),
      .lane_rank        (lane_rank),
      .slot_full        (slot_full),
      .flush_room       (flush_room),
      .null_room        (null_room),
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
      .end_partition    (end_partition)
  );

  // ==========================================================================
  // WRITE-COMBINING BUFFER AND NULL ARRAY
  // ==========================================================================
  logic                       data_valid;
  logic                       combine_valid;
  part_event_t                combine_stage_event;
  logic        [         2:0] combine_stage_parity_error;
  ras_inject_t                combine_inject;
  logic                       nulls_stage_valid;
  part_event_t                null_stage_event;
  logic        [         2:0] null_stage_parity_error;
  logic                       data_ready;
  part_line_t                 data_line;
  part_event_t                combine_event;
  logic        [         2:0] combine_parity_error;
  logic                       combine_idle;
  logic                       nulls_valid;
  logic                       nulls_ready;
  part_line_t                 nulls_line;
  part_event_t                null_event;
  logic        [         2:0] null_parity_error;
  logic                       null_idle;
  ras_event_t  [     BANKS:0] combine_scrub_events;
  ras_event_t  [LINE_WORDS:0] null_scrub_events;

  rh_partition_combine #(
      .PARTITIONS(PARTITIONS)
  ) u_combine (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (stage_flush),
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
      .line_valid       (combine_valid),
      .line_ready       (data_ready),
      .line             (data_line),
      .inject           (combine_inject),
      .inject_taken     (part_ras_inject_taken),
      .combine_event    (combine_stage_event),
      .parity_error     (combine_stage_parity_error),
      .idle             (combine_idle),
      .scrub            (ras_part_scrub),
      .scrub_events     (combine_scrub_events)
  );

  rh_partition_nulls #(
      .PARTITIONS(PARTITIONS)
  ) u_nulls (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (stage_flush),
      .enable        (output_nulls),
      .init_valid    (init_valid),
      .init          (init),
      .lane_accept   (lane_accept),
      .lane_partition(beat_q.partition),
      .lane_rank     (lane_rank),
      .lane_flags    (beat_q.flags),
      .room          (null_room),
      .end_valid     (end_valid),
      .end_partition (end_partition),
      .line_valid    (nulls_stage_valid),
      .line_ready    (nulls_ready),
      .line          (nulls_line),
      .null_event    (null_stage_event),
      .parity_error  (null_stage_parity_error),
      .idle          (null_idle),
      .scrub         (ras_part_scrub),
      .scrub_events  (null_scrub_events)
  );

  assign combine_inject = stage_fail_q ? '0 : ras_part_inject;
  assign data_valid = combine_valid && !stage_fail_q;
  assign nulls_valid = nulls_stage_valid && !stage_fail_q;
  assign combine_parity_error = stage_fail_q ? '0 : combine_stage_parity_error;
  assign null_parity_error = stage_fail_q ? '0 : null_stage_parity_error;

  always_comb begin
    combine_event = combine_stage_event;
    combine_event.valid = combine_stage_event.valid && !stage_fail_q;
    null_event = null_stage_event;
    null_event.valid = null_stage_event.valid && !stage_fail_q;
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic out_busy;
  logic out_parity_error;

  rh_partition_output u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .job               (job_q.job),
      .offset_valid      (offset_valid),
      .offset_ready      (offset_ready),
      .offset_line       (offset_line),
      .data_valid        (data_valid),
      .data_ready        (data_ready),
      .data_line         (data_line),
      .nulls_valid       (nulls_valid),
      .nulls_ready       (nulls_ready),
      .nulls_line        (nulls_line),
      .part_wr_line_valid(part_wr_line_valid),
      .wr_part_line_ready(wr_part_line_ready),
      .part_wr_line      (part_wr_line),
      .busy              (out_busy),
      .parity_error      (out_parity_error)
  );

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  localparam int unsigned SOURCES = 4;
  localparam int unsigned FIFOS = 9;
  part_event_t [SOURCES-1:0] source_event;
  logic        [  FIFOS-1:0] fifo_parity_error;
  mem_e        [SOURCES-1:0] source_memory;
  logic                      parity_error;
  logic                      uncorrectable_now;
  logic                      corrected_now;
  logic                      job_running;
  logic                      poison_now;

  // FIFO numbers of the log, lowest first
  assign fifo_parity_error = {
    out_parity_error, null_parity_error, combine_parity_error, hist_parity_error, input_parity_error
  };
  assign parity_error = fifo_parity_error != '0;

  always_comb begin
    source_event[0] = hist_event;
    source_event[1] = combine_event;
    source_event[2] = null_event;
    source_event[3] = '0;
    source_event[3].valid = parity_error;
    source_event[3].kind = RAS_PARITY;
    for (int fifo = FIFOS - 1; fifo >= 0; fifo--) begin
      if (fifo_parity_error[fifo]) begin
        source_event[3].address = RAS_ADDRESS_W'(fifo);
      end
    end
    source_memory[0] = MEM_PARTITION;
    source_memory[1] = MEM_PARTITION;
    source_memory[2] = MEM_PARTITION;
    source_memory[3] = MEM_FIFO;
    uncorrectable_now = parity_error;
    corrected_now = 1'b0;
    for (int source = 0; source < SOURCES - 1; source++) begin
      if (source_event[source].valid && (source_event[source].kind == RAS_UNCORRECTABLE)) begin
        uncorrectable_now = 1'b1;
      end
      if (source_event[source].valid && (source_event[source].kind == RAS_CORRECTABLE)) begin
        corrected_now = 1'b1;
      end
    end
  end

  rh_partition_ras #(
      .SOURCES(SOURCES)
  ) u_ras (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_event  (source_event),
      .source_memory (source_memory),
      .part_ras_event(part_ras_event)
  );

  // Scrub findings belong to no job and are only reported
  rh_ras_collect #(
      .SOURCES(BANKS + LINE_WORDS + 3)
  ) u_scrub_collect (
      .clk   (clk),
      .rst_n (rst_n),
      .events({null_scrub_events, combine_scrub_events, hist_scrub_event}),
      .report(part_ras_scrub_report)
  );

  assign job_running = (state_q != PART_IDLE) && (state_q != PART_FAIL) &&
      (state_q != PART_REPORT) && (state_q != PART_HALT);
  assign poison_now = beat_valid_q && beat_q.poison &&
      ((state_q == PART_HIST) || (state_q == PART_SCATTER));
  assign fail_now = job_running && !abort && (uncorrectable_now || poison_now);

  // ==========================================================================
  // CONTROL
  // ==========================================================================
  logic       corrected_q;
  logic [7:0] code_q;
  logic       drained;

  assign drained = combine_idle && null_idle && !offset_valid && !out_busy;

  always_comb begin
    state_next = state_q;
    if (abort) begin
      state_next = PART_IDLE;
    end else if (fail_now) begin
      state_next = PART_FAIL;
    end else begin
      case (state_q)
        PART_IDLE: begin
          if (job_take) begin
            state_next = PART_HIST_COMMAND;
          end
        end
        PART_HIST_COMMAND: begin
          if (command_take) begin
            state_next = PART_HIST;
          end
        end
        PART_HIST: begin
          if (beat_valid_q && beat_q.error) begin
            state_next = PART_HALT;
          end else if (input_last_q && !input_valid && !beat_valid_q && decoder_done_q) begin
            state_next = PART_HIST_SETTLE;
          end
        end
        PART_HIST_SETTLE: begin
          if (count_idle && rows_in_settled) begin
            state_next = PART_CHECK;
          end
        end
        PART_CHECK: begin
          if (check_step_q == 2'(CHECK_STEPS - 1)) begin
            state_next = check_fail ? PART_REPORT : PART_PREFIX;
          end
        end
        PART_PREFIX: begin
          if (prefix_done) begin
            state_next = PART_SCATTER;
          end
        end
        PART_SCATTER: begin
          if (beat_valid_q && beat_q.error) begin
            state_next = PART_HALT;
          end else if (input_last_q && !input_valid && !beat_valid_q && decoder_done_q &&
                       !command_pending_q) begin
            state_next = PART_END;
          end
        end
        PART_END: begin
          if (end_valid && (end_index_q == fanout - 1'b1)) begin
            state_next = PART_DRAIN;
          end
        end
        PART_DRAIN: begin
          if (drained) begin
            state_next = PART_REPORT;
          end
        end
        PART_FAIL: begin
          if (!out_busy) begin
            state_next = PART_REPORT;
          end
        end
        PART_REPORT: state_next = PART_IDLE;
        PART_HALT:   state_next = PART_HALT;
        default:     state_next = PART_IDLE;
      endcase
    end
  end

  // The end index is used only in PART_END, which it enters cleared, so it
  // is kept apart from the fail and abort, which come late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_index_q <= '0;
    end else if ((state_q == PART_SCATTER) && !beat_valid_q && input_last_q && !input_valid &&
                 decoder_done_q && !command_pending_q) begin
      end_index_q <= '0;
    end else if ((state_q == PART_END) && end_valid) begin
      end_index_q <= end_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PART_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending_q <= 1'b0;
      decoder_done_q    <= 1'b0;
      scatter_pass_q    <= 1'b0;
      input_last_q      <= 1'b0;
      check_step_q      <= '0;
      corrected_q       <= 1'b0;
      code_q            <= CC_SUCCESS;
    end else if (abort) begin
      command_pending_q <= 1'b0;
      decoder_done_q    <= 1'b0;
      scatter_pass_q    <= 1'b0;
      input_last_q      <= 1'b0;
    end else begin
      if (command_take) begin
        command_pending_q <= 1'b0;
      end
      if (dec_part_done_valid) begin
        decoder_done_q <= 1'b1;
      end
      if (hash_part_valid && part_hash_ready && hash_part_beat.last) begin
        input_last_q <= 1'b1;
      end
      if (job_running && corrected_now) begin
        corrected_q <= 1'b1;
      end

      if (fail_now) begin
        code_q <= CC_ECC_ERROR;
      end else begin
        case (state_q)
          PART_IDLE: begin
            if (job_take) begin
              command_pending_q <= 1'b1;
              decoder_done_q    <= 1'b0;
              scatter_pass_q    <= 1'b0;
              input_last_q      <= 1'b0;
              corrected_q       <= 1'b0;
              code_q            <= CC_SUCCESS;
            end
          end
          PART_HIST_SETTLE: begin
            if (count_idle && rows_in_settled) begin
              check_step_q <= '0;
            end
          end
          PART_CHECK: begin
            check_step_q <= check_step_q + 1'b1;
            if (check_step_q == 2'(CHECK_STEPS - 1)) begin
              if (check_fail) begin
                code_q <= CC_OVERFLOW;
              end else begin
                command_pending_q <= 1'b1;
                decoder_done_q    <= 1'b0;
                scatter_pass_q    <= 1'b1;
                input_last_q      <= 1'b0;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // DONE REPORT
  // ==========================================================================
  always_comb begin
    part_seq_done_valid = (state_q == PART_REPORT);
    part_seq_done = '0;
    part_seq_done.code = code_q;
    part_seq_done.flags[FLAG_CORRECTED] = corrected_q;
    part_seq_done.rows_in = rows_in;
    part_seq_done.rows_out = (code_q == CC_SUCCESS) ? rows_out : '0;
  end

  logic unused_inputs;
  assign unused_inputs = (^wr_part_job_busy) ^ (^dec_part_done) ^ (^seq_part_job.join_type) ^
      input_beat.last;

endmodule
