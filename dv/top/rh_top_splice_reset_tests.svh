  // ==========================================================================
  // SPLICE AFTER AN ABORT: CONSTANTS AND STATE
  // ==========================================================================
  // Encodings of the recovery controller, sequencer and arithmetic states that the trigger reads
  localparam logic [3:0] SPLICE_RCV_IDLE = 4'd0;
  localparam logic [3:0] SPLICE_RCV_CALC = 4'd4;
  localparam logic [3:0] SPLICE_RCV_PREPARE = 4'd7;
  localparam logic [3:0] SPLICE_RCV_ISSUE = 4'd8;
  localparam logic [3:0] SPLICE_RCV_WAIT = 4'd9;
  localparam logic [3:0] SPLICE_PROG_COPY_PREP = 4'd3;
  localparam logic [3:0] SPLICE_PROG_OUT_PREP = 4'd10;
  localparam logic [3:0] SPLICE_SEQ_CHECK = 4'd1;

  // Cycles from the call of axil_write to the abort at the recovery controller
  localparam int unsigned SPLICE_RESET_LAG = 4;
  localparam int unsigned SPLICE_ABORT_LAG = 3;

  bit              splice_watch = 1'b0;
  longint unsigned splice_abort_cycle = 0;
  logic [3:0]      splice_abort_state;
  logic [3:0]      splice_abort_sequencer;
  logic            splice_abort_held;

  // Sampled between clock edges, so that every flop shows the cycle's value
  always @(negedge clk) begin
    if (rst_n && splice_watch && splice_abort_cycle == 0 && u_dut.u_recovery.fe_rcv_abort_valid)
    begin
      splice_abort_cycle     = cycle;
      splice_abort_state     = u_dut.u_recovery.state_q;
      splice_abort_sequencer = u_dut.u_sequencer.state_q;
      splice_abort_held      = splice_held();
    end
  end

  // ==========================================================================
  // SPLICE AFTER AN ABORT: HELPERS
  // ==========================================================================
  // The controller starts the arithmetic program that places the next internal job
  function automatic bit splice_calc(logic [3:0] program_id);
    /*verilator no_inline_task*/
    return u_dut.u_recovery.state_q == SPLICE_RCV_CALC &&
        u_dut.u_recovery.program_q == program_id;
  endfunction

  // A line tail is kept on either stream
  function automatic bit splice_held();
    /*verilator no_inline_task*/
    return u_dut.u_recovery_splice.g_stream[0].held_q ||
        u_dut.u_recovery_splice.g_stream[1].held_q;
  endfunction

  function automatic bit splice_skids_empty();
    /*verilator no_inline_task*/
    return !u_dut.g_wr_skid[0].u_wr_skid.main_valid_q &&
        !u_dut.g_wr_skid[0].u_wr_skid.skid_valid_q &&
        !u_dut.g_wr_skid[1].u_wr_skid.main_valid_q &&
        !u_dut.g_wr_skid[1].u_wr_skid.skid_valid_q;
  endfunction

  // Writes ring 0's CONTROL so that the abort reaches the recovery controller window cycles
  // after it enters PREPARE for an internal job that appends to a line tail: a copy of the
  // second saved BUILD, or a sub-partition PROBE. The length of the placement program is
  // taken from the first job of the same kind, which finds no tail.
  task automatic splice_abort_at(int unsigned window, bit reset, bit copy);
    /*verilator no_inline_task*/
    longint unsigned calc;
    longint unsigned prepare;
    longint unsigned target;
    longint unsigned start;
    longint unsigned limit = cycle + 2_000_000;
    logic [3:0] program_id = copy ? SPLICE_PROG_COPY_PREP : SPLICE_PROG_OUT_PREP;
    do @(negedge clk); while (!splice_calc(program_id) && cycle < limit);
    calc = cycle;
    do @(negedge clk); while (u_dut.u_recovery.state_q != SPLICE_RCV_PREPARE && cycle < limit);
    prepare = cycle;
    do begin
      @(negedge clk);
    end while (!(splice_calc(program_id) && splice_held()) &&
               u_dut.u_recovery.state_q != SPLICE_RCV_IDLE && cycle < limit);
    if (!splice_calc(program_id)) begin
      error("the recovery ended with no internal job of the kind after a line tail");
      return;
    end
    target = cycle + (prepare - calc) + window;
    start = target - (reset ? SPLICE_RESET_LAG : SPLICE_ABORT_LAG);
    if (cycle > start) error($sformatf("the abort cannot be written by cycle %0d", start));
    while (cycle < start) @(negedge clk);
    start = cycle;
    splice_abort_cycle = 0;
    splice_watch = 1'b1;
    axil_write(ring_reg(0, RING_CONTROL), reset ? 32'h5 : 32'h3);
    while (splice_abort_cycle == 0 && cycle < start + 100) @(negedge clk);
    splice_watch = 1'b0;
    if (splice_abort_cycle == 0) begin
      error("the abort never reached the recovery controller");
      return;
    end
    note($sformatf("abort %0d cycles after the write began, controller state %0d, sequencer %0d",
                   splice_abort_cycle - start, splice_abort_state, splice_abort_sequencer));

    // The window, with a tail held for the prefix beat
    if (splice_abort_cycle != target) begin
      error($sformatf("the abort reached the controller in cycle %0d, the run aims at %0d",
                      splice_abort_cycle, target));
    end
    case (window)
      0: if (splice_abort_state != SPLICE_RCV_PREPARE) error("the abort missed PREPARE");
      1: if (splice_abort_state != SPLICE_RCV_ISSUE) error("the abort missed the hand-over");
      default: begin
        if (splice_abort_state != SPLICE_RCV_WAIT || splice_abort_sequencer != SPLICE_SEQ_CHECK)
        begin
          error("the abort missed the sequencer's check of the internal job");
        end
      end
    endcase
    if (!splice_abort_held) error("no stream held a line tail when the abort arrived");
  endtask

  // Once the aborted recovery has reported, no stream beat waits for a later job
  task automatic splice_expect_empty();
    /*verilator no_inline_task*/
    longint unsigned limit = cycle + 100_000;
    do @(negedge clk); while (u_dut.u_recovery.state_q != SPLICE_RCV_IDLE && cycle < limit);
    if (u_dut.u_recovery.state_q != SPLICE_RCV_IDLE) error("the aborted recovery never ended");
    if (!splice_skids_empty()) error("a stream beat stays in a write skid after the recovery");
  endtask

  // FILTER of 300 records, about half selected, outputs 0 and 2 on write streams 0 and 1
  function automatic longint unsigned splice_filter(int unsigned ring);
    /*verilator no_inline_task*/
    side_t side = side_default(domain_keys(300, 1000, 0));
    op_job_t job;
    side.records = 1'b1;
    side.rowid_base = 64'h0400_0000;
    job = op_job_default(side);
    job.opcode = OP_FILTER;
    job.bitmap = 1'b1;
    job.output_nulls = 1'b1;
    job.predicate[0] = predicate_new(COLUMN_KEY0, PREDICATE_RANGE, 0, 499);
    return post_op(ring, job, '{0, 0, 0}, CODE_SUCCESS);
  endfunction

  // ==========================================================================
  // SPLICE AFTER AN ABORT: RING RESET AND ABORT
  // ==========================================================================
  // A ring RESET or ABORT of a recovering PROBE that reaches the recovery controller as it
  // prepares or hands over an internal job, or while the sequencer checks that job (window
  // 0, 1 or 2 cycles after PREPARE). The job appends to a line tail left by the job before, so
  // it would send that line's bytes first: the null stream of the second saved BUILD's copy,
  // or the output of a sub-partition PROBE. A FILTER on ring 1 then writes both streams and
  // must match the model exactly.
  task automatic test_splice_abort(bit reset, bit copy);
    /*verilator no_inline_task*/
    longint unsigned hash_seed = 64'h5B1C_0001;
    longint unsigned descriptor;
    int unsigned window = 0;
    side_t probe;
    void'($value$plusargs("window=%d", window));
    engine_enable();
    setup_ring(0, 16);
    setup_ring(1, 8);
    marked_table(0, hash_seed, 400, probe);

    descriptor = recovery_probe(0, probe, hash_seed, JOIN_INNER, reset ? -1 : CODE_ABORTED);
    if (!reset) jobs[descriptor].forced_code = CODE_ABORTED;
    doorbell(0);
    splice_abort_at(window, reset, copy);
    splice_expect_empty();
    if (reset) begin
      drain_checked();
      revoke(8'h01, 1'b1);
      wait_ring_reset_end(0);
      rh_model_ring_reset(0);
      if (status_done(descriptor)) error("the PROBE taken back by the ring reset wrote its status");
      axil_expect(REG_STATUS, 32'h0, STATUS_TABLE_BITS);
    end else begin
      complete_jobs(1, 200_000);
      axil_expect(REG_STATUS, 32'h88, STATUS_TABLE_BITS);
    end

    void'(splice_filter(1));
    doorbell(1);
    closure_complete(1, 200_000);
    check_jobs_done();
  endtask

  // ==========================================================================
  // SPLICE AFTER AN ABORT: DISPATCH
  // ==========================================================================
  task automatic run_splice_reset_test(string name, output bit found);
    /*verilator no_inline_task*/
    random_state = seed * 2_654_435_761 + 17;
    found = 1'b1;
    rh_model_set_opcodes(RH_OPCODES_ALL);
    rh_model_set_recovery(1);
    case (name)
      "splice_reset":      fork test_splice_abort(1'b1, 1'b0); join
      "splice_abort":      fork test_splice_abort(1'b0, 1'b0); join
      "splice_copy_reset": fork test_splice_abort(1'b1, 1'b1); join
      "splice_copy_abort": fork test_splice_abort(1'b0, 1'b1); join
      default: found = 1'b0;
    endcase
  endtask
