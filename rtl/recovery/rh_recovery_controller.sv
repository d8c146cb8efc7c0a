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
    output logic       [NUM_WR_STREAMS-1:0] rcv_splice_arm,
    output logic                            rcv_splice_flush
);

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
  logic decided;
  logic divert;
  logic pass_fire;
  logic divert_fire;

  rh_recovery_divert u_divert (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .busy                   (busy),
      .fe_rcv_job_valid       (fe_rcv_job_valid),
      .fe_rcv_job             (fe_rcv_job),
      .fe_rcv_table_held      (fe_rcv_table_held),
      .fe_rcv_table_owner     (fe_rcv_table_owner),
      .seq_rcv_job_ready      (seq_rcv_job_ready),
      .seq_rcv_table_invalid  (seq_rcv_table_invalid),
      .seq_rcv_table_recovery (seq_rcv_table_recovery),
      .decided                (decided),
      .divert                 (divert),
      .pass_fire              (pass_fire),
      .divert_fire            (divert_fire)
  );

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
  logic abort_pending;

  assign job_fire      = (state_q == RCV_ISSUE) && seq_rcv_job_ready;
  assign abort_pending = abort_q || fe_rcv_abort_valid;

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
      resend_q <= job_fire && abort_pending;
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
  logic           [RCV_INDEX_W-1:0]                    index;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_first_q;
  logic           [          1:0][RCV_ROWS_W-1:0]      range_after_q;
  logic                                                 capture;
  logic                                                 capture_side;

  // verilator lint_off UNUSEDSIGNAL
  // Intermediate sums of the arithmetic programs are not read here.
  logic [RCV_REGS-1:RCV_FIRST_STORED][63:0] work;
  // verilator lint_on UNUSEDSIGNAL

  assign index = (level_q == '0) ? '0 : index_q[level_q];

  rh_recovery_offsets #(
      .PART_INDEX_W (PART_INDEX_W),
      .PART_ROWS_W  (PART_ROWS_W)
  ) u_offsets (
      .clk                  (clk),
      .rst_n                (rst_n),
      .level                (level_q),
      .index                (index),
      .build_rows           (work[R_BCNT][RCV_ROWS_W-1:0]),
      .probe_rows           (work[R_PCNT][RCV_ROWS_W-1:0]),
      .capture              (capture),
      .capture_side         (capture_side),
      .part_rcv_start_index (part_rcv_start_index),
      .part_rcv_start_rows  (part_rcv_start_rows),
      .range_first_q        (range_first_q),
      .range_after_q        (range_after_q)
  );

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
      // A corrected line of the PROBE's own descriptor or parameter block counts
      if (state_q == RCV_BEGIN) begin
        corrected_q <= probe_q.desc.status.flags[FLAG_CORRECTED];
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

  rh_recovery_job_build u_job_build (
      .probe      (probe_q),
      .build      (build_q),
      .work       (work),
      .job_kind   (job_kind_q),
      .level      (level_q),
      .fallback   (fallback_q),
      .index      (index),
      .job_next   (job_next),
      .field_next (field_next)
  );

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
  rh_recovery_splice_arm u_splice_arm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .busy                 (busy),
      .job_kind             (job_kind_q),
      .job_running          ((state_q == RCV_ISSUE) || (state_q == RCV_WAIT)),
      .job_first            (state_q == RCV_BEGIN),
      .job_result           (state_q == RCV_RESULT),
      .job_fire             (job_fire),
      .abort_pending        (abort_pending),
      .failing              (state_q == RCV_FAIL),
      .build_first          (build_index_q == '0),
      .sort_rcv_join_active (sort_rcv_join_active),
      .rcv_splice_track     (rcv_splice_track),
      .rcv_splice_clear     (rcv_splice_clear),
      .rcv_splice_arm       (rcv_splice_arm),
      .rcv_splice_flush     (rcv_splice_flush)
  );

  // ==========================================================================
  // SEQUENCER PORT
  // ==========================================================================
  assign rcv_seq_job_valid    = busy ? (state_q == RCV_ISSUE)
                                     : (decided && !divert && fe_rcv_job_valid);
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
