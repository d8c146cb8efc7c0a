// Directed tests of the front-end bench, included in module tb.

// ============================================================================
// HELPERS
// ============================================================================
task automatic start_auto(int ring, int jobs);
  to_post[ring]   = jobs;
  auto_post[ring] = 1'b1;
endtask

task automatic wait_running(int ring, int timeout = 20000);
  automatic longint limit = cycle + timeout;
  while (!(seq_busy && int'(seq_job.ring) == ring && !seq_aborting) && cycle < limit) begin
    @(posedge clk);
  end
  if (cycle >= limit) fail($sformatf("ring %0d never ran a job", ring));
endtask

task automatic wait_read_issued(addr_t address, int timeout = 20000);
  automatic longint limit = cycle + timeout;
  do begin
    @(posedge clk);
  end while (!(fe_rd_cmd_valid && rd_fe_cmd_ready && fe_rd_cmd.address == address)
             && cycle < limit);
  if (cycle >= limit) fail($sformatf("no read of %h", address));
endtask

// Software takes a ring back: nothing it posted is expected any more, and
// nothing old is written once the ring's reset_busy has cleared.
task automatic forget_ring(int ring);
  foreach (expected[ring][index]) begin
    slot_busy.delete(plan_address[expected[ring][index]]);
    plan_forgotten[expected[ring][index]] = 1'b1;
  end
  expected[ring].delete();
  post_index[ring] = 0;
endtask

task automatic forget_status(int ring);
  foreach (position[ring][index]) begin
    status_due.delete(position[ring][index]);
  end
endtask

task automatic repost_at(int ring, int index, output int id);
  int saved = post_index[ring];
  slot_busy.delete(position[ring][index]);
  post_index[ring] = index;
  id = post_job(ring);
  void'(expected[ring].pop_back());
  expected[ring][index] = id;
  post_index[ring] = saved;
endtask

task automatic check_stopped(int ring, addr_t address);
  if (!ring_status[ring].stopped) fail($sformatf("ring %0d not stopped", ring));
  if (ring_status[ring].error_address != address) begin
    fail($sformatf("ring %0d error address %h, expected %h", ring,
                   ring_status[ring].error_address, address));
  end
endtask

// ============================================================================
// RING AND CHAIN MODES
// ============================================================================
task automatic test_ring_basic();
  int counts[NUM_RINGS] = '{1, 2, 3, 4, 8, 1, 2, 3};
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    setup_ring(ring, 1'b0, counts[ring]);
    start_auto(ring, 12);
    enable_ring(ring);
  end
  for (int ring = 0; ring < NUM_RINGS; ring++) wait_until_done(ring, 100000);
  wait_cycles(10);
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    if (completions[ring] != 12) fail($sformatf("ring %0d ran %0d jobs", ring, completions[ring]));
    if (ring_status[ring].jobs_done != 12) fail("jobs_done count wrong");
    // One interrupt event per completion, on the ring that completed
    if (irq_events[ring] != 12 || irq_errors[ring] != 0) begin
      fail($sformatf("ring %0d had %0d interrupt events, %0d of them errors", ring,
                     irq_events[ring], irq_errors[ring]));
    end
  end
endtask

task automatic test_chain();
  int links[4] = '{3, 1, 2, 5};
  for (int ring = 0; ring < 4; ring++) begin
    setup_ring(ring, 1'b1, links[ring]);
    start_auto(ring, 10);
    enable_ring(ring);
  end
  for (int ring = 0; ring < 4; ring++) begin
    wait_until_done(ring, 100000);
    if (completions[ring] != 10) fail($sformatf("ring %0d ran %0d jobs", ring, completions[ring]));
  end
endtask

// ============================================================================
// WEIGHTED ROUND-ROBIN
// ============================================================================
task automatic test_wrr();
  int weight[NUM_RINGS] = '{1, 3, 0, 5, 2, 20, 1, 4};
  int effective[NUM_RINGS];
  int round_length = 0;
  seq_time_min      = 120;
  seq_time_max      = 120;
  seq_ready_percent = 100;
  rd_latency_min    = 6;
  rd_latency_max    = 12;
  wr_latency_min    = 6;
  wr_latency_max    = 12;
  wr_ready_percent  = 100;
  seq_hold          = 1'b1;
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    effective[ring] = (weight[ring] == 0) ? 1 : (weight[ring] > 16 ? 16 : weight[ring]);
    round_length += effective[ring];
    setup_ring(ring, 1'b0, 8, weight[ring]);
    start_auto(ring, 3 * effective[ring] + 2);
    enable_ring(ring);
  end
  wait_cycles(400);
  seq_hold = 1'b0;
  for (int ring = 0; ring < NUM_RINGS; ring++) wait_until_done(ring, 200000);
  for (int round = 0; round < 2; round++) begin
    int count[NUM_RINGS] = '{default: 0};
    for (int index = 0; index < round_length; index++) begin
      count[dispatch_ring_log[round*round_length+index]]++;
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (count[ring] != effective[ring]) begin
        fail($sformatf("round %0d ring %0d ran %0d jobs, weight %0d", round, ring, count[ring],
                       effective[ring]));
      end
    end
  end
endtask

// ============================================================================
// OWNERSHIP
// ============================================================================
task automatic test_wrap_stall();
  int id;
  setup_ring(0, 1'b0, 3);
  start_auto(0, 3);
  enable_ring(0);
  wait_until_done(0);
  wait_cycles(500);
  if (!ring_status[0].fetch_stalled) fail("ring not stalled on a descriptor software owns");
  if (completions[0] != 3) fail("extra job ran after the wrap");
  id = post_job(0);
  ring_doorbell(0);
  wait_jobs(0, 4, 5000);
  wait_cycles(200);
  if (!completed_id.exists(id)) fail("reposted job did not run");
  if (!ring_status[0].fetch_stalled) fail("ring should stall again on the next position");
endtask

task automatic race_one(int ring);
  int id;
  addr_t first = position[ring][0];
  enable_ring(ring);
  wait_cycles(300);
  if (!ring_status[ring].fetch_stalled) fail("empty ring did not stall");
  // The doorbell makes the engine read again. The copy it samples is still
  // not owned when software posts and rings a second time.
  ring_doorbell(ring);
  wait_read_issued(first);
  #1;
  if (mem_read(first) != '0) fail("race setup: descriptor posted too early");
  id = post_job(ring);
  ring_doorbell(ring);
  wait_jobs(ring, 1, 3000);
  if (!completed_id.exists(id)) fail($sformatf("ring %0d lost a doorbell racing a read", ring));
endtask

task automatic test_doorbell_race();
  rd_latency_min   = 40;
  rd_latency_max   = 60;
  rd_ready_percent = 100;
  setup_ring(0, 1'b0, 4);
  setup_ring(1, 1'b1, 2);
  race_one(0);
  race_one(1);
endtask

// A short batch on one ring while another ring keeps the engine busy: the
// not-owned read after the batch must not hold back the prefetched job.
task automatic test_batch_busy();
  int build_id;
  int probe_id;
  seq_time_min = 300;
  seq_time_max = 500;
  setup_ring(1, 1'b0, 4);
  start_auto(1, 6);
  enable_ring(1);
  setup_ring(0, 1'b0, 4);
  enable_ring(0);
  wait_running(1);
  build_id = post_job(0, OP_BUILD, 1'b1, 1'b0);
  probe_id = post_job(0, OP_PROBE, 1'b0, 1'b1);
  ring_doorbell(0);
  wait_jobs(0, 2, 20000);
  if (!completed_id.exists(build_id) || !completed_id.exists(probe_id)) fail("batch not finished");
  wait_cycles(300);
  if (!ring_status[0].fetch_stalled) fail("ring 0 should stall after its batch");
  wait_until_done(1, 50000);
endtask

// ============================================================================
// BUS ERRORS
// ============================================================================
task automatic test_bus_errors();
  int ids[4];
  for (int ring = 0; ring < 6; ring++) begin
    setup_ring(ring, 1'b0, 4);
  end
  rd_error_line[position[2][2][AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
  wr_error_line[position[3][1][AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
  for (int ring = 0; ring < 6; ring++) begin
    if (ring != 4) start_auto(ring, 10);
  end
  for (int index = 0; index < 4; index++) begin
    ids[index] = post_job(4);
  end
  begin
    addr_t params = param_base + addr_t'(512 * ids[2]) + 3 * 64;
    rd_error_line[params[AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
    plan_code[ids[2]]  = CC_BUS_ERROR;
    plan_error[ids[2]] = params;
  end
  for (int ring = 0; ring < 6; ring++) enable_ring(ring);
  wait_until_done(0, 100000);
  wait_until_done(1, 100000);
  wait_until_done(5, 100000);
  wait_jobs(4, 4);
  wait_cycles(2000);
  if (completions[2] != 2) fail($sformatf("ring 2 ran %0d jobs before its read error", completions[2]));
  check_stopped(2, position[2][2]);
  if (irq_errors[2] == 0) fail("no error event for ring 2");
  if (completions[3] != 1) fail($sformatf("ring 3 ran %0d good jobs", completions[3]));
  check_stopped(3, position[3][1]);
  if (irq_errors[3] == 0) fail("no error event for ring 3");
  if (ring_status[4].stopped || ring_status[0].stopped) fail("a healthy ring stopped");
endtask

// ============================================================================
// RESETS
// ============================================================================
task automatic test_ring_reset();
  int    new_ids[4];
  bit    seen_busy = 1'b0;
  seq_time_min  = 200;
  seq_time_max  = 400;
  seq_drain_min = 100;
  seq_drain_max = 200;
  setup_ring(0, 1'b0, 4);
  setup_ring(1, 1'b0, 3);
  start_auto(0, 8);
  start_auto(1, 10);
  enable_ring(0);
  enable_ring(1);
  wait_jobs(0, 2, 20000);
  wait_running(0);
  auto_post[0] = 1'b0;
  pulse_ring_reset(0);
  reset_watch[0] = 1'b1;

  // Software takes the ring back and reposts at once.
  forget_ring(0);
  for (int index = 0; index < 4; index++) begin
    slot_busy.delete(position[0][index]);
    new_ids[index] = post_job(0);
  end

  // The ring's registers take writes from the first cycle reset_busy is clear.
  while (1) begin
    @(negedge clk);
    if (ring_status[0].reset_busy) seen_busy = 1'b1;
    else break;
  end
  if (!seen_busy) fail("ring reset without reset_busy");
  forget_status(0);

  // A status write of a job that finished before the reset can still land,
  // so software checks its reposted descriptors once the ring is quiet.
  for (int index = 0; index < 4; index++) begin
    descriptor_t desc = mem_read(position[0][index]);
    if (!desc.status.own) repost_at(0, index, new_ids[index]);
  end
  post_index[0] = 0;
  ring_cfg[0].enable = 1'b1;
  doorbell_manual[0] = 1'b1;
  @(posedge clk);
  #1 doorbell_manual[0] = 1'b0;
  wait_jobs(0, completions[0] + 4, 40000);
  for (int index = 0; index < 4; index++) begin
    if (!completed_id.exists(new_ids[index])) fail("reposted job did not run");
  end
  wait_until_done(1, 100000);
endtask

task automatic test_soft_reset();
  bit seen_pulse = 1'b0;
  seq_time_min  = 100;
  seq_time_max  = 300;
  seq_drain_min = 50;
  seq_drain_max = 150;
  for (int ring = 0; ring < 4; ring++) begin
    setup_ring(ring, ring[0], 3);
    start_auto(ring, 20);
    enable_ring(ring);
  end
  wait_jobs(0, 3, 40000);
  for (int ring = 0; ring < 4; ring++) auto_post[ring] = 1'b0;
  pulse_soft_reset();

  // Software takes every descriptor back while the engine drains.
  for (int ring = 0; ring < 4; ring++) begin
    foreach (position[ring][index]) mem[position[ring][index][AXI_ADDR_W-1:LINE_OFFSET_W]] = '0;
  end
  @(negedge clk);
  if (!global_status.soft_reset_busy) fail("soft_reset_busy not set");
  while (global_status.soft_reset_busy) begin
    @(negedge clk);
    if (fe_soft_reset) begin
      seen_pulse = 1'b1;
      if (rd_beats.size() != 0 || wr_acks.size() != 0 || seq_busy) begin
        fail("soft reset pulse with transactions outstanding");
      end
    end
  end
  if (!seen_pulse) fail("no soft reset pulse");
  for (int ring = 0; ring < 4; ring++) begin
    if (ring_status[ring].next_address != position[ring][0]) fail("ring did not restart at base");
    forget_ring(ring);
    forget_status(ring);
    for (int index = 0; index < 3; index++) slot_busy.delete(position[ring][index]);
  end

  // Enabled rings start again from base, so software reposts from the first slot.
  for (int ring = 0; ring < 4; ring++) begin
    int previous = completions[ring];
    start_auto(ring, 5);
    wait_until_done(ring, 60000);
    if (completions[ring] != previous + 5) fail("ring did not run after the soft reset");
  end
endtask

// The read engine's soft reset hold: no stream 0 read is taken from the pulse on, and the
// newest read loses some or all of the lines still to come. Each round waits for a command
// offered at the port or for a parameter block read with lines to come. The front end must
// reach its pulse once the other lines are in, dispatch nothing read before it, and run every
// ring from BASE after it.
task automatic test_soft_reset_hold();
  int offered = 0;
  int param_cut = 0;
  rd_hold_mode   = 1'b1;
  rd_latency_min = 20;
  rd_latency_max = 60;
  seq_time_min   = 20;
  seq_time_max   = 120;
  for (int ring = 0; ring < 4; ring++) begin
    setup_ring(ring, ring[0], 3);
    enable_ring(ring);
  end
  for (int round = 0; round < 6; round++) begin
    automatic bit     seen_pulse = 1'b0;
    automatic longint limit;
    for (int ring = 0; ring < 4; ring++) start_auto(ring, 20);
    wait_jobs(0, completions[0] + 2, 40000);
    limit = cycle + 20000;
    do @(negedge clk);
    while (!((round[0] ? rd_last_lines == PARAM_LINES : fe_rd_cmd_valid)
             && rd_beats.size() != 0 && rd_beats[$].address >= rd_last_address
             && rd_beats[$].address < rd_last_address + addr_t'(64 * rd_last_lines))
           && cycle < limit);
    if (cycle >= limit) fail($sformatf("round %0d: no read in flight to cut", round));
    if (fe_rd_cmd_valid) offered++;
    if (rd_last_lines == PARAM_LINES) param_cut++;
    // The pulse is raised in this cycle, so a command offered in it is not taken
    for (int ring = 0; ring < 4; ring++) auto_post[ring] = 1'b0;
    soft_reset_pulse = 1'b1;
    @(posedge clk);
    #1 soft_reset_pulse = 1'b0;
    for (int ring = 0; ring < 4; ring++) begin
      foreach (position[ring][index]) mem[position[ring][index][AXI_ADDR_W-1:LINE_OFFSET_W]] = '0;
    end
    @(negedge clk);
    while (global_status.soft_reset_busy) begin
      @(negedge clk);
      if (fe_soft_reset) begin
        seen_pulse = 1'b1;
        if (rd_beats.size() != 0 || wr_acks.size() != 0 || seq_busy) begin
          fail("soft reset pulse with transactions outstanding");
        end
      end
    end
    if (!seen_pulse) fail($sformatf("round %0d: no soft reset pulse", round));
    for (int ring = 0; ring < 4; ring++) begin
      if (ring_status[ring].next_address != position[ring][0]) begin
        fail($sformatf("round %0d: ring %0d did not restart at base", round, ring));
      end
      forget_ring(ring);
      forget_status(ring);
      for (int index = 0; index < 3; index++) slot_busy.delete(position[ring][index]);
    end
    for (int ring = 0; ring < 4; ring++) begin
      int previous = completions[ring];
      start_auto(ring, 4);
      wait_until_done(ring, 60000);
      if (completions[ring] != previous + 4) begin
        fail($sformatf("round %0d: ring %0d did not run after the soft reset", round, ring));
      end
    end
  end
  $display("MEASURE soft_reset_hold: %0d lines given up, %0d commands offered at the hold, %0d parameter block reads cut",
           rd_given_up, offered, param_cut);
  if (rd_given_up == 0 || offered == 0 || param_cut == 0) begin
    fail("the hold gave up no line, met no offered command or cut no parameter block read");
  end
endtask

// ============================================================================
// QUIESCE, ABORT, DESCRIPTOR ERRORS
// ============================================================================
task automatic test_quiesce();
  int dispatched;
  longint limit;
  seq_time_min = 100;
  seq_time_max = 200;
  for (int ring = 0; ring < 3; ring++) begin
    setup_ring(ring, 1'b0, 4);
    start_auto(ring, 10);
    enable_ring(ring);
  end
  wait_jobs(0, 2, 40000);
  @(negedge clk);
  global_cfg.quiesce = 1'b1;
  @(posedge clk);
  dispatched = dispatch_ring_log.size();
  limit = cycle + 5000;
  while (!global_status.quiesced && cycle < limit) @(posedge clk);
  if (!global_status.quiesced) fail("never quiesced");
  if (seq_busy || wr_acks.size() != 0) fail("quiesced with a job or write outstanding");
  wait_cycles(1000);
  if (dispatch_ring_log.size() > dispatched + 1) fail("a job started while quiesced");
  if (!global_status.quiesced) fail("quiesced dropped");
  @(negedge clk);
  global_cfg.quiesce = 1'b0;
  for (int ring = 0; ring < 3; ring++) wait_until_done(ring, 100000);
  wait_cycles(100);
  if (!global_status.idle) fail("not idle at the end");
endtask

task automatic test_abort();
  int ids[3];
  seq_time_min = 300;
  seq_time_max = 300;
  setup_ring(0, 1'b0, 4);
  setup_ring(1, 1'b0, 4);
  for (int index = 0; index < 3; index++) ids[index] = post_job(0);
  enable_ring(0);
  enable_ring(1);
  ring_doorbell(0);
  while (!(seq_busy && seq_id == ids[1])) @(posedge clk);
  pulse_abort(0);
  pulse_abort(1);
  wait_jobs(0, 3, 20000);
  if (irq_errors[0] == 0) fail("no error event for the aborted job");
endtask

task automatic test_desc_errors();
  int good;
  int bad;
  int after;
  setup_ring(0, 1'b1, 4);
  setup_ring(1, 1'b0, 3);
  good = post_job(0);
  bad  = post_job(0, OP_FILTER, 1'b0, 1'b0, 1'b1);
  plan_error[bad] = position[0][1];
  void'(post_job(1));
  void'(post_job(1, OP_FILTER, 1'b0, 1'b0, 1'b1));
  after = post_job(1);
  enable_ring(0);
  enable_ring(1);
  wait_jobs(0, 2, 20000);
  wait_jobs(1, 3, 20000);
  wait_cycles(300);
  check_stopped(0, position[0][1]);
  if (ring_status[1].stopped) fail("ring-mode descriptor error stopped the ring");
  if (!completed_id.exists(after)) fail("ring-mode ring did not go on");
  if (!completed_id.exists(good) || !completed_id.exists(bad)) fail("chain jobs missing");
endtask

// ============================================================================
// HASH TABLE OWNERSHIP
// ============================================================================
task automatic test_table();
  int build1;
  int build2;
  bit released = 1'b0;
  setup_ring(0, 1'b0, 4);
  setup_ring(1, 1'b0, 4);
  setup_ring(2, 1'b0, 4);
  for (int ring = 0; ring < 3; ring++) enable_ring(ring);

  void'(post_job(0, OP_BUILD, 1'b1, 1'b0));
  void'(post_job(0, OP_PROBE, 1'b0, 1'b0));
  ring_doorbell(0);
  wait_jobs(0, 2, 10000);
  if (!ring_status[0].holds_table) fail("ring 0 does not hold the table");

  // Another ring's BUILD with NEW waits, and other rings go on.
  build1 = post_job(1, OP_BUILD, 1'b1, 1'b0);
  ring_doorbell(1);
  start_auto(2, 6);
  wait_until_done(2, 40000);
  if (dispatched_id.exists(build1)) fail("BUILD with NEW ran while ring 0 held the table");

  void'(post_job(0, OP_PROBE, 1'b0, 1'b1));
  ring_doorbell(0);
  wait_jobs(1, 1, 20000);
  if (!ring_status[1].holds_table) fail("ring 1 did not take the table");

  // A holder stopped by a status write error gives the table up.
  wr_error_line[position[1][1][AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
  void'(post_job(1, OP_PROBE, 1'b0, 1'b0));
  ring_doorbell(1);
  build2 = post_job(2, OP_BUILD, 1'b1, 1'b0);
  ring_doorbell(2);
  fork
    begin
      while (!released) begin
        @(posedge clk);
        if (fe_seq_table_release_valid) released = 1'b1;
      end
    end
    wait_cycles(20000);
  join_any
  disable fork;
  if (!released) fail("stopped holder did not release the table");
  wait_jobs(2, 7, 20000);
  if (!completed_id.exists(build2)) fail("BUILD after the released table did not run");
  check_stopped(1, position[1][1]);
  if (!ring_status[2].holds_table) fail("ring 2 does not hold the table");
endtask

// ============================================================================
// RANDOM TRAFFIC WITH ABORTS AND RING RESETS
// ============================================================================
task automatic random_reset(int ring);
  auto_post[ring] = 1'b0;
  pulse_ring_reset(ring);
  reset_watch[ring] = 1'b1;
  forget_ring(ring);
  foreach (position[ring][index]) begin
    slot_busy.delete(position[ring][index]);
    mem[position[ring][index][AXI_ADDR_W-1:LINE_OFFSET_W]] = '0;
  end
  do @(negedge clk); while (ring_status[ring].reset_busy);
  forget_status(ring);
  ring_cfg[ring].enable = 1'b1;
  auto_post[ring] = 1'b1;
endtask

task automatic test_random();
  rd_latency_min    = pick(2, 20);
  rd_latency_max    = rd_latency_min + pick(0, 80);
  wr_latency_min    = pick(2, 20);
  wr_latency_max    = wr_latency_min + pick(0, 80);
  rd_ready_percent  = pick(30, 100);
  wr_ready_percent  = pick(30, 100);
  seq_ready_percent = pick(30, 100);
  seq_time_min      = pick(1, 30);
  seq_time_max      = seq_time_min + pick(0, 150);
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    setup_ring(ring, pick(0, 1), pick(1, 5), pick(0, 20));
    start_auto(ring, 15);
    enable_ring(ring);
  end
  for (int event_index = 0; event_index < 12; event_index++) begin
    int ring = pick(0, NUM_RINGS - 1);
    wait_cycles(pick(100, 1500));
    case (pick(0, 2))
      0: pulse_abort(ring);
      1: random_reset(ring);
      default: begin
        @(negedge clk);
        global_cfg.quiesce = 1'b1;
        wait_cycles(pick(50, 500));
        @(negedge clk);
        global_cfg.quiesce = 1'b0;
      end
    endcase
  end
  for (int ring = 0; ring < NUM_RINGS; ring++) wait_until_done(ring, 200000);
  wait_cycles(200);
  if (!global_status.idle) fail("not idle at the end");
  if (rd_corrected_per_mille != 0) begin
    $display("%0d of %0d jobs dispatched with corrected lines", plan_corrected.size(),
             dispatched_id.size());
    if (plan_corrected.size() == 0) fail("no job had a corrected line");
  end
endtask

// ============================================================================
// PARITY
// ============================================================================
// A flip is made by forcing a queue head to its value with chosen bits
// inverted until that entry pops, so the FIFO parity and the copies of the
// tag see the same damaged word.
`define FE_FLIP_HEAD(FIFO, MASK) \
  begin \
    logic [63:0] flip_value; \
    flip_value = 64'(FIFO.head) ^ 64'(MASK); \
    force FIFO.head = flip_value[$bits(FIFO.head)-1:0]; \
    #0; \
    while (!(FIFO.pop_valid && FIFO.pop_ready)) @(negedge clk); \
    @(negedge clk); \
    release FIFO.head; \
  end

// A status queue entry with one flipped bit: its own job's status is written
// as ECC_ERROR and raises its ring's error flag, and every other job succeeds.
task automatic status_flip(int mask);
  job_tag_t tag;
  addr_t    address;
  int       id;
  int       ring;
  int       errors_before;
  do @(negedge clk); while (!u_dut.u_status.u_status_queue.pop_valid);
  tag     = u_dut.u_status.u_status_queue.pop_data[JOB_TAG_W-1:0];
  address = u_dut.tag_data_q[tag].address;
  if (!status_due.exists(address)) begin
    fail($sformatf("status queue head %0d names no due status", tag));
    return;
  end
  id            = status_due[address];
  ring          = plan_ring[id];
  errors_before = irq_errors[ring];
  plan_code[id] = CC_ECC_ERROR;
  plan_error[id] = '0;
  plan_corrected.delete(id);
  `FE_FLIP_HEAD(u_dut.u_status.u_status_queue, mask)
  while (status_due.exists(address) || status_unacked.exists(address)) @(posedge clk);
  wait_cycles(20);
  if (irq_errors[ring] != errors_before + 1) begin
    fail($sformatf("job %0d on ring %0d: %0d error events after its failed status", id, ring,
                   irq_errors[ring] - errors_before));
  end
endtask

// A stream 0 read queue entry with one flipped bit: a parameter block read
// fails its job with ECC_ERROR and the address of the block's last line, and
// a descriptor read stops its ring as a poisoned descriptor line would.
task automatic read_flip(rh_frontend_pkg::read_kind_e kind, int mask, output int ring);
  addr_t address;
  int    id;
  do @(negedge clk);
  while (!(u_dut.u_fetch.u_read_queue.pop_valid && u_dut.u_fetch.queue_head.kind == kind));
  ring = int'(u_dut.u_fetch.queue_head.ring);
  if (kind == rh_frontend_pkg::READ_PARAM) begin
    address        = u_dut.pb_job_q.address;
    id             = read_id[address];
    plan_code[id]  = CC_ECC_ERROR;
    plan_error[id] = param_base + addr_t'(512 * id + 64 * (PARAM_LINES - 1));
  end
  `FE_FLIP_HEAD(u_dut.u_fetch.u_read_queue, mask)
endtask

task automatic test_parity();
  int ring;
  for (int r = 0; r < 4; r++) begin
    setup_ring(r, r[0], 4);
    start_auto(r, 8);
  end
  for (int r = 0; r < 4; r++) enable_ring(r);

  // The second copy of the tag, then the entry's own field
  status_flip(1 << 0);
  status_flip(1 << (JOB_TAG_W + 1));

  // The ring field of a parameter read, then the kind of the second copy
  read_flip(rh_frontend_pkg::READ_PARAM, 1 << 0, ring);
  read_flip(rh_frontend_pkg::READ_PARAM, 1 << (2 * RING_W + 2), ring);
  for (int r = 0; r < 4; r++) wait_until_done(r, 200000);
  if (ras_events == 0) fail("no parity event");

  // A descriptor read last, because its ring stops
  setup_ring(5, 1'b0, 4);
  start_auto(5, 4);
  enable_ring(5);
  read_flip(rh_frontend_pkg::READ_DESC, 1 << 1, ring);
  if (ring != 5) fail($sformatf("descriptor flip landed on ring %0d", ring));
  wait_cycles(2000);
  if (!ring_status[5].stopped) fail("ring 5 did not stop after its damaged descriptor entry");
  if (irq_errors[5] == 0) fail("no error event for ring 5");
  for (int r = 0; r < 4; r++) begin
    if (ring_status[r].stopped) fail($sformatf("ring %0d stopped", r));
  end
endtask

// A flip armed while the front end is idle lands on the first descriptor read
// of the ring that is enabled next, and that ring stops as on a poisoned line.
task automatic test_inject();
  int ring;
  setup_ring(5, 1'b0, 4);
  start_auto(5, 4);
  @(negedge clk);
  ras_fe_inject.single_bit = 1'b1;
  enable_ring(5);
  do @(negedge clk); while (!(u_dut.u_fetch.u_read_queue.pop_valid
                              && u_dut.u_fetch.queue_head.kind == rh_frontend_pkg::READ_DESC));
  ring = int'(u_dut.u_fetch.queue_head.ring);
  if (ring != 5) fail($sformatf("descriptor read on ring %0d took the flip", ring));
  wait_cycles(2000);
  if (inject_taken != 1) fail($sformatf("the flip was taken %0d times", inject_taken));
  if (ras_fe_inject != '0) fail("the flip is still armed");
  if (ras_events != 1) fail($sformatf("%0d parity events for one flip", ras_events));
  if (ras_address != 24'd0) fail($sformatf("parity event names FIFO %0d", ras_address));
  if (!ring_status[5].stopped) fail("ring 5 did not stop after its damaged descriptor entry");
  if (irq_errors[5] == 0) fail("no error event for ring 5");
endtask

// Double flips armed at spread times while one ring runs keep both parity
// bits of the entry that takes each, so nothing is found and every job
// completes with its status on its own descriptor.
task automatic test_inject_double();
  setup_ring(5, 1'b0, 4);
  start_auto(5, 12);
  enable_ring(5);
  for (int flip = 0; flip < 3; flip++) begin
    automatic longint limit;
    wait_cycles(20 + 40 * flip);
    @(negedge clk);
    ras_fe_inject.double_bit = 1'b1;
    limit = cycle + 5000;
    while (ras_fe_inject != '0 && cycle < limit) @(posedge clk);
    $display("[%0d] double flip %0d armed, %0d taken, %0d jobs done", cycle, flip, inject_taken,
             completions[5]);
  end
  wait_until_done(5, 100000);
  wait_cycles(10);
  if (inject_taken != 3) fail($sformatf("three flips were taken %0d times", inject_taken));
  if (ras_events != 0) fail($sformatf("%0d parity events for double flips", ras_events));
  if (completions[5] != 12) fail($sformatf("ring 5 ran %0d jobs", completions[5]));
  if (ring_status[5].stopped) fail("ring 5 stopped after a double flip");
  if (irq_errors[5] != 0) fail($sformatf("%0d error events on ring 5", irq_errors[5]));
endtask

// ============================================================================
// PARITY OF PREFETCH SLOTS, PARAMETER BUFFER AND STATUS WORDS
// ============================================================================
// These flips are deposited: a force released at once leaves the stored
// value flipped until the design writes it again.
task automatic expect_ras_event(int events_before, int fifo, string what);
  if (ras_events != events_before + 1) begin
    fail($sformatf("%s: %0d parity events for one flip", what, ras_events - events_before));
  end else if (ras_last.kind != RAS_PARITY || ras_last.unit != UNIT_FRONTEND
               || ras_last.memory != MEM_FRONTEND || ras_last.address != 24'(fifo)) begin
    fail($sformatf("%s: event KIND %0d UNIT %0d MEMORY %0d FIFO %0d, expected 3, 0, 9, %0d", what,
                   ras_last.kind, ras_last.unit, ras_last.memory, ras_last.address, fifo));
  end
endtask

// A damaged prefetch slot stops its ring as a poisoned descriptor line does:
// neither the damaged job nor the one behind it runs, and after a ring reset
// the ring runs again. The flip is of the corrected mark, which on its own
// would change the job's FLAGS.
task automatic test_slot_parity();
  int      victim;
  int      behind;
  int      events_before;
  int      errors_before;
  int      again;
  rh_frontend_pkg::fe_job_t flipped;
  seq_hold = 1'b1;
  for (int ring = 0; ring < 4; ring++) setup_ring(ring, ring == 1, 4);
  victim = post_job(2);
  behind = post_job(2);
  for (int ring = 0; ring < 4; ring++) begin
    if (ring != 2) start_auto(ring, 6);
    enable_ring(ring);
  end
  ring_doorbell(2);
  while (!(u_dut.g_ring[2].u_ring.count_q == 2 && u_dut.pb_state_q != rh_frontend_pkg::PB_EMPTY
           && u_dut.pb_ring_q != 2)) begin
    @(negedge clk);
  end
  wait_cycles(4);
  @(negedge clk);
  events_before = ras_events;
  errors_before = irq_errors[2];
  flipped = u_dut.g_ring[2].u_ring.slot_q[0];
  if (int'(flipped.address) != int'(plan_address[victim])) fail("ring 2 head is not the first job");
  flipped.corrected = !flipped.corrected;
  force u_dut.g_ring[2].u_ring.slot_q[0] = flipped;
  release u_dut.g_ring[2].u_ring.slot_q[0];
  seq_hold = 1'b0;
  for (int ring = 0; ring < 4; ring++) begin
    if (ring != 2) wait_until_done(ring, 100000);
  end
  wait_cycles(300);
  if (dispatched_id.exists(victim) || dispatched_id.exists(behind)) begin
    fail("a job of the damaged prefetch slots ran");
  end
  check_stopped(2, plan_address[victim]);
  if (irq_errors[2] != errors_before + 1) fail("no single error event for ring 2");
  expect_ras_event(events_before, 2, "prefetch slot");
  for (int ring = 0; ring < 4; ring++) begin
    if (ring != 2 && (ring_status[ring].stopped || completions[ring] != 6)) begin
      fail($sformatf("ring %0d stopped or ran %0d jobs", ring, completions[ring]));
    end
  end

  // The stopped ring is reset and runs its next job
  pulse_ring_reset(2);
  reset_watch[2] = 1'b1;
  forget_ring(2);
  do @(negedge clk); while (ring_status[2].reset_busy);
  forget_status(2);
  again = post_job(2);
  ring_cfg[2].enable = 1'b1;
  ring_doorbell(2);
  wait_jobs(2, 1, 20000);
  if (!completed_id.exists(again)) fail("ring 2 did not run after its reset");
endtask

// A damaged parameter block line fails its own job with ECC_ERROR, DETAIL 0
// and the address of that line, and the ring's next job runs with its block.
task automatic test_param_parity();
  int          victim;
  int          after;
  int          events_before;
  descriptor_t written;
  logic [PARAM_LINES-1:0][AXI_DATA_W-1:0] flipped;
  setup_ring(0, 1'b0, 4);
  setup_ring(1, 1'b1, 3);
  start_auto(1, 6);
  enable_ring(1);
  void'(post_job(0));
  victim = post_job(0);
  after  = post_job(0);
  enable_ring(0);
  ring_doorbell(0);
  while (!(u_dut.pb_state_q == rh_frontend_pkg::PB_LOADING && u_dut.pb_ring_q == 0
           && u_dut.u_fetch.pb_line_q >= 3
           && read_id[u_dut.pb_job_q.address] == victim)) begin
    @(negedge clk);
  end
  events_before = ras_events;
  plan_front_fail[victim] = CC_ECC_ERROR;
  plan_error[victim] = param_base + addr_t'(512 * victim + 64);
  flipped = u_dut.pb_data_q;
  flipped[1][100] = !flipped[1][100];
  force u_dut.u_fetch.pb_data_q = flipped;
  release u_dut.u_fetch.pb_data_q;
  wait_jobs(0, 3, 20000);
  wait_until_done(1, 50000);
  written = status_written[victim];
  if (written.status.code != CC_ECC_ERROR || written.status.detail != 8'(UNIT_FRONTEND)) begin
    fail($sformatf("damaged block: code %h detail %h", written.status.code,
                   written.status.detail));
  end
  if (!completed_id.exists(after)) fail("the job after the damaged block did not run");
  expect_ras_event(events_before, 3, "parameter block buffer");
  if (ring_status[0].stopped || ring_status[1].stopped) fail("a ring stopped");
endtask

`define FE_FLIP_IOC(TAG) \
  begin \
    if (u_dut.u_tag_table.tag_data_q[TAG].ioc) force u_dut.u_tag_table.tag_data_q[TAG].ioc = 1'b0; \
    else force u_dut.u_tag_table.tag_data_q[TAG].ioc = 1'b1; \
    release u_dut.u_tag_table.tag_data_q[TAG].ioc; \
  end

// A damaged status word of a running job is written as a failure of that job:
// ECC_ERROR, FLAGS 0, DETAIL 0, no rows and ERROR_ADDRESS 0, with the ring's
// ERROR flag. The next job on the ring succeeds.
task automatic test_status_word_parity();
  int          victim;
  int          ring;
  int          events_before;
  int          errors_before;
  job_tag_t    tag;
  descriptor_t written;
  seq_time_min = 60;
  seq_time_max = 80;
  for (int r = 0; r < 3; r++) begin
    setup_ring(r, r == 2, 3);
    start_auto(r, 6);
    enable_ring(r);
  end
  wait_jobs(1, 2, 20000);
  do @(negedge clk); while (!(seq_busy && int'(seq_job.ring) == 1 && !seq_aborting));
  wait_cycles(4);
  @(negedge clk);
  victim        = seq_id;
  ring          = int'(seq_job.ring);
  tag           = seq_job.job;
  events_before = ras_events;
  errors_before = irq_errors[ring];
  plan_front_fail[victim] = CC_ECC_ERROR;
  plan_error[victim] = '0;
  plan_corrected.delete(victim);
  case (tag)
    2'd0: `FE_FLIP_IOC(0)
    2'd1: `FE_FLIP_IOC(1)
    2'd2: `FE_FLIP_IOC(2)
    default: `FE_FLIP_IOC(3)
  endcase
  for (int r = 0; r < 3; r++) wait_until_done(r, 100000);
  wait_cycles(100);
  if (!completed_id.exists(victim)) fail("the damaged job's status was not written");
  written = status_written[victim];
  if (written.status.code != CC_ECC_ERROR || written.status.flags != 8'h00
      || written.status.detail != 8'(UNIT_FRONTEND) || written.rows_in != '0
      || written.rows_out != '0 || written.error_address != '0) begin
    fail($sformatf("damaged status word written as code %h flags %h detail %h rows %0d/%0d at %h",
                   written.status.code, written.status.flags, written.status.detail,
                   written.rows_in, written.rows_out, written.error_address));
  end
  if (irq_errors[ring] != errors_before + 1) begin
    fail($sformatf("ring %0d: %0d error events after the damaged status word", ring,
                   irq_errors[ring] - errors_before));
  end
  expect_ras_event(events_before, 4, "status word");
  for (int r = 0; r < 3; r++) begin
    if (ring_status[r].stopped || completions[r] != 6) begin
      fail($sformatf("ring %0d stopped or ran %0d jobs", r, completions[r]));
    end
  end
endtask

// A status write taken before a ring reset still lands with a good response,
// and JOBS_DONE counts it.
task automatic test_reset_count();
  int good_before;
  wr_latency_min = 200;
  wr_latency_max = 300;
  setup_ring(0, 1'b0, 4);
  start_auto(0, 8);
  enable_ring(0);
  do @(negedge clk); while (status_out[0] == 0);
  auto_post[0] = 1'b0;
  good_before = status_good[0];
  pulse_ring_reset(0);
  reset_watch[0] = 1'b1;
  forget_ring(0);
  while (status_out[0] != 0 || ring_status[0].reset_busy) @(negedge clk);
  wait_cycles(20);
  if (status_good[0] == good_before) fail("no status write landed after the ring reset");
  if (ring_status[0].jobs_done != 32'(status_good[0])) begin
    fail($sformatf("jobs_done %0d after %0d good status responses", ring_status[0].jobs_done,
                   status_good[0]));
  end
endtask

// An MSI line that the interrupt controller holds for a ring keeps the ring's
// RESET_BUSY set after a ring reset until the line is gone. Lines of other
// rings hold neither a ring reset at the same time nor a ring that is not reset.
task automatic test_reset_irq_busy();
  int     again;
  longint limit;
  for (int ring = 0; ring < NUM_RINGS; ring++) begin
    if (ring inside {2, 5}) begin
      setup_ring(ring, 1'b0, 4);
      start_auto(ring, 4);
      enable_ring(ring);
    end
  end
  wait_until_done(2);
  wait_until_done(5);
  wait_cycles(100);

  @(negedge clk);
  irq_fe_ring_busy[2] = 1'b1;
  irq_fe_ring_busy[6] = 1'b1;
  ring_reset_pulse[2] = 1'b1;
  ring_reset_pulse[5] = 1'b1;
  ring_cfg[2].enable  = 1'b0;
  ring_cfg[5].enable  = 1'b0;
  @(posedge clk);
  #1 ring_reset_pulse = '0;
  reset_watch[2] = 1'b1;
  reset_watch[5] = 1'b1;
  forget_ring(2);
  forget_ring(5);

  for (int step = 0; step < 60; step++) begin
    @(negedge clk);
    if (!ring_status[2].reset_busy) begin
      fail($sformatf("ring 2 RESET_BUSY clear %0d cycles after its reset with its MSI line held",
                     step));
      break;
    end
  end
  if (ring_status[5].reset_busy) fail("ring 5 RESET_BUSY held by the MSI line of ring 2 or 6");
  if (ring_status[6].reset_busy) fail("ring 6 RESET_BUSY set by its MSI line with no reset");

  irq_fe_ring_busy[2] = 1'b0;
  limit = cycle + 3;
  do @(negedge clk); while (ring_status[2].reset_busy && cycle < limit);
  if (ring_status[2].reset_busy) fail("ring 2 RESET_BUSY still set after its MSI line left");
  irq_fe_ring_busy[6] = 1'b0;

  // The ring runs again
  forget_status(2);
  again = post_job(2);
  ring_cfg[2].enable = 1'b1;
  ring_doorbell(2);
  wait_jobs(2, completions[2] + 1, 20000);
  if (!completed_id.exists(again)) fail("ring 2 did not run after its reset");
endtask

// ============================================================================
// STATUS RESPONSES DURING A SOFT RESET
// ============================================================================
// A status response taken before the soft reset was answered arrives during
// it and raises its event, unless the write engine marked it late or the
// ring's own reset came before the soft reset. A descriptor read error that
// returns during the soft reset raises nothing.
typedef struct {
  bit ioc;
  bit error;
  bit late;
  bit own_reset;
} soft_case_t;

bit          soft_event_watch = 1'b0;
irq_event_t  soft_events [$];

always @(posedge clk) begin
  if (rst_n && soft_event_watch && fe_irq_event_valid) soft_events.push_back(fe_irq_event);
end

task automatic soft_status_round(int ring, soft_case_t soft_case);
  int     id;
  bit     ack_seen = 1'b0;
  bit     want_event;
  longint limit;
  string  what;
  what = $sformatf("ring %0d", ring);
  if (soft_case.ioc) what = {what, " IOC"};
  if (soft_case.error) what = {what, " failed status response"};
  else what = {what, " good status response"};
  if (soft_case.late) what = {what, " marked late"};
  if (soft_case.own_reset) what = {what, " after the ring's own reset"};
  what = {what, " during the soft reset"};
  setup_ring(ring, 1'b0, 2);
  if (next_id % 2 != int'(soft_case.ioc)) next_id++;
  id = post_job(ring);
  if (soft_case.error) wr_error_line[desc_line(id)] = 1'b1;
  enable_ring(ring);
  ring_doorbell(ring);
  limit = cycle + 5000;
  do @(negedge clk); while (status_out[ring] == 0 && cycle < limit);
  if (status_out[ring] == 0) begin
    fail($sformatf("%s: no status line was taken", what));
    return;
  end

  soft_events.delete();
  soft_event_watch = 1'b1;
  if (soft_case.own_reset) begin
    pulse_ring_reset(ring);
    wait_cycles(3);
  end
  wr_soft_late = soft_case.late;
  pulse_soft_reset();
  while (global_status.soft_reset_busy) begin
    @(negedge clk);
    if (wr_fe_ack_valid && wr_fe_ack.kind == WR_KIND_STATUS && int'(wr_fe_ack.ring) == ring) begin
      ack_seen = 1'b1;
    end
  end
  wr_soft_late = 1'b0;
  wait_cycles(4);
  soft_event_watch = 1'b0;
  if (!ack_seen) fail($sformatf("%s: the response did not come during the soft reset", what));

  want_event = !soft_case.late && !soft_case.own_reset;
  if (soft_events.size() != int'(want_event)) begin
    fail($sformatf("%s: %0d interrupt events, expected %0d", what, soft_events.size(),
                   want_event));
  end else if (want_event && (int'(soft_events[0].ring) != ring
                              || soft_events[0].ioc != soft_case.ioc
                              || soft_events[0].error != soft_case.error)) begin
    fail($sformatf("%s: event of ring %0d with IOC %0d and error %0d", what,
                   soft_events[0].ring, soft_events[0].ioc, soft_events[0].error));
  end

  ring_cfg[ring].enable = 1'b0;
  wr_error_line.delete();
  forget_ring(ring);
  forget_status(ring);
  wait_cycles(20);
endtask

task automatic test_soft_status_events();
  soft_case_t cases[$] = '{
      '{1'b1, 1'b0, 1'b0, 1'b0},
      '{1'b0, 1'b1, 1'b0, 1'b0},
      '{1'b0, 1'b0, 1'b0, 1'b0},
      '{1'b1, 1'b0, 1'b1, 1'b0},
      '{1'b1, 1'b1, 1'b1, 1'b0},
      '{1'b1, 1'b0, 1'b0, 1'b1},
      '{1'b1, 1'b1, 1'b0, 1'b1}
  };
  int     id;
  bit     returned = 1'b0;
  longint limit;
  wr_latency_min = 150;
  wr_latency_max = 150;
  foreach (cases[index]) soft_status_round(index, cases[index]);

  // A descriptor read that fails and returns during the soft reset
  rd_latency_min = 150;
  rd_latency_max = 150;
  setup_ring(7, 1'b0, 2);
  id = post_job(7);
  rd_error_line[desc_line(id)] = 1'b1;
  soft_events.delete();
  soft_event_watch = 1'b1;
  enable_ring(7);
  ring_doorbell(7);
  wait_read_issued(position[7][0]);
  limit = cycle + 100;
  while (rd_beats.size() == 0 && cycle < limit) @(posedge clk);
  pulse_soft_reset();
  while (global_status.soft_reset_busy) begin
    @(negedge clk);
    if (rd_fe_data_valid && rd_fe_data.stream == STREAM_W'(STREAM_FRONTEND) && rd_fe_data.error) begin
      returned = 1'b1;
    end
  end
  wait_cycles(4);
  soft_event_watch = 1'b0;
  if (!returned) fail("the failed descriptor read did not return during the soft reset");
  if (soft_events.size() != 0) begin
    fail($sformatf("%0d events after a descriptor read error during the soft reset",
                   soft_events.size()));
  end
  ring_cfg[7].enable = 1'b0;
  while (rd_beats.size() != 0) @(posedge clk);
  rd_error_line.delete();
  forget_ring(7);
endtask

// ============================================================================
// CORRECTED DESCRIPTOR AND PARAMETER BLOCK LINES
// ============================================================================
function automatic line_index_t param_line(int id, int line);
  addr_t address = param_base + addr_t'(512 * id + 64 * line);
  return address[AXI_ADDR_W-1:LINE_OFFSET_W];
endfunction

function automatic line_index_t desc_line(int id);
  return plan_address[id][AXI_ADDR_W-1:LINE_OFFSET_W];
endfunction

// The dispatched job and its written status both carry the flag.
task automatic expect_job_corrected(int id, bit expected, string what);
  descriptor_t written = mem_read(plan_address[id]);
  if (!dispatched_id.exists(id) || !completed_id.exists(id)) begin
    fail($sformatf("%s: job %0d did not run", what, id));
  end else if (plan_corrected.exists(id) != expected) begin
    fail($sformatf("%s: job %0d dispatched with CORRECTED %0b, expected %0b", what, id,
                   plan_corrected.exists(id), expected));
  end else if (written.status.flags[FLAG_CORRECTED] != expected) begin
    fail($sformatf("%s: job %0d status FLAGS %h", what, id, written.status.flags));
  end
endtask

task automatic wait_ring0_prefetched(int timeout = 5000);
  automatic longint limit = cycle + timeout;
  while (u_dut.g_ring[0].u_ring.count_q != 2 && cycle < limit) @(posedge clk);
  if (cycle >= limit) fail("ring 0 did not prefetch two jobs");
endtask

task automatic test_corrected();
  int ids[4];
  int chain_ids[2];
  int stall_id;
  int dropped[2];
  int reposted[2];

  // Ring mode, with every job prefetched before the sequencer takes one
  seq_hold = 1'b1;
  setup_ring(0, 1'b0, 4);
  for (int index = 0; index < 4; index++) ids[index] = post_job(0);
  rd_corrected_line[desc_line(ids[0])]     = 1'b1;
  rd_corrected_line[param_line(ids[1], 5)] = 1'b1;
  rd_corrected_line[desc_line(ids[3])]     = 1'b1;
  rd_corrected_line[param_line(ids[3], 0)] = 1'b1;
  enable_ring(0);
  ring_doorbell(0);
  wait_ring0_prefetched();
  seq_hold = 1'b0;
  wait_jobs(0, 4, 20000);
  expect_job_corrected(ids[0], 1'b1, "corrected descriptor line");
  expect_job_corrected(ids[1], 1'b1, "corrected parameter block line");
  expect_job_corrected(ids[2], 1'b0, "job after a corrected parameter block line");
  expect_job_corrected(ids[3], 1'b1, "corrected descriptor and parameter block lines");

  // Chain mode, the last line of the block
  setup_ring(1, 1'b1, 2);
  chain_ids[0] = post_job(1);
  chain_ids[1] = post_job(1);
  rd_corrected_line[param_line(chain_ids[0], PARAM_LINES - 1)] = 1'b1;
  enable_ring(1);
  ring_doorbell(1);
  wait_jobs(1, 2, 20000);
  expect_job_corrected(chain_ids[0], 1'b1, "chain job with a corrected last block line");
  expect_job_corrected(chain_ids[1], 1'b0, "chain job after it");

  // A descriptor that software does not own takes its mark with it
  setup_ring(2, 1'b0, 2);
  rd_corrected_line[position[2][0][AXI_ADDR_W-1:LINE_OFFSET_W]] = 1'b1;
  enable_ring(2);
  wait_cycles(300);
  if (!ring_status[2].fetch_stalled) fail("ring 2 did not stall on a descriptor it does not own");
  if (rd_corrected_line.size() != 0) fail("the corrected line was not read");
  stall_id = post_job(2);
  ring_doorbell(2);
  wait_jobs(2, 1, 20000);
  expect_job_corrected(stall_id, 1'b0, "job read again after a corrected line it did not own");

  // A ring reset drops prefetched marks, in the parameter buffer and in the ring
  seq_hold = 1'b1;
  setup_ring(3, 1'b0, 4);
  dropped[0] = post_job(3);
  dropped[1] = post_job(3);
  rd_corrected_line[desc_line(dropped[0])]     = 1'b1;
  rd_corrected_line[param_line(dropped[0], 2)] = 1'b1;
  rd_corrected_line[desc_line(dropped[1])]     = 1'b1;
  enable_ring(3);
  ring_doorbell(3);
  while (!(u_dut.pb_state_q == rh_frontend_pkg::PB_FULL && u_dut.pb_ring_q == 3
           && u_dut.g_ring[3].u_ring.count_q == 1)) begin
    @(posedge clk);
  end
  pulse_ring_reset(3);
  reset_watch[3] = 1'b1;
  forget_ring(3);
  do @(negedge clk); while (ring_status[3].reset_busy);
  forget_status(3);
  for (int index = 0; index < 2; index++) reposted[index] = post_job(3);
  ring_cfg[3].enable = 1'b1;
  ring_doorbell(3);
  seq_hold = 1'b0;
  wait_jobs(3, 2, 20000);
  if (dispatched_id.exists(dropped[0]) || dispatched_id.exists(dropped[1])) begin
    fail("a job dropped by the ring reset ran");
  end
  expect_job_corrected(reposted[0], 1'b0, "job posted after a ring reset dropped a marked job");
  expect_job_corrected(reposted[1], 1'b0, "second job posted after the ring reset");
endtask

// ============================================================================
// DISPATCH
// ============================================================================
task automatic run_test(string name);
  case (name)
    "ring_basic":    test_ring_basic();
    "chain":         test_chain();
    "wrr":           test_wrr();
    "wrap_stall":    test_wrap_stall();
    "doorbell_race": test_doorbell_race();
    "batch_busy":    test_batch_busy();
    "bus_errors":    test_bus_errors();
    "ring_reset":    test_ring_reset();
    "soft_reset":    test_soft_reset();
    "soft_reset_hold": test_soft_reset_hold();
    "quiesce":       test_quiesce();
    "abort":         test_abort();
    "desc_errors":   test_desc_errors();
    "table":         test_table();
    "random":        test_random();
    "parity":        test_parity();
    "inject":        test_inject();
    "inject_double": test_inject_double();
    "slot_parity":   test_slot_parity();
    "param_parity":  test_param_parity();
    "status_word_parity": test_status_word_parity();
    "reset_count":   test_reset_count();
    "reset_irq_busy": test_reset_irq_busy();
    "corrected":     test_corrected();
    "soft_status_events": test_soft_status_events();
    default:         fail($sformatf("unknown test %s", name));
  endcase
endtask
