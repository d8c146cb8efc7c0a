// Recovery controller: runs a PROBE on a table marked for recovery as a series of internal jobs.
module rh_recovery_controller
  import rh_pkg::*;
  import rh_frontend_pkg::*;
  import rh_recovery_pkg::*;
#(
    parameter int unsigned PART_INDEX_W = 9,
    parameter int unsigned PART_ROWS_W  = 44
) (
    input logic clk,
    input logic rst_n,

    // Front end
    input  logic          fe_rcv_job_valid,
    output logic          rcv_fe_job_ready,
    input  job_dispatch_t fe_rcv_job,
    output logic          rcv_fe_done_valid,
    output job_done_t     rcv_fe_done,
    input  logic          fe_rcv_abort_valid,
    input  logic          fe_rcv_abort_silent,
    input  logic          fe_rcv_table_held,
    input  ring_t         fe_rcv_table_owner,

    // Sequencer
    output logic          rcv_seq_job_valid,
    input  logic          seq_rcv_job_ready,
    output job_dispatch_t rcv_seq_job,
    output logic          rcv_seq_job_internal,
    input  logic          seq_rcv_done_valid,
    input  job_done_t     seq_rcv_done,
    output logic          rcv_seq_abort_valid,
    output logic          rcv_seq_abort_silent,
    output logic          rcv_seq_table_invalidate,
    input  logic          seq_rcv_table_invalid,
    input  logic          seq_rcv_table_recovery,

    // Saved BUILD parameters
    output logic                              rcv_seq_build_read_valid,
    output logic          [BUILD_INDEX_W-1:0] rcv_seq_build_read_index,
    input  logic                              seq_rcv_build_valid,
    input  build_record_t                     seq_rcv_build,
    input  logic                              seq_rcv_build_uncorrectable,
    input  logic          [BUILD_COUNT_W-1:0] seq_rcv_build_count,

    // Partitioner offsets, in rows
    input logic                    part_rcv_start_valid,
    input logic [PART_INDEX_W-1:0] part_rcv_start_index,
    input logic [ PART_ROWS_W-1:0] part_rcv_start_rows,

    // Sort unit in its merge-join pass
    input logic sort_rcv_join_active,

    // Row filter and write stream splice
    output rcv_field_t                      rcv_filter_field,
    output logic                            rcv_splice_track,
    output logic                            rcv_splice_clear,
    output logic       [NUM_WR_STREAMS-1:0] rcv_splice_arm
);

  localparam int unsigned STREAM_RECORDS = 0;
  localparam int unsigned STREAM_NULLS = 1;
  localparam int unsigned SIDE_BUILD = 0;
  localparam int unsigned SIDE_PROBE = 1;
  localparam logic [RCV_INDEX_W-1:0] LAST_INDEX = RCV_INDEX_W'(RCV_FANOUT - 1);
  localparam logic [RCV_LEVEL_W-1:0] LAST_LEVEL = RCV_LEVEL_W'(RCV_LEVELS);

  typedef enum logic [3:0] {
    RCV_IDLE      = 4'd0,
    RCV_BEGIN     = 4'd1,
    RCV_READ      = 4'd2,
    RCV_READ_WAIT = 4'd3,
    RCV_CALC      = 4'd4,
    RCV_CALC_WAIT = 4'd5,
    RCV_CHECK     = 4'd6,
    RCV_PREPARE   = 4'd7,
    RCV_ISSUE     = 4'd8,
    RCV_WAIT      = 4'd9,
    RCV_RESULT    = 4'd10,
    RCV_VISIT     = 4'd11,
    RCV_ADVANCE   = 4'd12,
    RCV_FAIL      = 4'd13,
    RCV_REPORT    = 4'd14,
    RCV_SEEK      = 4'd15
  } rcv_state_e;

  rcv_state_e state_q;
  logic       busy;

  assign busy = state_q != RCV_IDLE;

  // ==========================================================================
  // DIVERSION
  // ==========================================================================
  // A job is looked at for a cycle while the sequencer is idle, so the table
  // state it is checked against cannot change under it. The sequencer would
  // refuse exactly these PROBEs as UNSUPPORTED.
  logic                     decided_q;
  logic                     divert_check_q;
  logic                     holder;
  table_state_e             table_state;
  logic         [      7:0] check_code;
  logic                     check_is_probe;
  logic                     divert;
  logic                     pass_fire;
  logic                     divert_fire;

  // verilator lint_off PINCONNECTEMPTY
  // Only the outcome and the opcode class of the check are needed here.
  rh_job_check u_check (
      .job              (fe_rcv_job),
      .holder           (holder),
      .table_state      (table_state),
      .build_count      ('0),
      .check_code       (check_code),
      .check_detail     (),
      .check_invalidate (),
      .is_build         (),
      .is_probe         (check_is_probe),
      .takes_table      (),
      .exec_select      (),
      .output0          ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign holder = fe_rcv_table_held && (fe_rcv_table_owner == fe_rcv_job.ring);

  always_comb begin
    table_state = TABLE_VALID;
    if (seq_rcv_table_invalid) begin
      table_state = TABLE_INVALID;
    end else if (seq_rcv_table_recovery) begin
      table_state = TABLE_RECOVERY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q      <= 1'b0;
      divert_check_q <= 1'b0;
    end else begin
      decided_q      <= !busy && fe_rcv_job_valid && seq_rcv_job_ready && !pass_fire
                      && !divert_fire;
      divert_check_q <= check_is_probe && (check_code == CC_UNSUPPORTED);
    end
  end

  assign divert      = divert_check_q && holder && seq_rcv_table_recovery;
  assign pass_fire   = !busy && decided_q && !divert && fe_rcv_job_valid && seq_rcv_job_ready;
  assign divert_fire = !busy && decided_q && divert && fe_rcv_job_valid && seq_rcv_job_ready;

  // ==========================================================================
  // RECOVERED PROBE
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Only the fields that shape the internal jobs are read.
  job_dispatch_t probe_q;
  // verilator lint_on UNUSEDSIGNAL
  buffer_t       probe_output0;
  logic          key1_enable;
  join_e         join_type;

  always_ff @(posedge clk) begin
    if (divert_fire) begin
      probe_q <= fe_rcv_job;
    end
  end

  // Output 0 of a ring-mode descriptor is BUFFER2
  assign probe_output0.address  = probe_q.desc.control.chain ? probe_q.params.output0.address
                                                             : probe_q.desc.buffer2;
  assign probe_output0.capacity = probe_q.params.output0.capacity;
  assign key1_enable            = probe_q.params.config_word.key1_enable;
  assign join_type              = probe_q.desc.control.join_type;

  // ==========================================================================
  // ABORT
  // ==========================================================================
  // An abort that arrives between internal jobs is kept and ends recovery at
  // the next step. One that arrives as a job is handed over is sent again,
  // because the sequencer ignores aborts while idle.
  logic abort_q;
  logic silent_q;
  logic resend_q;
  logic job_fire;

  assign job_fire = (state_q == RCV_ISSUE) && seq_rcv_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q  <= 1'b0;
      silent_q <= 1'b0;
      resend_q <= 1'b0;
    end else if (divert_fire) begin
      abort_q  <= 1'b0;
      silent_q <= 1'b0;
      resend_q <= 1'b0;
    end else if (busy) begin
      if (fe_rcv_abort_valid) begin
        abort_q <= 1'b1;
        if (fe_rcv_abort_silent) begin
          silent_q <= 1'b1;
        end
      end
      resend_q <= job_fire && (abort_q || fe_rcv_abort_valid);
    end
  end

  assign rcv_seq_abort_valid  = fe_rcv_abort_valid || resend_q;
  assign rcv_seq_abort_silent = busy ? silent_q || fe_rcv_abort_silent : fe_rcv_abort_silent;

  // ==========================================================================
  // WORK STACK
  // ==========================================================================
  // Level 0 is the whole copied stream. Levels 1 to 3 keep the row offsets of
  // the split now being worked on, and the index taken at each level.
  logic           [RCV_LEVEL_W-1:0]                    level_q;
  logic           [RCV_LEVELS:1][RCV_INDEX_W-1:0]      index_q;
  logic           [RCV_LEVELS:1][1:0][RCV_ENTRIES-1:0][RCV_ROWS_W-1:0] offsets_q;
  logic           [RCV_INDEX_W-1:0]                    index;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_first;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_after;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_first_q;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_after_q;
  logic                                                 capture;
  logic                                                 capture_side;

  // verilator lint_off UNUSEDSIGNAL
  // Intermediate sums of the arithmetic programs are not read here.
  logic [RCV_REGS-1:RCV_FIRST_STORED][63:0] work;
  // verilator lint_on UNUSEDSIGNAL

  assign index = (level_q == '0) ? '0 : index_q[level_q];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      if (level_q == '0) begin
        range_first[side] = '0;
        range_after[side] = (side == SIDE_BUILD) ? work[R_BCNT][RCV_ROWS_W-1:0]
                                                 : work[R_PCNT][RCV_ROWS_W-1:0];
      end else begin
        range_first[side] = offsets_q[level_q][side][index];
        range_after[side] = offsets_q[level_q][side][RCV_ENTRY_W'(index)+1'b1];
      end
    end
  end

  // The offset lookup is registered, so a step of the walk passes through
  // RCV_SEEK before its range is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_first_q <= '0;
      range_after_q <= '0;
    end else begin
      range_first_q <= range_first;
      range_after_q <= range_after;
    end
  end

  always_ff @(posedge clk) begin
    if (capture && (part_rcv_start_index <= PART_INDEX_W'(RCV_FANOUT))) begin
      offsets_q[level_q+1'b1][capture_side][part_rcv_start_index[RCV_ENTRY_W-1:0]] <=
          RCV_ROWS_W'(part_rcv_start_rows);
    end
  end

  // ==========================================================================
  // ARITHMETIC
  // ==========================================================================
  rcv_prog_e program_q;
  logic      calc_start;
  logic      calc_done;
  logic      calc_clear;
  logic      scratch_short;
  logic      calc_side;

  // verilator lint_off UNUSEDSIGNAL
  logic [63:0] rows_q;
  // verilator lint_on UNUSEDSIGNAL

  assign calc_side = (program_q == PROG_SIDE_PROBE);

  rh_recovery_arith u_arith (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (calc_clear),
      .start            (calc_start),
      .program_id       (program_q),
      .done             (calc_done),
      .scratch_address  (probe_q.params.scratch.address),
      .scratch_capacity (probe_q.params.scratch.capacity),
      .output0_address  (probe_output0.address),
      .output0_capacity (probe_output0.capacity),
      .rows_reported    (rows_q),
      .range_start      (range_first_q[calc_side]),
      .range_end        (range_after_q[calc_side]),
      .level            (level_q),
      .key1_enable      (key1_enable),
      .inner_join       (join_type == JOIN_INNER),
      .stored           (work),
      .scratch_short    (scratch_short)
  );

  assign calc_start = state_q == RCV_CALC;
  assign calc_clear = state_q == RCV_BEGIN;

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  rcv_job_e                     job_kind_q;
  logic                         copying_q;    // second walk over the saved BUILDs
  logic                         splitting_q;  // the sub-partition is being split
  logic                         fallback_q;   // the sub-partition is joined by SMJ
  logic     [BUILD_INDEX_W-1:0] build_index_q;
  // verilator lint_off UNUSEDSIGNAL
  // The copies hash with the PROBE's seed, and the record's spare word is unused.
  build_record_t                build_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [BUILD_COUNT_W-1:0] build_count_q;
  logic                         last_build;
  logic                         probe_empty;

  // verilator lint_off UNUSEDSIGNAL
  // Ring, tag and row counts of an internal done are taken elsewhere.
  job_done_t result_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] code_q;
  logic [7:0] detail_q;
  logic [63:0] error_address_q;
  logic        corrected_q;
  logic        smj_used_q;

  assign last_build  = BUILD_COUNT_W'(build_index_q) + 1'b1 >= build_count_q;
  assign probe_empty = range_first_q[SIDE_PROBE] == range_after_q[SIDE_PROBE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= RCV_IDLE;
      program_q     <= PROG_COUNT_BUILD;
      job_kind_q    <= JOB_COUNT_BUILD;
      copying_q     <= 1'b0;
      splitting_q   <= 1'b0;
      fallback_q    <= 1'b0;
      build_index_q <= '0;
      build_count_q <= '0;
      level_q       <= '0;
      index_q       <= '0;
      code_q        <= CC_PENDING;
      detail_q      <= '0;
      error_address_q <= '0;
    end else begin
      unique case (state_q)
        RCV_IDLE: begin
          if (divert_fire) begin
            state_q <= RCV_BEGIN;
          end
        end

        RCV_BEGIN: begin
          copying_q       <= 1'b0;
          splitting_q     <= 1'b0;
          fallback_q      <= 1'b0;
          build_index_q   <= '0;
          build_count_q   <= seq_rcv_build_count;
          level_q         <= '0;
          index_q         <= '0;
          code_q          <= CC_PENDING;
          detail_q        <= '0;
          error_address_q <= '0;
          if (seq_rcv_build_count == '0) begin
            job_kind_q <= JOB_COUNT_PROBE;
            state_q    <= RCV_PREPARE;
          end else begin
            state_q <= RCV_READ;
          end
        end

        // Saved BUILD parameters
        RCV_READ: begin
          state_q <= RCV_READ_WAIT;
        end
        RCV_READ_WAIT: begin
          if (seq_rcv_build_valid) begin
            if (seq_rcv_build_uncorrectable) begin
              code_q   <= CC_ECC_ERROR;
              detail_q <= 8'(UNIT_RECOVERY);
              state_q  <= RCV_FAIL;
            end else if (copying_q) begin
              program_q <= PROG_COPY_PREP;
              state_q   <= RCV_CALC;
            end else begin
              job_kind_q <= JOB_COUNT_BUILD;
              state_q    <= RCV_PREPARE;
            end
          end
        end

        // Arithmetic programs, and where each one leads
        RCV_CALC: begin
          state_q <= RCV_CALC_WAIT;
        end
        RCV_CALC_WAIT: begin
          if (calc_done) begin
            unique case (program_q)
              PROG_COUNT_BUILD: begin
                if (last_build) begin
                  job_kind_q <= JOB_COUNT_PROBE;
                  state_q    <= RCV_PREPARE;
                end else begin
                  build_index_q <= build_index_q + 1'b1;
                  state_q       <= RCV_READ;
                end
              end
              PROG_COUNT_PROBE: begin
                program_q <= PROG_SETUP;
                state_q   <= RCV_CALC;
              end
              PROG_SETUP: begin
                state_q <= RCV_CHECK;
              end
              PROG_COPY_PREP: begin
                job_kind_q <= JOB_COPY_BUILD;
                state_q    <= RCV_PREPARE;
              end
              PROG_COPY_ACC: begin
                if (last_build) begin
                  program_q <= PROG_PCOPY_PREP;
                  state_q   <= RCV_CALC;
                end else begin
                  build_index_q <= build_index_q + 1'b1;
                  state_q       <= RCV_READ;
                end
              end
              PROG_PCOPY_PREP: begin
                job_kind_q <= JOB_COPY_PROBE;
                state_q    <= RCV_PREPARE;
              end
              PROG_SIDE_BUILD: begin
                program_q <= splitting_q ? PROG_SPLIT_BUILD : PROG_SIDE_PROBE;
                state_q   <= RCV_CALC;
              end
              PROG_SIDE_PROBE: begin
                if (splitting_q) begin
                  program_q <= PROG_SPLIT_PROBE;
                  state_q   <= RCV_CALC;
                end else begin
                  job_kind_q <= JOB_BUILD;
                  state_q    <= RCV_PREPARE;
                end
              end
              PROG_SPLIT_BUILD: begin
                job_kind_q <= JOB_SPLIT_BUILD;
                state_q    <= RCV_PREPARE;
              end
              PROG_GATHER_BUILD: begin
                program_q <= PROG_SPLIT_PROBE;
                state_q   <= RCV_CALC;
              end
              PROG_GATHER_PROBE: begin
                program_q <= PROG_OUT_PREP;
                state_q   <= RCV_CALC;
              end
              PROG_SPLIT_PROBE: begin
                job_kind_q <= JOB_SPLIT_PROBE;
                state_q    <= RCV_PREPARE;
              end
              PROG_OUT_PREP: begin
                job_kind_q <= fallback_q ? JOB_SMJ : JOB_PROBE;
                state_q    <= RCV_PREPARE;
              end
              default: begin
                state_q <= RCV_ADVANCE;
              end
            endcase
          end
        end

        // Scratch bound, before anything is written
        RCV_CHECK: begin
          if (scratch_short) begin
            code_q   <= CC_SCRATCH;
            detail_q <= 8'(UNIT_RECOVERY);
            state_q  <= RCV_FAIL;
          end else if (abort_q) begin
            state_q <= RCV_FAIL;
          end else begin
            copying_q     <= 1'b1;
            build_index_q <= '0;
            if (build_count_q == '0) begin
              program_q <= PROG_PCOPY_PREP;
              state_q   <= RCV_CALC;
            end else begin
              state_q <= RCV_READ;
            end
          end
        end

        // Internal jobs
        RCV_PREPARE: begin
          state_q <= abort_q ? RCV_FAIL : RCV_ISSUE;
        end
        RCV_ISSUE: begin
          if (seq_rcv_job_ready) begin
            state_q <= RCV_WAIT;
          end
        end
        RCV_WAIT: begin
          if (seq_rcv_done_valid) begin
            state_q <= RCV_RESULT;
          end
        end
        RCV_RESULT: begin
          if ((result_q.code != CC_SUCCESS) || result_q.silent) begin
            code_q          <= result_q.code;
            detail_q        <= result_q.detail;
            error_address_q <= result_q.error_address;
            state_q         <= RCV_FAIL;
          end else if (abort_q) begin
            state_q <= RCV_FAIL;
          end else begin
            unique case (job_kind_q)
              JOB_COUNT_BUILD: begin
                program_q <= PROG_COUNT_BUILD;
                state_q   <= RCV_CALC;
              end
              JOB_COUNT_PROBE: begin
                program_q <= PROG_COUNT_PROBE;
                state_q   <= RCV_CALC;
              end
              JOB_COPY_BUILD: begin
                program_q <= PROG_COPY_ACC;
                state_q   <= RCV_CALC;
              end
              JOB_COPY_PROBE: begin
                if (work[R_PCNT] == '0) begin
                  state_q <= RCV_REPORT;
                end else begin
                  splitting_q <= 1'b1;
                  program_q   <= PROG_SIDE_BUILD;
                  state_q     <= RCV_CALC;
                end
              end
              JOB_SPLIT_BUILD: begin
                program_q <= fallback_q ? PROG_GATHER_BUILD : PROG_SIDE_PROBE;
                state_q   <= RCV_CALC;
              end
              JOB_SPLIT_PROBE: begin
                if (fallback_q) begin
                  program_q <= PROG_GATHER_PROBE;
                  state_q   <= RCV_CALC;
                end else begin
                  splitting_q           <= 1'b0;
                  level_q               <= level_q + 1'b1;
                  index_q[level_q+1'b1] <= '0;
                  state_q               <= RCV_SEEK;
                end
              end
              JOB_BUILD: begin
                if (result_q.flags[FLAG_TABLE_OVERFLOW] && (level_q == LAST_LEVEL)) begin
                  // The sort unit reads without the row filter, so the pair is first
                  // gathered into the level-0 region, exactly its own rows from row 0.
                  fallback_q <= 1'b1;
                  program_q  <= PROG_SPLIT_BUILD;
                  state_q    <= RCV_CALC;
                end else if (result_q.flags[FLAG_TABLE_OVERFLOW]) begin
                  splitting_q <= 1'b1;
                  program_q   <= PROG_SIDE_BUILD;
                  state_q     <= RCV_CALC;
                end else begin
                  fallback_q <= 1'b0;
                  program_q  <= PROG_OUT_PREP;
                  state_q    <= RCV_CALC;
                end
              end
              default: begin
                program_q <= PROG_OUT_ACC;
                state_q   <= RCV_CALC;
              end
            endcase
          end
        end

        // Depth-first walk over the sub-partitions
        RCV_SEEK: begin
          state_q <= RCV_VISIT;
        end
        RCV_VISIT: begin
          if (abort_q) begin
            state_q <= RCV_FAIL;
          end else if (probe_empty) begin
            state_q <= RCV_ADVANCE;
          end else begin
            fallback_q <= 1'b0;
            program_q  <= PROG_SIDE_BUILD;
            state_q    <= RCV_CALC;
          end
        end
        RCV_ADVANCE: begin
          fallback_q <= 1'b0;
          if (abort_q) begin
            state_q <= RCV_FAIL;
          end else if (index_q[level_q] != LAST_INDEX) begin
            index_q[level_q] <= index_q[level_q] + 1'b1;
            state_q          <= RCV_SEEK;
          end else if (level_q == RCV_LEVEL_W'(1)) begin
            state_q <= RCV_REPORT;
          end else begin
            level_q <= level_q - 1'b1;
          end
        end

        RCV_FAIL: begin
          if (code_q == CC_PENDING) begin
            code_q   <= CC_ABORTED;
            detail_q <= 8'(UNIT_FRONTEND);
          end
          state_q <= RCV_REPORT;
        end

        RCV_REPORT: begin
          state_q <= RCV_IDLE;
        end

        default: begin
          state_q <= RCV_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // INTERNAL JOB RESULTS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q    <= '0;
      rows_q      <= '0;
      corrected_q <= 1'b0;
      smj_used_q  <= 1'b0;
      build_q     <= '0;
    end else begin
      if (state_q == RCV_BEGIN) begin
        corrected_q <= 1'b0;
        smj_used_q  <= 1'b0;
      end
      if ((state_q == RCV_WAIT) && seq_rcv_done_valid) begin
        result_q <= seq_rcv_done;
        if ((job_kind_q == JOB_COUNT_BUILD) || (job_kind_q == JOB_COUNT_PROBE)) begin
          rows_q <= seq_rcv_done.rows_in;
        end else begin
          rows_q <= seq_rcv_done.rows_out;
        end
        if (seq_rcv_done.flags[FLAG_CORRECTED]) begin
          corrected_q <= 1'b1;
        end
      end
      if (job_fire && (job_kind_q == JOB_SMJ)) begin
        smj_used_q <= 1'b1;
      end
      if ((state_q == RCV_READ_WAIT) && seq_rcv_build_valid) begin
        build_q <= seq_rcv_build;
      end
    end
  end

  assign rcv_seq_build_read_valid = state_q == RCV_READ;
  assign rcv_seq_build_read_index = build_index_q;

  // Offsets of the split now running
  assign capture = (state_q == RCV_WAIT) && part_rcv_start_valid && !fallback_q
                 && ((job_kind_q == JOB_SPLIT_BUILD) || (job_kind_q == JOB_SPLIT_PROBE));
  assign capture_side = job_kind_q == JOB_SPLIT_PROBE;

  // ==========================================================================
  // INTERNAL JOB ASSEMBLY
  // ==========================================================================
  job_dispatch_t job_next;
  job_dispatch_t job_q;
  rcv_field_t    field_next;
  rcv_field_t    field_q;
  logic          reads_level;
  logic [5:0]    gather_shift;

  job_config_t build_decode;

  // A build input is decoded as its own BUILD decoded it. Seed and KEY1_ENABLE
  // are the PROBE's, which must match by rule.
  always_comb begin
    build_decode                   = '0;
    build_decode.key1_enable       = key1_enable;
    build_decode.key0_signed       = build_q.config_word.key0_signed;
    build_decode.key1_signed       = build_q.config_word.key1_signed;
    build_decode.side_a_records    = build_q.config_word.side_a_records;
    build_decode.side_a_rowid_col  = build_q.config_word.side_a_rowid_col;
    build_decode.side_a_nulls      = build_q.config_word.side_a_nulls;
  end
  assign reads_level  = (job_kind_q == JOB_BUILD) || (job_kind_q == JOB_PROBE)
                      || (job_kind_q == JOB_SPLIT_BUILD) || (job_kind_q == JOB_SPLIT_PROBE);

  // The gather splits on the field it filters on, so every kept row lands in
  // one partition and the copy keeps its order.
  assign gather_shift = 6'({level_q - 1'b1, 2'b00});

  function automatic column_t make_column(input logic [63:0] address, input logic [63:0] length);
    column_t column;
    column.address = address;
    column.length  = length;
    return column;
  endfunction

  function automatic buffer_t make_buffer(input logic [63:0] address, input logic [63:0] capacity);
    buffer_t buffer;
    buffer.address  = address;
    buffer.capacity = capacity;
    return buffer;
  endfunction

  always_comb begin
    buffer_t output0;

    job_next                           = '0;
    job_next.ring                      = probe_q.ring;
    job_next.job                       = probe_q.job;
    job_next.desc_address              = probe_q.desc_address;
    job_next.desc.status.own           = 1'b1;
    job_next.desc.status.code          = CC_PENDING;
    job_next.desc.control.join_type    = join_type;
    job_next.params.hash_seed          = probe_q.params.hash_seed;
    job_next.params.config_word.key1_enable = key1_enable;
    job_next.params.config_word.key0_signed = probe_q.params.config_word.key0_signed;
    job_next.params.config_word.key1_signed = probe_q.params.config_word.key1_signed;
    output0                            = probe_q.params.scratch;

    unique case (job_kind_q)
      // Row counts: one predicate that never holds selects nothing and writes nothing
      JOB_COUNT_BUILD, JOB_COUNT_PROBE: begin
        job_next.desc.control.opcode = OP_FILTER;
        if (job_kind_q == JOB_COUNT_BUILD) begin
          job_next.params.side_a_columns    = build_q.columns;
          job_next.params.side_a_rowid_base = build_q.rowid_base;
          job_next.params.config_word       = build_decode;
        end else begin
          job_next.params.side_a_columns              = probe_q.params.side_a_columns;
          job_next.params.side_a_rowid_base           = probe_q.params.side_a_rowid_base;
          job_next.params.config_word.side_a_records   = probe_q.params.config_word.side_a_records;
          job_next.params.config_word.side_a_rowid_col = probe_q.params.config_word.side_a_rowid_col;
          job_next.params.config_word.side_a_nulls     = probe_q.params.config_word.side_a_nulls;
        end
        job_next.params.predicates[0].enable = 1'b1;
        job_next.params.predicates[0].column = 2'd0;
        job_next.params.predicates[0].op     = PRED_SET;
        job_next.params.predicates[0].hi     = '0;
      end

      // Copies into one record stream per side, with null arrays
      JOB_COPY_BUILD: begin
        job_next.desc.control.opcode                 = OP_FILTER;
        job_next.params.side_a_columns               = build_q.columns;
        job_next.params.side_a_rowid_base            = build_q.rowid_base;
        job_next.params.config_word                  = build_decode;
        job_next.params.config_word.output_nulls     = 1'b1;
        output0 = make_buffer(work[R_BRADDR], work[R_CRCAP]);
        job_next.params.output2 = make_buffer(work[R_BNADDR], work[R_CNCAP]);
      end
      JOB_COPY_PROBE: begin
        job_next.desc.control.opcode                 = OP_FILTER;
        job_next.params.side_a_columns               = probe_q.params.side_a_columns;
        job_next.params.side_a_rowid_base            = probe_q.params.side_a_rowid_base;
        job_next.params.config_word.side_a_records   = probe_q.params.config_word.side_a_records;
        job_next.params.config_word.side_a_rowid_col = probe_q.params.config_word.side_a_rowid_col;
        job_next.params.config_word.side_a_nulls     = probe_q.params.config_word.side_a_nulls;
        job_next.params.config_word.output_nulls     = 1'b1;
        output0 = make_buffer(work[R_PRADDR], work[R_PR]);
        job_next.params.output2 = make_buffer(work[R_PNADDR], work[R_PN]);
      end

      // Splits of a sub-partition into the level below
      JOB_SPLIT_BUILD, JOB_SPLIT_PROBE: begin
        job_next.desc.control.opcode               = OP_PARTITION;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.config_word.output_nulls   = 1'b1;
        job_next.params.config_word.fanout_log2    = 4'(RCV_FANOUT_LOG2);
        job_next.params.config_word.radix_shift    = fallback_q ? gather_shift
                                                                : 6'({level_q, 2'b00});
        job_next.params.output1 = make_buffer(work[R_SB1], 64'(RCV_TABLE_BYTES));
        if (job_kind_q == JOB_SPLIT_BUILD) begin
          job_next.params.side_a_columns[COL_KEY0] = make_column(work[R_BRADDR], work[R_BRLEN]);
          job_next.params.side_a_columns[COL_KEY1] = make_column(work[R_BNADDR], work[R_BNLEN]);
          output0 = make_buffer(work[R_SB0], work[R_BR]);
          job_next.params.output2 = make_buffer(work[R_SB2], work[R_BN]);
        end else begin
          job_next.params.side_a_columns[COL_KEY0] = make_column(work[R_PRADDR], work[R_PRLEN]);
          job_next.params.side_a_columns[COL_KEY1] = make_column(work[R_PNADDR], work[R_PNLEN]);
          output0 = make_buffer(work[R_SB0], work[R_PR]);
          job_next.params.output2 = make_buffer(work[R_SB2], work[R_PN]);
        end
      end

      // Join of one sub-partition
      JOB_BUILD: begin
        job_next.desc.control.opcode               = OP_BUILD;
        job_next.desc.control.new_table            = 1'b1;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_BRADDR], work[R_BRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_BNADDR], work[R_BNLEN]);
      end
      JOB_PROBE: begin
        job_next.desc.control.opcode               = OP_PROBE;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_PRADDR], work[R_PRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_PNADDR], work[R_PNLEN]);
        output0 = make_buffer(work[R_OADDR], work[R_OCAP]);
      end
      default: begin
        job_next.desc.control.opcode               = OP_SMJ;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.config_word.side_b_records = 1'b1;
        job_next.params.config_word.side_b_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_PRADDR], work[R_PRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_PNADDR], work[R_PNLEN]);
        job_next.params.side_b_columns[COL_KEY0]   = make_column(work[R_BRADDR], work[R_BRLEN]);
        job_next.params.side_b_columns[COL_KEY1]   = make_column(work[R_BNADDR], work[R_BNLEN]);
        job_next.params.scratch = make_buffer(work[R_SMJB], work[R_SMJC]);
        output0 = make_buffer(work[R_OADDR], work[R_OCAP]);
      end
    endcase

    // A BUILD or PROBE ignores slot 3, so a copy must not take it as a filter column
    job_next.params.side_a_columns[COL_FILTER] = '0;

    // Internal jobs run in ring mode, so output 0 is BUFFER2 and word 20 both
    job_next.desc.buffer2        = output0.address;
    job_next.params.output0      = output0;

    field_next.enable = reads_level && (level_q != '0);
    field_next.shift  = 6'({level_q - 1'b1, 2'b00});
    field_next.index  = index;
  end

  always_ff @(posedge clk) begin
    if (state_q == RCV_PREPARE) begin
      job_q <= job_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q <= '0;
    end else if (state_q == RCV_PREPARE) begin
      field_q <= field_next;
    end else if ((state_q == RCV_REPORT) || !busy) begin
      field_q <= '0;
    end
  end

  assign rcv_filter_field = field_q;

  // ==========================================================================
  // WRITE STREAM SPLICE
  // ==========================================================================
  // The build copies append to one stream pair, and the sub-partition joins
  // to output 0. The tails left by the probe copy are dropped, so the first
  // join starts on a fresh line.
  logic join_active_q;
  logic smj_running;
  logic join_begins;
  logic splice_track_q;

  // The sort unit writes its own scratch runs on the same streams before its
  // join pass, so the splice follows an SMJ only from its join pass on.
  assign smj_running = (job_kind_q == JOB_SMJ) && ((state_q == RCV_ISSUE) || (state_q == RCV_WAIT));
  assign join_begins = smj_running && sort_rcv_join_active && !join_active_q;

  // The track flag is registered, so the splice select starts at a flop and
  // the sort unit's join flag only reaches flops here and in the splice. It
  // lags the join flag by a cycle. The arm is not delayed, and it takes
  // priority over a clear track flag in the splice, so the tail prefix is
  // still ready a cycle after the join pass starts, which is before the
  // sort unit's writer can reopen its stream.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_active_q  <= 1'b0;
      splice_track_q <= 1'b0;
    end else begin
      join_active_q  <= sort_rcv_join_active;
      splice_track_q <= busy && !(smj_running && !sort_rcv_join_active);
    end
  end

  assign rcv_splice_track = splice_track_q;
  assign rcv_splice_clear = (state_q == RCV_BEGIN)
                          || ((state_q == RCV_RESULT) && (job_kind_q == JOB_COPY_PROBE));

  always_comb begin
    rcv_splice_arm = '0;
    if (job_fire) begin
      if ((job_kind_q == JOB_COPY_BUILD) && (build_index_q != '0)) begin
        rcv_splice_arm[STREAM_RECORDS] = 1'b1;
        rcv_splice_arm[STREAM_NULLS]   = 1'b1;
      end
      if (job_kind_q == JOB_PROBE) begin
        rcv_splice_arm[STREAM_RECORDS] = 1'b1;
      end
    end
    if (join_begins) begin
      rcv_splice_arm[STREAM_RECORDS] = 1'b1;
    end
  end

  // ==========================================================================
  // SEQUENCER PORT
  // ==========================================================================
  assign rcv_seq_job_valid    = busy ? (state_q == RCV_ISSUE)
                                     : (decided_q && !divert && fe_rcv_job_valid);
  assign rcv_seq_job          = busy ? job_q : fe_rcv_job;
  assign rcv_seq_job_internal = busy;
  assign rcv_fe_job_ready     = pass_fire || divert_fire;

  // ==========================================================================
  // COMPLETION
  // ==========================================================================
  logic report_fail;

  assign report_fail = code_q != CC_PENDING;

  always_comb begin
    if (busy) begin
      rcv_fe_done_valid           = state_q == RCV_REPORT;
      rcv_fe_done                 = '0;
      rcv_fe_done.ring            = probe_q.ring;
      rcv_fe_done.job             = probe_q.job;
      rcv_fe_done.code            = report_fail ? code_q : CC_SUCCESS;
      rcv_fe_done.detail          = report_fail ? detail_q : '0;
      rcv_fe_done.flags[FLAG_RECOVERED]    = !report_fail;
      rcv_fe_done.flags[FLAG_CORRECTED]    = !report_fail && corrected_q;
      rcv_fe_done.flags[FLAG_SMJ_FALLBACK] = !report_fail && smj_used_q;
      rcv_fe_done.rows_in         = work[R_PCNT];
      rcv_fe_done.rows_out        = work[R_OUTR];
      rcv_fe_done.error_address   = ((code_q == CC_BUS_ERROR) || (code_q == CC_PAGE_ERROR) ||
                                     (code_q == CC_ECC_ERROR)) ? error_address_q : '0;
      rcv_fe_done.silent          = silent_q;
    end else begin
      rcv_fe_done_valid = seq_rcv_done_valid;
      rcv_fe_done       = seq_rcv_done;
    end
  end

  // A PROBE that fails in recovery leaves a table it still holds invalid
  assign rcv_seq_table_invalidate = (state_q == RCV_REPORT) && report_fail && fe_rcv_table_held
                                  && (fe_rcv_table_owner == probe_q.ring);

endmodule
