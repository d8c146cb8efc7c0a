// Job sequencer: checks a dispatched job, runs its passes and reports its completion.
module rh_job_sequencer
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Front end, or the recovery controller's internal jobs
    input  logic          fe_seq_job_valid,
    output logic          seq_fe_job_ready,
    input  job_dispatch_t fe_seq_job,
    input  logic          rcv_seq_job_internal,
    output logic          seq_fe_done_valid,
    output job_done_t     seq_fe_done,
    input  logic          fe_seq_abort_valid,
    input  logic          fe_seq_abort_silent,
    input  logic          fe_seq_table_held,
    input  ring_t         fe_seq_table_owner,
    input  logic          fe_seq_table_release_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A released table is free and not invalid, whatever the reason for the release.
    input  logic          fe_seq_table_release_invalidate,
    // verilator lint_on UNUSEDSIGNAL
    output logic          seq_fe_table_invalid,
    output logic          seq_fe_table_recovery,
    input  logic          rcv_seq_table_invalidate,

    // Page decoder
    output logic       seq_dec_cmd_valid,
    input  logic       dec_seq_cmd_ready,
    output dec_cmd_t   seq_dec_cmd,
    output logic       seq_dec_abort,
    input  logic       dec_seq_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A job counts the rows the decoder delivered, so its rows_in is not read.
    input  unit_done_t dec_seq_done,
    // verilator lint_on UNUSEDSIGNAL

    // Hash unit
    output key_t seq_hash_seed,
    output logic seq_hash_key1_enable,
    output logic seq_hash_abort,

    // Hash table
    output logic       seq_ht_cmd_valid,
    input  logic       ht_seq_cmd_ready,
    output ht_cmd_t    seq_ht_cmd,
    output logic       seq_ht_abort,
    input  logic       ht_seq_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The table's rows_in repeats the decoder count.
    input  unit_done_t ht_seq_done,
    // verilator lint_on UNUSEDSIGNAL

    // Execution units (filter, partitioner, sort)
    output exec_e      seq_exec_select,
    output logic       seq_exec_job_valid,
    input  logic       exec_seq_job_ready,
    output unit_job_t  seq_exec_job,
    output logic       seq_exec_abort,
    input  logic       exec_seq_done_valid,
    input  unit_done_t exec_seq_done,

    // Read engine
    input  logic      rd_seq_fault_valid,
    input  rd_fault_t rd_seq_fault,
    output logic      seq_rd_abort_valid,
    output job_tag_t  seq_rd_abort_job,
    input  logic      rd_seq_drained_valid,
    input  job_tag_t  rd_seq_drained_job,
    input  logic      rd_seq_corrected_valid,
    input  job_tag_t  rd_seq_corrected_job,

    // Write engine
    output logic              seq_wr_job_valid,
    output job_tag_t          seq_wr_job_tag,
    output buffer_t     [3:0] seq_wr_job_buffers,
    output logic              seq_wr_open_valid,
    input  logic              wr_seq_open_ready,
    output wr_open_t          seq_wr_open,
    output logic              seq_wr_settle_valid,
    output job_tag_t          seq_wr_settle_job,
    input  logic              wr_seq_settled_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Bytes written are not part of the status.
    input  wr_settled_t       wr_seq_settled,
    // verilator lint_on UNUSEDSIGNAL
    output logic              seq_wr_abort_valid,
    output job_tag_t          seq_wr_abort_job,
    input  logic              wr_seq_fault_valid,
    input  job_tag_t          wr_seq_fault_job,
    input  addr_t             wr_seq_fault_address,

    // Build records for the recovery controller
    input  logic                              rcv_seq_build_read_valid,
    input  logic          [BUILD_INDEX_W-1:0] rcv_seq_build_read_index,
    output logic                              seq_rcv_build_valid,
    output build_record_t                     seq_rcv_build,
    output logic                              seq_rcv_build_uncorrectable,
    output logic          [BUILD_COUNT_W-1:0] seq_rcv_build_count,

    // RAS
    output ras_event_t                        seq_ras_event,
    input  ras_scrub_t                        ras_seq_scrub,
    output ras_event_t                        seq_ras_scrub_event,
    input  ras_inject_t                       ras_seq_inject,
    output logic                              seq_ras_inject_taken
);

  localparam int unsigned OUTPUT0 = 0;
  localparam int unsigned OUTPUT1 = 1;
  localparam int unsigned OUTPUT2 = 2;
  localparam int unsigned SCRATCH = 3;

  seq_state_e    state_q;
  job_dispatch_t job_q;
  logic          accept;

  assign seq_fe_job_ready = state_q == SEQ_IDLE;
  assign accept           = fe_seq_job_valid && seq_fe_job_ready;

  // ==========================================================================
  // JOB REGISTER
  // ==========================================================================
  logic holder_q;
  logic internal_q;  // issued by the recovery controller

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= fe_seq_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q   <= 1'b0;
      internal_q <= 1'b0;
    end else if (accept) begin
      holder_q   <= fe_seq_table_held && (fe_seq_table_owner == fe_seq_job.ring);
      internal_q <= rcv_seq_job_internal;
    end
  end

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Software fields of the descriptor and the unit options of the parameters
  // are read by the checks and the units, not here.
  descriptor_t  desc;
  param_block_t params;
  // verilator lint_on UNUSEDSIGNAL
  opcode_e      opcode;
  logic         is_build;
  logic         is_probe;
  logic         is_unit_job;
  logic         takes_table;
  buffer_t      output0;
  exec_e        exec_select;
  exec_e        exec_select_q;

  table_state_e                     table_state_q;
  logic         [BUILD_COUNT_W-1:0] build_count_q;

  // The check decides from the state this job found when it was accepted.
  logic         [              7:0] check_code;
  logic         [              7:0] check_detail;
  logic                             check_invalidate;

  assign desc   = job_q.desc;
  assign params = job_q.params;
  assign opcode = desc.control.opcode;

  // Internal jobs work on the table that the recovered PROBE's ring holds,
  // so they pass the table checks.
  rh_job_check u_check (
      .job              (job_q),
      .holder           (holder_q || internal_q),
      .table_state      (internal_q ? TABLE_VALID : table_state_q),
      .build_count      (internal_q ? '0 : build_count_q),
      .check_code       (check_code),
      .check_detail     (check_detail),
      .check_invalidate (check_invalidate),
      .is_build         (is_build),
      .is_probe         (is_probe),
      .takes_table      (takes_table),
      .exec_select      (exec_select),
      .output0          (output0)
  );

  // The row and write muxes follow the job from its check to its report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_select_q <= EXEC_TABLE;
    end else if (state_q == SEQ_CHECK) begin
      exec_select_q <= exec_select;
    end
  end

  assign is_unit_job     = exec_select_q != EXEC_TABLE;
  assign seq_exec_select = exec_select_q;

  // ==========================================================================
  // FAULTS
  // ==========================================================================
  // The first error of a job wins. An abort from the front end only counts
  // while a job is held, and the done that reports it may be silent.
  logic        units_active;
  logic        dec_done_q;
  logic        ht_done_q;
  logic        dec_error;
  logic        ht_error;
  logic        unit_error;
  logic        read_fault;
  logic        write_fault;
  logic        write_error;
  logic        settled_here;
  logic        drained_here;
  logic        fe_abort;
  logic        fault;
  logic [ 7:0] fault_code;
  logic [ 7:0] fault_detail;
  logic [63:0] fault_address;
  logic        fault_ecc;

  assign units_active = (state_q == SEQ_START) || (state_q == SEQ_CLEAR)
                      || (state_q == SEQ_CLEAR_WAIT) || (state_q == SEQ_OPEN)
                      || (state_q == SEQ_DISPATCH)
                      || (state_q == SEQ_RUN) || (state_q == SEQ_SETTLE)
                      || (state_q == SEQ_SETTLE_WAIT);
  assign dec_error = dec_seq_done_valid && (dec_seq_done.code != CC_SUCCESS);
  assign ht_error = ht_seq_done_valid && (ht_seq_done.code != CC_SUCCESS);
  assign unit_error = exec_seq_done_valid && (exec_seq_done.code != CC_SUCCESS);
  assign read_fault = rd_seq_fault_valid && (rd_seq_fault.job == job_q.job);
  // A bad write response stops the job at once, because a later pass of the
  // job may read back the lines that were never written. Once the settle is
  // asked for, the settled report carries the error instead, so that the
  // abort cannot ask for a second settle of the same tag.
  assign write_fault = wr_seq_fault_valid && (wr_seq_fault_job == job_q.job)
                     && (state_q != SEQ_SETTLE) && (state_q != SEQ_SETTLE_WAIT);
  assign settled_here = wr_seq_settled_valid && (wr_seq_settled.job == job_q.job);
  assign write_error = settled_here && wr_seq_settled.error;
  assign drained_here = rd_seq_drained_valid && (rd_seq_drained_job == job_q.job);
  assign fe_abort = fe_seq_abort_valid && (state_q != SEQ_IDLE) && (state_q != SEQ_REPORT);
  assign fault = units_active
               && (dec_error || ht_error || unit_error || read_fault || write_fault || write_error
                   || fe_abort);

  always_comb begin
    fault_code    = CC_ABORTED;
    fault_detail  = 8'(UNIT_FRONTEND);
    fault_address = '0;
    fault_ecc     = 1'b0;
    if (ht_error) begin
      fault_code    = ht_seq_done.code;
      fault_detail  = 8'(UNIT_TABLE);
      fault_address = 64'(ht_seq_done.error_address);
      fault_ecc     = ht_seq_done.code == CC_ECC_ERROR;
    end else if (unit_error) begin
      fault_code    = exec_seq_done.code;
      fault_address = 64'(exec_seq_done.error_address);
      unique case (exec_select_q)
        EXEC_FILTER:    fault_detail = 8'(UNIT_FILTER);
        EXEC_PARTITION: fault_detail = 8'(UNIT_PARTITION);
        default:        fault_detail = 8'(UNIT_SORT);
      endcase
    end else if (dec_error) begin
      fault_code    = dec_seq_done.code;
      fault_detail  = 8'(UNIT_DECODER);
      fault_address = 64'(dec_seq_done.error_address);
    end else if (read_fault) begin
      fault_code    = CC_BUS_ERROR;
      fault_detail  = 8'(UNIT_READ);
      fault_address = 64'(rd_seq_fault.address);
    end else if (write_fault) begin
      fault_code    = CC_BUS_ERROR;
      fault_detail  = 8'(UNIT_WRITE);
      fault_address = 64'(wr_seq_fault_address);
    end else if (write_error) begin
      fault_code    = wr_seq_settled.overflow ? CC_OVERFLOW :
          (wr_seq_settled.poisoned ? CC_ECC_ERROR : CC_BUS_ERROR);
      fault_detail  = 8'(UNIT_WRITE);
      fault_address = wr_seq_settled.poisoned ? 64'd0 : 64'(wr_seq_settled.error_address);
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic dec_sent_q;
  logic ht_sent_q;
  logic drained_q;
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (accept) begin
            state_q <= SEQ_CHECK;
          end
        end
        SEQ_CHECK: begin
          if (fe_abort || (check_code != CC_PENDING)) begin
            state_q <= SEQ_REPORT;
          end else begin
            state_q <= SEQ_START;
          end
        end
        SEQ_START: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (is_unit_job) begin
            state_q <= SEQ_DISPATCH;
          end else if (takes_table) begin
            state_q <= SEQ_CLEAR;
          end else if (is_probe) begin
            state_q <= SEQ_OPEN;
          end else begin
            state_q <= SEQ_RUN;
          end
        end
        SEQ_CLEAR: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (ht_seq_cmd_ready) begin
            state_q <= SEQ_CLEAR_WAIT;
          end
        end
        SEQ_CLEAR_WAIT: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (ht_seq_done_valid) begin
            state_q <= SEQ_RUN;
          end
        end
        SEQ_OPEN: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (wr_seq_open_ready) begin
            state_q <= SEQ_RUN;
          end
        end
        SEQ_DISPATCH: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (exec_seq_job_ready) begin
            state_q <= SEQ_RUN;
          end
        end
        SEQ_RUN: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (is_unit_job ? exec_seq_done_valid
                       : ((dec_done_q || dec_seq_done_valid) && (ht_done_q || ht_seq_done_valid))) begin
            state_q <= SEQ_SETTLE;
          end
        end
        SEQ_SETTLE: begin
          state_q <= fault ? SEQ_ABORT : SEQ_SETTLE_WAIT;
        end
        SEQ_SETTLE_WAIT: begin
          if (fault) begin
            state_q <= SEQ_ABORT;
          end else if (settled_here) begin
            state_q <= SEQ_REPORT;
          end
        end
        SEQ_ABORT: begin
          state_q <= SEQ_DRAIN;
        end
        SEQ_DRAIN: begin
          if ((drained_q || drained_here) && (settled_q || settled_here)) begin
            state_q <= SEQ_REPORT;
          end
        end
        SEQ_REPORT: begin
          state_q <= SEQ_IDLE;
        end
        default: begin
          state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  // Unit progress within a pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_sent_q <= 1'b0;
      ht_sent_q  <= 1'b0;
      dec_done_q <= 1'b0;
      ht_done_q  <= 1'b0;
    end else if (state_q != SEQ_RUN) begin
      dec_sent_q <= 1'b0;
      ht_sent_q  <= 1'b0;
      dec_done_q <= 1'b0;
      ht_done_q  <= 1'b0;
    end else begin
      dec_sent_q <= dec_sent_q || dec_seq_cmd_ready;
      ht_sent_q  <= ht_sent_q || ht_seq_cmd_ready;
      dec_done_q <= dec_done_q || dec_seq_done_valid;
      ht_done_q  <= ht_done_q || ht_seq_done_valid;
    end
  end

  // Reports are caught in any state of the job. A settle that already went
  // out before a fault is not sent again, so its tag never sees two replies.
  logic settle_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q     <= 1'b0;
      settled_q     <= 1'b0;
      settle_sent_q <= 1'b0;
    end else if (accept) begin
      drained_q     <= 1'b0;
      settled_q     <= 1'b0;
      settle_sent_q <= 1'b0;
    end else begin
      drained_q     <= drained_q || drained_here;
      settled_q     <= settled_q || settled_here;
      settle_sent_q <= settle_sent_q || seq_wr_settle_valid;
    end
  end

  // ==========================================================================
  // RESULT
  // ==========================================================================
  logic [ 7:0] code_q;
  logic [ 7:0] detail_q;
  logic [ 7:0] flags_q;
  logic [63:0] rows_in_q;
  logic [63:0] rows_out_q;
  logic [63:0] error_address_q;
  logic        silent_q;
  logic        ecc_q;
  logic [ 7:0] flags_set;
  logic        read_corrected;
  logic        build_corrected_q;
  logic        build_corrected_take;

  assign read_corrected = rd_seq_corrected_valid && (rd_seq_corrected_job == job_q.job)
                        && (state_q != SEQ_IDLE);

  // The decoder reports here for every opcode, also while a unit drives it,
  // and every pass of a job adds its flags.
  always_comb begin
    flags_set = '0;
    if (units_active && dec_seq_done_valid) begin
      flags_set = flags_set | dec_seq_done.flags;
    end
    if ((state_q == SEQ_RUN) && !is_unit_job && ht_seq_done_valid) begin
      flags_set = flags_set | ht_seq_done.flags;
    end
    if ((state_q == SEQ_RUN) && is_unit_job && exec_seq_done_valid) begin
      flags_set = flags_set | exec_seq_done.flags;
    end
    if (read_corrected || build_corrected_take || (settled_here && wr_seq_settled.corrected)) begin
      flags_set[FLAG_CORRECTED] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q          <= CC_PENDING;
      detail_q        <= '0;
      flags_q         <= '0;
      rows_in_q       <= '0;
      rows_out_q      <= '0;
      error_address_q <= '0;
      silent_q        <= 1'b0;
      ecc_q           <= 1'b0;
    end else if (accept) begin
      code_q          <= CC_PENDING;
      detail_q        <= '0;
      // A corrected descriptor or parameter block line comes with the job
      flags_q         <= fe_seq_job.desc.status.flags & 8'(1 << FLAG_CORRECTED);
      rows_in_q       <= '0;
      rows_out_q      <= '0;
      error_address_q <= '0;
      silent_q        <= 1'b0;
      ecc_q           <= 1'b0;
    end else begin
      if (fe_abort && fe_seq_abort_silent) begin
        silent_q <= 1'b1;
      end

      if (state_q == SEQ_CHECK) begin
        if (check_code != CC_PENDING) begin
          code_q          <= check_code;
          detail_q        <= check_detail;
          error_address_q <= (desc.status.code != CC_PENDING) ? desc.error_address
                                                              : 64'(job_q.desc_address);
        end else if (fe_abort) begin
          code_q   <= CC_ABORTED;
          detail_q <= 8'(UNIT_FRONTEND);
        end
      end else if (fault && (code_q == CC_PENDING)) begin
        code_q          <= fault_code;
        detail_q        <= fault_detail;
        error_address_q <= fault_address;
        ecc_q           <= fault_ecc;
      end else if ((state_q == SEQ_SETTLE_WAIT) && settled_here && (code_q == CC_PENDING)) begin
        code_q <= CC_SUCCESS;
      end

      flags_q <= flags_q | flags_set;
      if ((state_q == SEQ_RUN) && !is_unit_job && dec_seq_done_valid) begin
        rows_in_q <= dec_seq_done.rows_out;
      end
      if ((state_q == SEQ_RUN) && !is_unit_job && ht_seq_done_valid) begin
        rows_out_q <= ht_seq_done.rows_out;
      end
      if ((state_q == SEQ_RUN) && is_unit_job && exec_seq_done_valid) begin
        rows_in_q  <= exec_seq_done.rows_in;
        rows_out_q <= exec_seq_done.rows_out;
      end
    end
  end

  assign seq_fe_done_valid         = state_q == SEQ_REPORT;
  assign seq_fe_done.ring          = job_q.ring;
  assign seq_fe_done.job           = job_q.job;
  assign seq_fe_done.code          = (code_q == CC_PENDING) ? CC_ABORTED : code_q;
  assign seq_fe_done.flags         = flags_q;
  assign seq_fe_done.detail        = detail_q;
  assign seq_fe_done.rows_in       = rows_in_q;
  assign seq_fe_done.rows_out      = rows_out_q;
  // Bus, page and ECC errors name an address, every other outcome reports 0
  assign seq_fe_done.error_address = ((code_q == CC_BUS_ERROR) || (code_q == CC_PAGE_ERROR) ||
      (code_q == CC_ECC_ERROR)) ? error_address_q : 64'd0;
  assign seq_fe_done.silent        = silent_q;

  // ==========================================================================
  // TABLE STATE UPDATE
  // ==========================================================================
  // A job's own update wins over a release in the same cycle. Once its
  // table has been released, a job leaves the table state alone. Internal
  // jobs of recovery leave it alone too, and the controller invalidates the
  // table when the recovered PROBE fails.
  logic         report_build;
  logic         build_aborted_early;
  logic         probe_on_recovery;
  logic         build_good;
  logic         record_write;
  logic         started_q;
  logic         released_q;
  table_state_e table_next;
  logic         table_update;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      released_q <= 1'b0;
    end else if (accept) begin
      started_q  <= 1'b0;
      released_q <= 1'b0;
    end else begin
      started_q  <= started_q || (state_q == SEQ_START);
      released_q <= released_q || fe_seq_table_release_valid;
    end
  end

  // A PROBE of the holder that fails its checks on a table marked for
  // recovery leaves the table invalid, like one that fails in recovery. The
  // recovery controller takes every such PROBE that passes them, so one that
  // reaches the sequencer with UNSUPPORTED found no controller and leaves
  // the table marked.
  assign probe_on_recovery = is_probe && holder_q && (table_state_q == TABLE_RECOVERY)
                           && (check_code != CC_PENDING) && (check_code != CC_UNSUPPORTED);

  // An ABORT that reaches a BUILD in its check skips the report below, so
  // the table it took or held is invalidated here instead.
  assign build_aborted_early = (state_q == SEQ_CHECK) && fe_abort && is_build
                             && (check_code == CC_PENDING);

  assign report_build = (state_q == SEQ_REPORT) && is_build && started_q && !released_q
                      && !internal_q;
  assign build_good   = code_q == CC_SUCCESS;
  assign record_write = (state_q == SEQ_START) && is_build && !internal_q;

  always_comb begin
    table_update = 1'b0;
    table_next   = table_state_q;
    if (rcv_seq_table_invalidate) begin
      table_update = 1'b1;
      table_next   = TABLE_INVALID;
    end else if (internal_q) begin
      table_update = 1'b0;
    end else if ((state_q == SEQ_CHECK) && !released_q
                 && (check_invalidate || probe_on_recovery || build_aborted_early)) begin
      table_update = 1'b1;
      table_next   = TABLE_INVALID;
    end else if ((state_q == SEQ_START) && takes_table && !released_q) begin
      table_update = 1'b1;
      table_next   = TABLE_EMPTY;
    end else if (report_build) begin
      table_update = 1'b1;
      if (!build_good) begin
        table_next = TABLE_INVALID;
      end else if (flags_q[FLAG_TABLE_OVERFLOW] || (table_state_q == TABLE_RECOVERY)) begin
        table_next = TABLE_RECOVERY;
      end else begin
        table_next = TABLE_VALID;
      end
    end else if ((state_q == SEQ_REPORT) && ecc_q && !released_q) begin
      table_update = 1'b1;
      table_next   = TABLE_INVALID;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state_q <= TABLE_EMPTY;
    end else if (table_update) begin
      table_state_q <= table_next;
    end else if (fe_seq_table_release_valid) begin
      table_state_q <= TABLE_EMPTY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_count_q <= '0;
    end else if (record_write) begin
      build_count_q <= takes_table ? BUILD_COUNT_W'(1) : build_count_q + 1'b1;
    end else if (fe_seq_table_release_valid
                 || ((state_q == SEQ_CHECK) && (check_invalidate || build_aborted_early)
                     && takes_table && !internal_q)) begin
      build_count_q <= '0;
    end
  end

  assign seq_fe_table_invalid  = table_state_q == TABLE_INVALID;
  assign seq_fe_table_recovery = table_state_q == TABLE_RECOVERY;

  // ==========================================================================
  // BUILD RECORDS
  // ==========================================================================
  build_record_t record;

  always_comb begin
    record             = '0;
    record.columns     = params.side_a_columns;
    record.config_word = params.config_word;
    record.hash_seed   = params.hash_seed;
    record.rowid_base  = params.side_a_rowid_base;
  end

  logic build_correctable;

  rh_ram_1r1w #(
      .DATA_W(BUILD_RECORD_W),
      .DEPTH (MAX_BUILDS),
      .MEMORY(MEM_BUILD_LIST)
  ) u_build_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (record_write),
      .write_address     (takes_table ? '0 : build_count_q[BUILD_INDEX_W-1:0]),
      .write_data        (record),
      .inject            (ras_seq_inject),
      .inject_taken      (seq_ras_inject_taken),
      .scrub             (ras_seq_scrub),
      .scrub_event       (seq_ras_scrub_event),
      .read_enable       (rcv_seq_build_read_valid),
      .read_address      (rcv_seq_build_read_index),
      .read_valid        (seq_rcv_build_valid),
      .read_data         (seq_rcv_build),
      .read_correctable  (build_correctable),
      .read_uncorrectable(seq_rcv_build_uncorrectable)
  );

  // Record errors are logged here, and the recovery controller fails the job
  // on an uncorrectable one
  logic [BUILD_INDEX_W-1:0] build_read_index_s1;
  logic [BUILD_INDEX_W-1:0] build_read_index_s2;

  always_ff @(posedge clk) begin
    if (rcv_seq_build_read_valid) begin
      build_read_index_s1 <= rcv_seq_build_read_index;
    end
    build_read_index_s2 <= build_read_index_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ras_event <= '0;
    end else begin
      seq_ras_event.valid   <= seq_rcv_build_valid &&
          (build_correctable || seq_rcv_build_uncorrectable);
      seq_ras_event.kind    <= seq_rcv_build_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      seq_ras_event.unit    <= UNIT_SEQUENCER;
      seq_ras_event.memory  <= MEM_BUILD_LIST;
      seq_ras_event.address <= 24'(build_read_index_s2);
    end
  end

  assign seq_rcv_build_count = build_count_q;

  // A corrected saved BUILD record is charged to the next internal job held
  // here, whose report hands the flag on to the recovered PROBE. A job already
  // in its report cycle leaves it to the next one, and the end of the
  // recovery drops it.
  assign build_corrected_take = build_corrected_q && internal_q
                              && (state_q != SEQ_IDLE) && (state_q != SEQ_REPORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_corrected_q <= 1'b0;
    end else if (!rcv_seq_job_internal) begin
      build_corrected_q <= 1'b0;
    end else if (seq_rcv_build_valid && build_correctable) begin
      build_corrected_q <= 1'b1;
    end else if (build_corrected_take) begin
      build_corrected_q <= 1'b0;
    end
  end

  // ==========================================================================
  // UNIT COMMANDS
  // ==========================================================================
  assign seq_dec_cmd_valid = (state_q == SEQ_RUN) && !is_unit_job && !dec_sent_q;

  always_comb begin
    seq_dec_cmd             = '0;
    seq_dec_cmd.side        = 1'b0;
    seq_dec_cmd.job         = job_q.job;
    seq_dec_cmd.opcode      = opcode;
    seq_dec_cmd.config_word = params.config_word;
    seq_dec_cmd.columns     = params.side_a_columns;
    seq_dec_cmd.rowid_base  = params.side_a_rowid_base;
  end

  assign seq_ht_cmd_valid = (state_q == SEQ_CLEAR)
                          || ((state_q == SEQ_RUN) && !is_unit_job && !ht_sent_q);

  always_comb begin
    seq_ht_cmd             = '0;
    seq_ht_cmd.job         = job_q.job;
    seq_ht_cmd.join_type   = desc.control.join_type;
    seq_ht_cmd.key1_enable = params.config_word.key1_enable;
    if (state_q == SEQ_CLEAR) begin
      seq_ht_cmd.op = HT_OP_CLEAR;
    end else if (is_probe) begin
      seq_ht_cmd.op = HT_OP_PROBE;
    end else begin
      seq_ht_cmd.op = HT_OP_BUILD;
    end
  end

  assign seq_exec_job_valid = state_q == SEQ_DISPATCH;

  always_comb begin
    seq_exec_job           = '0;
    seq_exec_job.job       = job_q.job;
    seq_exec_job.opcode    = opcode;
    seq_exec_job.join_type = desc.control.join_type;
    seq_exec_job.output0   = output0;
    seq_exec_job.params    = params;
  end

  // Hash configuration holds for the whole job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hash_seed        <= '0;
      seq_hash_key1_enable <= 1'b0;
    end else if (state_q == SEQ_START) begin
      seq_hash_seed        <= params.hash_seed;
      seq_hash_key1_enable <= params.config_word.key1_enable;
    end
  end

  // ==========================================================================
  // WRITE ENGINE
  // ==========================================================================
  assign seq_wr_job_valid = state_q == SEQ_START;
  assign seq_wr_job_tag = job_q.job;
  assign seq_wr_job_buffers[OUTPUT0] = output0;
  assign seq_wr_job_buffers[OUTPUT1] = params.output1;
  assign seq_wr_job_buffers[OUTPUT2] = params.output2;
  assign seq_wr_job_buffers[SCRATCH] = params.scratch;

  assign seq_wr_open_valid = state_q == SEQ_OPEN;
  assign seq_wr_open.job = job_q.job;
  assign seq_wr_open.address = output0.address[AXI_ADDR_W-1:0];
  assign seq_wr_open.capacity = output0.capacity;

  // After an abort the settle follows one cycle behind the abort pulses.
  assign seq_wr_settle_valid         = (state_q == SEQ_SETTLE)
                                     || ((state_q == SEQ_DRAIN) && !settle_sent_q);
  assign seq_wr_settle_job = job_q.job;

  // ==========================================================================
  // ABORTS
  // ==========================================================================
  assign seq_dec_abort = state_q == SEQ_ABORT;
  assign seq_hash_abort = state_q == SEQ_ABORT;
  assign seq_ht_abort = state_q == SEQ_ABORT;
  assign seq_exec_abort = state_q == SEQ_ABORT;
  assign seq_rd_abort_valid = state_q == SEQ_ABORT;
  assign seq_rd_abort_job = job_q.job;
  assign seq_wr_abort_valid = state_q == SEQ_ABORT;
  assign seq_wr_abort_job = job_q.job;

endmodule
