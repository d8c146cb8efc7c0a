// Unit testbench of the job sequencer with stand-in decoder, table, read and write engines.
module tb;
  import rh_pkg::*;

  // ==========================================================================
  // CLOCK, RESET, WATCHDOG
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // One generator for every process, seeded from +seed, so each seed gives
  // its own run whatever the simulator seed.
  longint unsigned random_state = 64'd1;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[31:0];
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + (next_random() % (high - low + 1));
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                  job_valid = 1'b0;
  logic                  job_ready;
  job_dispatch_t         job;
  logic                  done_valid;
  job_done_t             done;
  logic                  abort_valid = 1'b0;
  logic                  abort_silent = 1'b0;
  logic                  table_held = 1'b0;
  ring_t                 table_owner = '0;
  logic                  release_valid = 1'b0;
  logic                  table_invalid;
  logic                  table_recovery;
  logic                  dec_cmd_valid;
  logic                  dec_cmd_ready;
  dec_cmd_t              dec_cmd;
  logic                  dec_abort;
  logic                  dec_done_valid;
  unit_done_t            dec_done;
  key_t                  hash_seed;
  logic                  hash_key1_enable;
  logic                  hash_abort;
  logic                  ht_cmd_valid;
  logic                  ht_cmd_ready;
  ht_cmd_t               ht_cmd;
  logic                  ht_abort;
  logic                  ht_done_valid;
  unit_done_t            ht_done;
  logic                  rd_fault_valid;
  rd_fault_t             rd_fault;
  logic                  rd_abort_valid;
  job_tag_t              rd_abort_job;
  logic                  rd_drained_valid;
  job_tag_t              rd_drained_job;
  logic                  wr_job_valid;
  job_tag_t              wr_job_tag;
  buffer_t         [3:0] wr_job_buffers;
  logic                  wr_open_valid;
  logic                  wr_open_ready;
  wr_open_t              wr_open;
  logic                  wr_settle_valid;
  job_tag_t              wr_settle_job;
  logic                  wr_settled_valid;
  wr_settled_t           wr_settled;
  logic                  wr_abort_valid;
  job_tag_t              wr_abort_job;

  exec_e                 exec_select;
  logic                  exec_job_valid;
  logic                  exec_job_ready;
  unit_job_t             exec_job;
  logic                  exec_abort;
  logic                  exec_done_valid;
  unit_done_t            exec_done;

  logic                  rcv_internal = 1'b0;
  logic                  build_read_valid = 1'b0;
  logic [rh_frontend_pkg::BUILD_INDEX_W-1:0] build_read_index = '0;
  logic                  build_valid;
  logic                  build_uncorrectable;
  ras_event_t            seq_ras_event;
  ras_inject_t           build_inject = '0;
  logic                  build_inject_taken;
  logic                  rd_corrected_valid = 1'b0;
  job_tag_t              rd_corrected_job = '0;

  rh_job_sequencer u_dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .fe_seq_job_valid                (job_valid),
      .seq_fe_job_ready                (job_ready),
      .fe_seq_job                      (job),
      .rcv_seq_job_internal            (rcv_internal),
      .seq_fe_done_valid               (done_valid),
      .seq_fe_done                     (done),
      .fe_seq_abort_valid              (abort_valid),
      .fe_seq_abort_silent             (abort_silent),
      .fe_seq_table_held               (table_held),
      .fe_seq_table_owner              (table_owner),
      .fe_seq_table_release_valid      (release_valid),
      .fe_seq_table_release_invalidate (1'b0),
      .seq_fe_table_invalid            (table_invalid),
      .seq_fe_table_recovery           (table_recovery),
      .rcv_seq_table_invalidate        (1'b0),
      .seq_dec_cmd_valid               (dec_cmd_valid),
      .dec_seq_cmd_ready               (dec_cmd_ready),
      .seq_dec_cmd                     (dec_cmd),
      .seq_dec_abort                   (dec_abort),
      .dec_seq_done_valid              (dec_done_valid),
      .dec_seq_done                    (dec_done),
      .seq_hash_seed                   (hash_seed),
      .seq_hash_key1_enable            (hash_key1_enable),
      .seq_hash_abort                  (hash_abort),
      .seq_ht_cmd_valid                (ht_cmd_valid),
      .ht_seq_cmd_ready                (ht_cmd_ready),
      .seq_ht_cmd                      (ht_cmd),
      .seq_ht_abort                    (ht_abort),
      .seq_exec_select                 (exec_select),
      .seq_exec_job_valid              (exec_job_valid),
      .exec_seq_job_ready              (exec_job_ready),
      .seq_exec_job                    (exec_job),
      .seq_exec_abort                  (exec_abort),
      .exec_seq_done_valid             (exec_done_valid),
      .exec_seq_done                   (exec_done),
      .ht_seq_done_valid               (ht_done_valid),
      .ht_seq_done                     (ht_done),
      .rd_seq_fault_valid              (rd_fault_valid),
      .rd_seq_fault                    (rd_fault),
      .seq_rd_abort_valid              (rd_abort_valid),
      .seq_rd_abort_job                (rd_abort_job),
      .rd_seq_drained_valid            (rd_drained_valid),
      .rd_seq_drained_job              (rd_drained_job),
      .rd_seq_corrected_valid          (rd_corrected_valid),
      .rd_seq_corrected_job            (rd_corrected_job),
      .seq_wr_job_valid                (wr_job_valid),
      .seq_wr_job_tag                  (wr_job_tag),
      .seq_wr_job_buffers              (wr_job_buffers),
      .seq_wr_open_valid               (wr_open_valid),
      .wr_seq_open_ready               (wr_open_ready),
      .seq_wr_open                     (wr_open),
      .seq_wr_settle_valid             (wr_settle_valid),
      .seq_wr_settle_job               (wr_settle_job),
      .wr_seq_settled_valid            (wr_settled_valid),
      .wr_seq_settled                  (wr_settled),
      .seq_wr_abort_valid              (wr_abort_valid),
      .seq_wr_abort_job                (wr_abort_job),
      .rcv_seq_build_read_valid        (build_read_valid),
      .rcv_seq_build_read_index        (build_read_index),
      .seq_rcv_build_valid             (build_valid),
      .seq_rcv_build                   (),
      .seq_rcv_build_uncorrectable     (build_uncorrectable),
      .seq_rcv_build_count             (),
      .seq_ras_event                   (seq_ras_event),
      .ras_seq_scrub                   ('0),
      .seq_ras_scrub_event             (),
      .ras_seq_inject                  (build_inject),
      .seq_ras_inject_taken            (build_inject_taken)
  );

  // ==========================================================================
  // STAND-IN UNITS
  // ==========================================================================
  // What the next job's units report; the test sets these before each job.
  logic [7:0] dec_code = CC_SUCCESS;
  logic [7:0] ht_code = CC_SUCCESS;
  logic [7:0] ht_flags = '0;
  logic [7:0] settle_code = CC_SUCCESS;
  logic [7:0] exec_code = CC_SUCCESS;
  logic [7:0] dec_flags = 8'(1 << FLAG_CORRECTED);
  logic [7:0] exec_flags = 8'(1 << FLAG_CORRECTED);
  bit         unit_dec_done = 1'b0;  // a unit job's decoder also reports to the sequencer
  int         read_corrected_delay = -1;  // cycles after the job's first command, -1 for none
  job_tag_t   read_corrected_offset = '0;  // added to the job's tag
  longint     read_corrected_due = -1;
  longint     exec_due = -1;
  bit         exec_seen;
  exec_e      exec_select_seen;
  int         fault_delay = -1;  // cycles after the decoder command, -1 for none
  longint     dec_due = -1;
  longint     ht_due = -1;
  longint     fault_due = -1;
  longint     drain_due = -1;
  longint     settle_due = -1;
  bit         dec_seen;
  bit         ht_build_seen;
  bit         ht_clear_seen;
  bit         open_seen;
  bit         drained_sent;
  bit         settled_sent;
  int         abort_count;
  ht_op_e     ht_op_seen;
  job_tag_t   current_tag;

  always @(posedge clk) begin
    dec_cmd_ready    <= (next_random() % 4) != 0;
    ht_cmd_ready     <= (next_random() % 4) != 0;
    wr_open_ready    <= (next_random() % 4) != 0;
    exec_job_ready   <= (next_random() % 4) != 0;
    exec_done_valid  <= 1'b0;
    dec_done_valid   <= 1'b0;
    ht_done_valid    <= 1'b0;
    rd_fault_valid   <= 1'b0;
    rd_drained_valid <= 1'b0;
    wr_settled_valid <= 1'b0;
    rd_corrected_valid <= 1'b0;

    if (dec_cmd_valid && dec_cmd_ready) begin
      dec_seen = 1'b1;
      dec_due  = cycle + pick(5, 40);
      if (read_corrected_delay >= 0) read_corrected_due = cycle + read_corrected_delay;
      if (fault_delay >= 0) fault_due = cycle + fault_delay;
      if (dec_cmd.columns != job.params.side_a_columns || dec_cmd.side != 1'b0
          || dec_cmd.rowid_base != job.params.side_a_rowid_base || dec_cmd.job != job.job) begin
        fail("decoder command does not carry side A of the job");
      end
    end
    if (ht_cmd_valid && ht_cmd_ready) begin
      ht_op_seen = ht_cmd.op;
      if (ht_cmd.op == HT_OP_CLEAR) ht_clear_seen = 1'b1;
      else ht_build_seen = 1'b1;
      ht_due = cycle + pick(5, 40);
      if (ht_cmd.job != job.job || ht_cmd.join_type != job.desc.control.join_type) begin
        fail("table command fields wrong");
      end
    end
    if (wr_open_valid && wr_open_ready) open_seen = 1'b1;
    if (exec_job_valid && exec_job_ready) begin
      exec_seen        = 1'b1;
      exec_select_seen = exec_select;
      exec_due         = cycle + pick(5, 60);
      if (unit_dec_done) dec_due = exec_due - pick(0, 4);
      if (read_corrected_delay >= 0) read_corrected_due = cycle + read_corrected_delay;
      if (exec_job.job != job.job || exec_job.opcode != job.desc.control.opcode
          || exec_job.params != job.params || exec_job.join_type != job.desc.control.join_type) begin
        fail("unit job does not carry the dispatched job");
      end
      if (exec_job.output0.address != (job.desc.control.chain ? job.params.output0.address
                                                              : job.desc.buffer2)) begin
        fail("unit job output 0 not resolved");
      end
    end

    if (dec_abort || ht_abort || rd_abort_valid || wr_abort_valid || hash_abort || exec_abort) begin
      abort_count++;
      dec_due   = -1;
      ht_due    = -1;
      exec_due  = -1;
      fault_due = -1;
      read_corrected_due = -1;
      if (rd_abort_job != job.job || wr_abort_job != job.job) fail("abort with the wrong tag");
      drain_due = cycle + pick(1, 30);
    end
    if (wr_settle_valid) begin
      if (wr_settle_job != job.job) fail("settle with the wrong tag");
      settle_due = cycle + pick(1, 30);
    end

    if (dec_due >= 0 && cycle >= dec_due) begin
      dec_done_valid <= 1'b1;
      dec_done       <= '{code: dec_code, flags: dec_flags, rows_in: 64'd999, rows_out: 64'd123,
                          error_address: 48'h1234_5000};
      dec_due = -1;
    end
    if (ht_due >= 0 && cycle >= ht_due) begin
      ht_done_valid <= 1'b1;
      if (ht_op_seen == HT_OP_CLEAR) begin
        ht_done <= '{code: CC_SUCCESS, flags: 8'h00, rows_in: 0, rows_out: 0, error_address: 0};
      end else begin
        ht_done <= '{code: ht_code, flags: ht_flags, rows_in: 64'd777, rows_out: 64'd45,
                     error_address: 48'h5555_0000};
      end
      ht_due = -1;
    end
    if (exec_due >= 0 && cycle >= exec_due) begin
      exec_done_valid <= 1'b1;
      exec_done       <= '{code: exec_code, flags: exec_flags, rows_in: 64'd321, rows_out: 64'd87,
                           error_address: 48'h0};
      exec_due = -1;
    end
    if (build_inject_taken) build_inject <= '0;
    if (read_corrected_due >= 0 && cycle >= read_corrected_due) begin
      rd_corrected_valid <= 1'b1;
      rd_corrected_job   <= job.job + read_corrected_offset;
      read_corrected_due = -1;
    end
    if (fault_due >= 0 && cycle >= fault_due) begin
      rd_fault_valid <= 1'b1;
      rd_fault       <= '{job: job.job, address: 48'hABC_0040};
      fault_due = -1;
    end
    if (drain_due >= 0 && cycle >= drain_due) begin
      rd_drained_valid <= 1'b1;
      rd_drained_job   <= job.job;
      drained_sent = 1'b1;
      drain_due = -1;
    end
    if (settle_due >= 0 && cycle >= settle_due) begin
      wr_settled_valid <= 1'b1;
      wr_settled       <= '{job: job.job, error: settle_code != CC_SUCCESS,
                            overflow: settle_code == CC_OVERFLOW,
                            poisoned: settle_code == CC_ECC_ERROR, error_address: 48'h7777_0000,
                            bytes_written: 0, corrected: 1'b0};
      settled_sent = 1'b1;
      settle_due = -1;
    end
  end

  // ==========================================================================
  // JOB DRIVER
  // ==========================================================================
  job_tag_t next_tag = '0;

  function automatic job_dispatch_t make_job(ring_t ring, opcode_e opcode, bit new_table = 1'b0,
                                             bit release_table = 1'b0, bit chain = 1'b0);
    job_dispatch_t made = '0;
    made.ring                            = ring;
    made.job                             = next_tag;
    made.desc_address                    = 48'h2000 + 48'(ring) * 48'h100;
    made.desc.status.own                 = 1'b1;
    made.desc.status.code                = CC_PENDING;
    made.desc.control.opcode             = opcode;
    made.desc.control.join_type          = JOIN_SEMI;
    made.desc.control.new_table          = new_table;
    made.desc.control.release_table      = release_table;
    made.desc.control.chain              = chain;
    made.desc.buffer2                    = 64'h9_0000;
    made.params.output0.address          = 64'hA_0000;
    made.params.output0.capacity         = 64'h1000;
    made.params.output1.address          = 64'hB_0000;
    made.params.output1.capacity         = 64'h40;
    made.params.side_a_columns[0].address = 64'hC_0000;
    made.params.side_a_columns[0].length = 64'h400;
    made.params.side_a_rowid_base        = 64'd5000;
    made.params.hash_seed                = 64'hFEED_0000_0000_0001;
    made.params.config_word.fanout_log2  = 4'd4;
    return made;
  endfunction

  // Drive one job to completion and check its report.
  task automatic run_job(job_dispatch_t made, logic [7:0] code, unit_e detail, bit silent = 1'b0,
                         int abort_at = -1);
    longint limit;
    dec_seen      = 1'b0;
    ht_build_seen = 1'b0;
    ht_clear_seen = 1'b0;
    open_seen     = 1'b0;
    exec_seen     = 1'b0;
    drained_sent  = 1'b0;
    settled_sent  = 1'b0;
    abort_count   = 0;
    @(negedge clk);
    job       = made;
    job_valid = 1'b1;
    do @(posedge clk); while (!job_ready);
    #1 job_valid = 1'b0;
    next_tag = next_tag + 1'b1;
    if (made.desc.control.opcode == OP_BUILD && made.desc.control.new_table) begin
      table_held  = 1'b1;
      table_owner = made.ring;
    end
    if (abort_at >= 0) begin
      repeat (abort_at) @(posedge clk);
      @(negedge clk);
      abort_valid  = 1'b1;
      abort_silent = silent;
      @(posedge clk);
      #1 abort_valid = 1'b0;
    end
    limit = cycle + 5000;
    while (!done_valid && cycle < limit) @(posedge clk);
    if (!done_valid) begin
      fail("no done");
      return;
    end
    if (done.job != made.job || done.ring != made.ring) fail("done for the wrong job");
    if (done.silent != silent) fail($sformatf("silent %0b, expected %0b", done.silent, silent));
    if (!silent && done.code != code) begin
      fail($sformatf("code %h, expected %h", done.code, code));
    end
    if (!silent && code != CC_SUCCESS && done.detail[3:0] != 4'(detail)) begin
      fail($sformatf("detail %0d, expected %0d", done.detail[3:0], detail));
    end
    if (abort_count != 0 && !(drained_sent && settled_sent)) begin
      fail("done before the read drain and the write settle");
    end
    @(posedge clk);
  endtask

  task automatic expect_no_units();
    if (dec_seen || ht_build_seen || ht_clear_seen || open_seen || exec_seen) begin
      fail("units started for a job that fails its checks");
    end
  endtask

  task automatic expect_table(bit invalid, bit recovery);
    if (table_invalid != invalid || table_recovery != recovery) begin
      fail($sformatf("table invalid %0b recovery %0b, expected %0b %0b", table_invalid,
                     table_recovery, invalid, recovery));
    end
  endtask

  task automatic expect_corrected(bit expected, string what);
    if (done.flags[FLAG_CORRECTED] != expected) begin
      fail($sformatf("%s: CORRECTED %0b, expected %0b", what, done.flags[FLAG_CORRECTED],
                     expected));
    end
  endtask

  // One read of a saved BUILD record as the recovery controller makes it
  task automatic read_build_record(int index, bit corrected);
    int waited = 0;
    @(negedge clk);
    build_read_valid = 1'b1;
    build_read_index = rh_frontend_pkg::BUILD_INDEX_W'(index);
    @(negedge clk);
    build_read_valid = 1'b0;
    while (!build_valid && waited < 8) begin
      @(negedge clk);
      waited++;
    end
    if (!build_valid) begin
      fail("no saved BUILD record read back");
      return;
    end
    if (build_uncorrectable) fail("saved BUILD record read back uncorrectable");
    @(negedge clk);
    if (seq_ras_event.valid != corrected || (corrected && (seq_ras_event.kind != RAS_CORRECTABLE
        || seq_ras_event.memory != MEM_BUILD_LIST || seq_ras_event.unit != UNIT_SEQUENCER))) begin
      fail($sformatf("saved BUILD record read: RAS event valid %0b kind %0d memory %0d",
                     seq_ras_event.valid, seq_ras_event.kind, seq_ras_event.memory));
    end
  endtask

  // A job that the front end marked for a corrected descriptor or parameter
  // block line reports FLAGS bit 2, and the job after it does not.
  task automatic test_front_corrected();
    job_dispatch_t made;
    dec_flags  = '0;
    exec_flags = '0;
    made = make_job(2, OP_FILTER);
    made.desc.status.flags[FLAG_CORRECTED] = 1'b1;
    run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "FILTER marked by the front end");
    run_job(make_job(2, OP_FILTER), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "FILTER after a marked one");
    made = make_job(3, OP_BUILD, 1'b1);
    made.desc.status.flags[FLAG_CORRECTED] = 1'b1;
    run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "BUILD marked by the front end");
    run_job(make_job(3, OP_PROBE), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "PROBE after a marked BUILD");
    made = make_job(3, OP_PROBE);
    made.desc.status.flags[FLAG_CORRECTED] = 1'b1;
    run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "PROBE marked by the front end");
    made = make_job(1, OP_SORT);
    made.desc.status.flags[FLAG_CORRECTED] = 1'b1;
    run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "SORT marked by the front end");
    run_job(make_job(1, OP_PARTITION), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "PARTITION after a marked SORT");
    dec_flags  = 8'(1 << FLAG_CORRECTED);
    exec_flags = 8'(1 << FLAG_CORRECTED);
  endtask

  task automatic pulse_release();
    @(negedge clk);
    release_valid = 1'b1;
    table_held    = 1'b0;
    @(posedge clk);
    #1 release_valid = 1'b0;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  initial begin
    int unsigned seed = 1;
    string test_name = "directed";
    job_dispatch_t made;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    random_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 1;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (test_name == "front_corrected") begin
      test_front_corrected();
      report_and_finish(seed);
    end else if (test_name != "directed") begin
      fail($sformatf("unknown test %s", test_name));
      report_and_finish(seed);
    end

    // Checks before any unit starts
    made = make_job(0, opcode_e'(4'h7));
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    expect_no_units();
    made = make_job(0, OP_PROBE);
    made.desc.control.join_type = join_e'(2'd3);
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    made = make_job(0, OP_PROBE);
    made.params.side_b_columns[2].address = 64'hD_0008;
    made.params.side_b_columns[2].length  = 64'h40;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    expect_no_units();
    made = make_job(1, OP_PARTITION);
    made.params.config_word.fanout_log2 = 4'd9;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    made = make_job(1, OP_PARTITION);
    made.params.config_word.fanout_log2 = 4'd8;
    made.params.config_word.radix_shift = 6'd25;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    made = make_job(1, OP_FILTER);
    made.params.predicates[2].enable = 1'b1;
    made.params.predicates[2].column = 2'd1;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    made = make_job(1, OP_FILTER);
    made.params.predicates[0].enable = 1'b1;
    made.params.predicates[0].column = 2'd2;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    made = make_job(1, OP_FILTER);
    made.params.predicates[1].enable = 1'b1;
    made.params.predicates[1].op     = PRED_SET;
    made.params.predicates[1].hi     = 64'd17;
    run_job(made, CC_DESC_ERROR, UNIT_SEQUENCER);
    expect_no_units();

    // SORT and SMJ run in the sort unit
    run_job(make_job(1, OP_SORT), CC_SUCCESS, UNIT_SEQUENCER);
    if (!exec_seen || dec_seen || ht_build_seen) fail("SORT not handed to the sort unit alone");
    if (exec_select_seen != EXEC_SORT) fail("SORT select wrong");
    run_job(make_job(1, OP_SMJ, 1'b0, 1'b0, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    if (!exec_seen || dec_seen || ht_build_seen) fail("SMJ not handed to the sort unit alone");
    if (exec_select_seen != EXEC_SORT) fail("SMJ select wrong");

    // Filter and partition run in their units
    for (int opcode = 1; opcode <= 2; opcode++) begin
      made = make_job(1, opcode_e'(opcode), 1'b0, 1'b0, opcode[0]);
      made.params.config_word.fanout_log2 = 4'd8;
      made.params.config_word.radix_shift = 6'd24;
      made.params.predicates[3].enable    = 1'b1;
      made.params.predicates[3].op        = PRED_SET;
      made.params.predicates[3].hi        = 64'd16;
      run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
      if (!exec_seen || dec_seen || ht_build_seen) fail("unit job not handed to its unit alone");
      if (done.rows_in != 64'd321 || done.rows_out != 64'd87) fail("unit rows not reported");
      if (!done.flags[FLAG_CORRECTED]) fail("unit flags lost");
      if (exec_select_seen != ((opcode == 1) ? EXEC_FILTER : EXEC_PARTITION)) begin
        fail("unit select wrong");
      end
    end
    exec_code = CC_OVERFLOW;
    run_job(make_job(1, OP_PARTITION), CC_OVERFLOW, UNIT_PARTITION);
    if (abort_count == 0) fail("unit failure did not abort");
    exec_code = CC_ECC_ERROR;
    run_job(make_job(1, OP_FILTER), CC_ECC_ERROR, UNIT_FILTER);
    exec_code = CC_SUCCESS;
    run_job(make_job(1, OP_PARTITION), CC_ABORTED, UNIT_FRONTEND, 1'b0, 8);
    run_job(make_job(1, OP_FILTER), CC_SUCCESS, UNIT_SEQUENCER);
    made = make_job(2, OP_PROBE);
    made.desc.status.code   = CC_BUS_ERROR;
    made.desc.status.detail = 8'(UNIT_FRONTEND);
    made.desc.error_address = 64'h3_0040;
    run_job(made, CC_BUS_ERROR, UNIT_FRONTEND);
    if (done.error_address != 64'h3_0040) fail("front-end error address not passed on");
    made = make_job(2, OP_SORT);
    made.desc.status.code   = CC_ECC_ERROR;
    made.desc.status.detail = 8'(UNIT_FRONTEND);
    made.desc.error_address = 64'h3_0180;
    run_job(made, CC_ECC_ERROR, UNIT_FRONTEND);
    expect_no_units();
    if (done.error_address != 64'h3_0180) fail("poisoned parameter line address not passed on");
    run_job(make_job(1, OP_PROBE), CC_TABLE_ERROR, UNIT_SEQUENCER);
    run_job(make_job(1, OP_BUILD), CC_TABLE_ERROR, UNIT_SEQUENCER);
    expect_no_units();

    // BUILD with NEW clears, then builds
    made = make_job(0, OP_BUILD, 1'b1);
    run_job(made, CC_SUCCESS, UNIT_SEQUENCER);
    if (!ht_clear_seen || !ht_build_seen || !dec_seen) fail("BUILD did not clear and build");
    if (done.rows_in != 64'd123 || done.rows_out != 64'd45) fail("BUILD rows wrong");
    if (!done.flags[FLAG_CORRECTED]) fail("decoder flags lost");
    if (hash_seed != made.params.hash_seed) fail("hash seed not applied");
    if (wr_job_buffers[0].address != made.desc.buffer2) fail("output 0 not resolved in ring mode");
    expect_table(1'b0, 1'b0);

    // PROBE from the holder, ring and chain mode outputs
    run_job(make_job(0, OP_PROBE), CC_SUCCESS, UNIT_SEQUENCER);
    if (!open_seen || ht_op_seen != HT_OP_PROBE) fail("PROBE did not open output 0 and probe");
    if (wr_open.address != 48'h9_0000) fail("PROBE output 0 should be buffer2 in ring mode");
    run_job(make_job(0, OP_PROBE, 1'b0, 1'b0, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    if (wr_open.address != 48'hA_0000) fail("PROBE output 0 should be word 20 in chain mode");

    // Eight builds are recorded, a ninth fails and invalidates
    for (int build = 0; build < 7; build++) begin
      run_job(make_job(0, OP_BUILD), CC_SUCCESS, UNIT_SEQUENCER);
    end
    run_job(make_job(0, OP_BUILD), CC_TABLE_ERROR, UNIT_SEQUENCER);
    expect_table(1'b1, 1'b0);
    run_job(make_job(0, OP_PROBE), CC_TABLE_ERROR, UNIT_SEQUENCER);

    // Overflow marks the table for recovery
    ht_flags = 8'(1 << FLAG_TABLE_OVERFLOW);
    run_job(make_job(0, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    ht_flags = '0;
    expect_table(1'b0, 1'b1);
    run_job(make_job(0, OP_PROBE), CC_UNSUPPORTED, UNIT_SEQUENCER);
    run_job(make_job(0, OP_BUILD), CC_UNSUPPORTED, UNIT_SEQUENCER);
    expect_table(1'b0, 1'b1);

    // A ninth BUILD on a table marked for recovery is UNSUPPORTED and leaves it marked
    run_job(make_job(0, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    for (int build = 0; build < 7; build++) begin
      if (build == 6) ht_flags = 8'(1 << FLAG_TABLE_OVERFLOW);
      run_job(make_job(0, OP_BUILD), CC_SUCCESS, UNIT_SEQUENCER);
    end
    ht_flags = '0;
    expect_table(1'b0, 1'b1);
    run_job(make_job(0, OP_BUILD), CC_UNSUPPORTED, UNIT_SEQUENCER);
    expect_table(1'b0, 1'b1);

    // A decoder error aborts every unit and invalidates the table
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    dec_code = CC_PAGE_ERROR;
    run_job(make_job(3, OP_BUILD), CC_PAGE_ERROR, UNIT_DECODER);
    dec_code = CC_SUCCESS;
    if (abort_count == 0) fail("decoder error did not abort");
    if (done.error_address != 64'h1234_5000) fail("decoder error address lost");
    expect_table(1'b1, 1'b0);

    // Read fault, write errors, ECC error and aborts on a PROBE
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    fault_delay = 2;
    run_job(make_job(3, OP_PROBE), CC_BUS_ERROR, UNIT_READ);
    fault_delay = -1;
    if (done.error_address != 64'hABC_0040) fail("read fault address lost");
    expect_table(1'b0, 1'b0);
    settle_code = CC_BUS_ERROR;
    run_job(make_job(3, OP_PROBE), CC_BUS_ERROR, UNIT_WRITE);
    settle_code = CC_OVERFLOW;
    run_job(make_job(3, OP_PROBE), CC_OVERFLOW, UNIT_WRITE);
    settle_code = CC_ECC_ERROR;
    run_job(make_job(3, OP_PROBE), CC_ECC_ERROR, UNIT_WRITE);
    if (done.error_address != 64'd0) fail("a write engine parity error named an address");
    settle_code = CC_SUCCESS;
    run_job(make_job(3, OP_PROBE), CC_ABORTED, UNIT_FRONTEND, 1'b0, 3);
    if (abort_count == 0) fail("front-end abort did not abort the units");
    run_job(make_job(3, OP_PROBE), CC_ABORTED, UNIT_FRONTEND, 1'b1, 6);
    ht_code = CC_ECC_ERROR;
    run_job(make_job(3, OP_PROBE), CC_ECC_ERROR, UNIT_TABLE);
    if (done.error_address != 64'h5555_0000) fail("hash table error address lost");
    ht_code = CC_SUCCESS;
    expect_table(1'b1, 1'b0);

    // An ABORT fails a BUILD in its check or later and leaves the table invalid
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    expect_table(1'b0, 1'b0);
    run_job(make_job(3, OP_BUILD, 1'b1), CC_ABORTED, UNIT_FRONTEND, 1'b0, 0);
    expect_no_units();
    expect_table(1'b1, 1'b0);
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    run_job(make_job(3, OP_BUILD), CC_ABORTED, UNIT_FRONTEND, 1'b0, 0);
    expect_no_units();
    expect_table(1'b1, 1'b0);
    run_job(make_job(3, OP_PROBE), CC_TABLE_ERROR, UNIT_SEQUENCER);
    run_job(make_job(3, OP_BUILD, 1'b1), CC_ABORTED, UNIT_FRONTEND, 1'b0, 4);
    if (abort_count == 0) fail("ABORT of a BUILD in its clear did not abort the units");
    expect_table(1'b1, 1'b0);
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    run_job(make_job(3, OP_BUILD), CC_ABORTED, UNIT_FRONTEND, 1'b0, 4);
    expect_table(1'b1, 1'b0);

    // An ABORT of a PROBE leaves the table valid for the PROBE behind it
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    run_job(make_job(3, OP_PROBE), CC_ABORTED, UNIT_FRONTEND, 1'b0, 0);
    run_job(make_job(3, OP_PROBE), CC_ABORTED, UNIT_FRONTEND, 1'b0, 4);
    expect_table(1'b0, 1'b0);
    run_job(make_job(3, OP_PROBE), CC_SUCCESS, UNIT_SEQUENCER);
    ht_code = CC_ECC_ERROR;
    run_job(make_job(3, OP_PROBE), CC_ECC_ERROR, UNIT_TABLE);
    ht_code = CC_SUCCESS;

    // A released table is free and not invalid
    pulse_release();
    @(posedge clk);
    expect_table(1'b0, 1'b0);
    run_job(make_job(3, OP_PROBE), CC_TABLE_ERROR, UNIT_SEQUENCER);

    // The decoder of a unit job reports to the sequencer too
    dec_flags     = 8'(1 << FLAG_CORRECTED);
    exec_flags    = '0;
    unit_dec_done = 1'b1;
    for (int opcode = 1; opcode <= 3; opcode++) begin
      run_job(make_job(1, opcode_e'(opcode)), CC_SUCCESS, UNIT_SEQUENCER);
      expect_corrected(1'b1, $sformatf("decoder report of opcode %0d", opcode));
    end
    run_job(make_job(1, OP_SMJ, 1'b0, 1'b0, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "decoder report of an SMJ");
    dec_flags = '0;
    run_job(make_job(1, OP_SORT), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "SORT without a correction");
    unit_dec_done = 1'b0;

    // Corrected reassembly buffer lines of the job, and of another tag
    read_corrected_delay = 3;
    run_job(make_job(1, OP_FILTER), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "corrected line of a FILTER");
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "corrected line of a BUILD");
    read_corrected_offset = 1;
    run_job(make_job(3, OP_PROBE), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "corrected line of another job");
    read_corrected_offset = 0;
    read_corrected_delay  = -1;

    // A corrected saved BUILD record reaches the next internal job of its recovery alone
    build_inject = '{single_bit: 1'b1, double_bit: 1'b0};
    run_job(make_job(3, OP_BUILD, 1'b1), CC_SUCCESS, UNIT_SEQUENCER);
    if (build_inject != '0) fail("the armed flip was not taken by the saved BUILD record");
    expect_corrected(1'b0, "BUILD whose saved record took the flip");
    rcv_internal = 1'b1;
    read_build_record(0, 1'b1);
    run_job(make_job(3, OP_FILTER), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b1, "internal job after a corrected saved BUILD record");
    run_job(make_job(3, OP_FILTER), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "second internal job after one corrected record");
    read_build_record(0, 1'b1);
    @(negedge clk);
    rcv_internal = 1'b0;
    repeat (2) @(negedge clk);
    rcv_internal = 1'b1;
    run_job(make_job(3, OP_PARTITION), CC_SUCCESS, UNIT_SEQUENCER);
    expect_corrected(1'b0, "internal job of a later recovery");
    rcv_internal = 1'b0;
    dec_flags    = 8'(1 << FLAG_CORRECTED);
    exec_flags   = 8'(1 << FLAG_CORRECTED);

    report_and_finish(seed);
  end

  task automatic report_and_finish(int unsigned seed);
    if (errors == 0) $display("TEST PASSED: seed %0d, %0d cycles", seed, cycle);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
