// Error log, counters, interrupt status and injection control of the RAS unit.
module rh_ras
  import rh_pkg::*;
#(
    parameter int unsigned NUM_SOURCES  = 8,
    parameter int unsigned NUM_REPORTS  = 1,
    parameter int unsigned NUM_MEMORIES = 6
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ras_event_t  [ NUM_SOURCES-1:0] events,
    input  ras_report_t [ NUM_REPORTS-1:0] reports,
    input  ras_cfg_t                       cfg,
    input  logic                           clear_log,
    input  logic                           clear_counters,
    input  logic        [             1:0] clear_irq,          // write-one-to-clear pulses
    input  logic        [             1:0] irq_enable,
    input  logic                           inject_arm_single,
    input  logic                           inject_arm_double,
    input  logic        [NUM_MEMORIES-1:0] inject_taken,       // a cycle after the take
    output ras_status_t                    status,
    output logic                           irq_ras,
    output logic                           scrub_tick,
    output ras_inject_t [NUM_MEMORIES-1:0] inject_arm,         // one cycle per arm
    output logic        [             1:0] inject_armed        // selected memory, for INJECT reads
);

  localparam int unsigned TALLY_W = $clog2(NUM_SOURCES + NUM_REPORTS * ((1 << RAS_TALLY_W) - 1) + 1);
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned IRQ_CORRECTED = 0;
  localparam int unsigned IRQ_UNCORRECTED = 1;

  typedef struct packed {
    ras_kind_e   kind;
    unit_e       unit;
    mem_e        memory;
    logic [23:0] address;
  } log_entry_t;

  logic unused_cfg;
  assign unused_cfg = ^cfg.reserved;

  // ==========================================================================
  // STAGE 1: CAPTURE
  // ==========================================================================
  logic        [NUM_SOURCES-1:0] event_valid_s1;
  ras_event_t  [NUM_SOURCES-1:0] events_s1;
  ras_report_t [NUM_REPORTS-1:0] reports_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reports_s1 <= '0;
    end else begin
      reports_s1 <= reports;
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_valid_s1[source] <= 1'b0;
      end else begin
        event_valid_s1[source] <= events[source].valid && (events[source].kind != RAS_NONE);
      end
    end

    always_ff @(posedge clk) begin
      if (events[source].valid) begin
        events_s1[source] <= events[source];
      end
    end
  end

  // ==========================================================================
  // STAGE 2: TALLY AND PICK
  // ==========================================================================
  logic       [NUM_SOURCES-1:0] corrected_s1;
  logic       [NUM_SOURCES-1:0] uncorrected_s1;
  logic       [    TALLY_W-1:0] corrected_tally_s1;
  logic       [    TALLY_W-1:0] uncorrected_tally_s1;
  logic                         pick_valid_s1;
  log_entry_t                   pick_s1;

  always_comb begin
    corrected_tally_s1   = '0;
    uncorrected_tally_s1 = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      corrected_s1[source] = event_valid_s1[source] && (events_s1[source].kind == RAS_CORRECTABLE);
      uncorrected_s1[source] = event_valid_s1[source] &&
          (events_s1[source].kind != RAS_CORRECTABLE);
      corrected_tally_s1 += TALLY_W'(corrected_s1[source]);
      uncorrected_tally_s1 += TALLY_W'(uncorrected_s1[source]);
    end
    for (int report = 0; report < NUM_REPORTS; report++) begin
      corrected_tally_s1 += TALLY_W'(reports_s1[report].corrected);
      uncorrected_tally_s1 += TALLY_W'(reports_s1[report].uncorrected);
    end
  end

  // Lowest-numbered source wins the log, single events ahead of reports
  always_comb begin
    pick_valid_s1 = 1'b0;
    pick_s1 = '0;
    for (int report = NUM_REPORTS - 1; report >= 0; report--) begin
      if (reports_s1[report].first.valid) begin
        pick_valid_s1   = 1'b1;
        pick_s1.kind    = reports_s1[report].first.kind;
        pick_s1.unit    = reports_s1[report].first.unit;
        pick_s1.memory  = reports_s1[report].first.memory;
        pick_s1.address = reports_s1[report].first.address;
      end
    end
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (event_valid_s1[source]) begin
        pick_valid_s1   = 1'b1;
        pick_s1.kind    = events_s1[source].kind;
        pick_s1.unit    = events_s1[source].unit;
        pick_s1.memory  = events_s1[source].memory;
        pick_s1.address = events_s1[source].address;
      end
    end
  end

  logic       [TALLY_W-1:0] corrected_tally_s2;
  logic       [TALLY_W-1:0] uncorrected_tally_s2;
  logic                     pick_valid_s2;
  log_entry_t               pick_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_tally_s2   <= '0;
      uncorrected_tally_s2 <= '0;
      pick_valid_s2        <= 1'b0;
    end else begin
      corrected_tally_s2   <= corrected_tally_s1;
      uncorrected_tally_s2 <= uncorrected_tally_s1;
      pick_valid_s2        <= pick_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_s1) begin
      pick_s2 <= pick_s1;
    end
  end

  // ==========================================================================
  // STAGE 3: LOG
  // ==========================================================================
  // A clear and a new error in one cycle leave the new error logged
  logic       log_valid_q;
  logic       log_overrun_q;
  log_entry_t log_q;
  logic       log_full;

  assign log_full = log_valid_q && !clear_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q   <= 1'b0;
      log_overrun_q <= 1'b0;
      log_q         <= '0;
    end else begin
      if (clear_log) begin
        log_valid_q   <= 1'b0;
        log_overrun_q <= 1'b0;
      end
      if (pick_valid_s2 && log_full) begin
        log_overrun_q <= 1'b1;
      end
      if (pick_valid_s2 && !log_full) begin
        log_valid_q <= 1'b1;
        log_q       <= pick_s2;
      end
    end
  end

  // ==========================================================================
  // STAGE 3: COUNTERS
  // ==========================================================================
  // A clear keeps the errors of its own cycle. The clear selects after the
  // add, so the register write does not sit on the adder's path.
  logic [COUNT_W-1:0] corrected_count_q;
  logic [COUNT_W-1:0] uncorrected_count_q;
  logic [  COUNT_W:0] corrected_sum;
  logic [  COUNT_W:0] uncorrected_sum;

  assign corrected_sum   = {1'b0, corrected_count_q} + (COUNT_W + 1)'(corrected_tally_s2);
  assign uncorrected_sum = {1'b0, uncorrected_count_q} + (COUNT_W + 1)'(uncorrected_tally_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count_q   <= '0;
      uncorrected_count_q <= '0;
    end else if (clear_counters) begin
      corrected_count_q   <= COUNT_W'(corrected_tally_s2);
      uncorrected_count_q <= COUNT_W'(uncorrected_tally_s2);
    end else begin
      corrected_count_q   <= corrected_sum[COUNT_W] ? '1 : corrected_sum[COUNT_W-1:0];
      uncorrected_count_q <= uncorrected_sum[COUNT_W] ? '1 : uncorrected_sum[COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // STAGE 3: INTERRUPT
  // ==========================================================================
  logic [1:0] irq_status_q;
  logic [1:0] irq_set;

  assign irq_set[IRQ_CORRECTED]   = corrected_tally_s2 != '0;
  assign irq_set[IRQ_UNCORRECTED] = uncorrected_tally_s2 != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~clear_irq) | irq_set;
    end
  end

  // The output leaves for another clock domain, so it comes from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_ras <= 1'b0;
    end else begin
      irq_ras <= |(irq_status_q & irq_enable);
    end
  end

  // ==========================================================================
  // SCRUB TICKS
  // ==========================================================================
  // Every memory takes at most one scrub read per tick, one tick every
  // INTERVAL + 1 cycles.
  logic [15:0] scrub_countdown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_countdown_q <= '0;
      scrub_tick        <= 1'b0;
    end else if (!cfg.scrub_enable) begin
      scrub_countdown_q <= '0;
      scrub_tick        <= 1'b0;
    end else if (scrub_countdown_q == '0) begin
      scrub_countdown_q <= cfg.scrub_interval;
      scrub_tick        <= 1'b1;
    end else begin
      scrub_countdown_q <= scrub_countdown_q - 1'b1;
      scrub_tick        <= 1'b0;
    end
  end

  // ==========================================================================
  // INJECTION
  // ==========================================================================
  // The flip itself is held in a stage next to each memory, which takes the
  // arm a cycle after it leaves here and reports a take a cycle after it
  // happens. The armed state kept here answers INJECT reads. A take reported
  // in the two cycles after an arm used the flip armed before it, so it does
  // not disarm the new one.
  ras_inject_t [NUM_MEMORIES-1:0] armed_q;
  ras_inject_t [NUM_MEMORIES-1:0] armed_next;
  logic        [NUM_MEMORIES-1:0] arm_late_q;

  for (genvar memory = 0; memory < NUM_MEMORIES; memory++) begin : g_inject
    logic arm;

    assign arm = (inject_arm_single || inject_arm_double) && (cfg.inject_memory == mem_e'(memory));

    always_comb begin
      armed_next[memory] = armed_q[memory];
      if (arm) begin
        armed_next[memory].single_bit = !inject_arm_double;
        armed_next[memory].double_bit = inject_arm_double;
      end else if (inject_taken[memory] && (inject_arm[memory] == '0) && !arm_late_q[memory]) begin
        armed_next[memory] = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q[memory]    <= '0;
        inject_arm[memory] <= '0;
        arm_late_q[memory] <= 1'b0;
      end else begin
        armed_q[memory]               <= armed_next[memory];
        inject_arm[memory].single_bit <= arm && !inject_arm_double;
        inject_arm[memory].double_bit <= arm && inject_arm_double;
        arm_late_q[memory]            <= inject_arm[memory] != '0;
      end
    end
  end

  // The selected memory's next state is registered, so a read that follows
  // the INJECT write at once sees the arm.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed <= '0;
    end else begin
      inject_armed <= '0;
      for (int memory = 0; memory < NUM_MEMORIES; memory++) begin
        if (cfg.inject_memory == mem_e'(memory)) begin
          inject_armed <= {armed_next[memory].double_bit, armed_next[memory].single_bit};
        end
      end
    end
  end

  // ==========================================================================
  // STATUS
  // ==========================================================================
  always_comb begin
    status                   = '0;
    status.log_valid         = log_valid_q;
    status.log_overrun       = log_overrun_q;
    status.log_kind          = log_q.kind;
    status.log_unit          = log_q.unit;
    status.log_memory        = log_q.memory;
    status.log_address       = log_q.address;
    status.corrected_count   = corrected_count_q;
    status.uncorrected_count = uncorrected_count_q;
    status.irq_status        = irq_status_q;
  end

endmodule
