// Counts the table's error events, picks the first for the log and the one that fails the job.
module rh_table_ras
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter int unsigned BANKS         = 16,
    parameter int unsigned SOURCES       = 57,
    parameter int unsigned SCRUB_SOURCES = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  table_event_t [      SOURCES-1:0] source_ras_event,
    input  ras_event_t   [SCRUB_SOURCES-1:0] scrub_ras_event,
    output ras_report_t                      ht_ras_report,
    output table_event_t                     errors_ht_fail_event,
    output logic                             errors_ht_corrected
);

  // Each bank's BANK_EVENTS events come first, then the other sources
  localparam int unsigned BANK_SOURCES = BANKS * BANK_EVENTS;
  localparam int unsigned FAIL_SOURCES = BANKS + SOURCES - BANK_SOURCES;
  localparam int unsigned SUM_W = RAS_TALLY_W + 2;
  localparam logic [SUM_W-1:0] TALLY_MAX = SUM_W'((1 << RAS_TALLY_W) - 1);

  if (SOURCES <= BANK_SOURCES) begin : g_bad_sources
    $error("rh_table_ras: SOURCES must hold every bank event and at least one more");
  end

  // ==========================================================================
  // JOB ERRORS
  // ==========================================================================
  logic         [     SOURCES-1:0] job_error;
  logic         [     SOURCES-1:0] job_corrected;
  logic         [FAIL_SOURCES-1:0] fail_valid;
  table_event_t [FAIL_SOURCES-1:0] fail_source;

  // Scrubber findings are logged but belong to no job
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      job_error[source] = source_ras_event[source].valid && !source_ras_event[source].background &&
          (source_ras_event[source].kind != RAS_CORRECTABLE);
      job_corrected[source] = source_ras_event[source].valid &&
          !source_ras_event[source].background &&
          (source_ras_event[source].kind == RAS_CORRECTABLE);
    end
  end

  // The failing event is picked inside each bank first, which keeps the
  // priority chain as short as with one event per bank
  always_comb begin
    fail_valid  = '0;
    fail_source = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int port = BANK_EVENTS - 1; port >= 0; port--) begin
        if (job_error[bank*BANK_EVENTS+port]) begin
          fail_valid[bank]  = 1'b1;
          fail_source[bank] = source_ras_event[bank*BANK_EVENTS+port];
        end
      end
    end
    for (int source = BANK_SOURCES; source < SOURCES; source++) begin
      fail_valid[BANKS+source-BANK_SOURCES]  = job_error[source];
      fail_source[BANKS+source-BANK_SOURCES] = source_ras_event[source];
    end

    errors_ht_fail_event = '0;
    for (int source = FAIL_SOURCES - 1; source >= 0; source--) begin
      if (fail_valid[source]) begin
        errors_ht_fail_event = fail_source[source];
      end
    end
  end

  assign errors_ht_corrected = |job_corrected;

  // ==========================================================================
  // COLLECT
  // ==========================================================================
  ras_event_t  [SOURCES-1:0] events;
  ras_report_t               source_report;
  ras_report_t               scrub_report;

  // The log does not tell scrubber findings from a job's
  logic        [SOURCES-1:0] unused_background;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      events[source].valid      = source_ras_event[source].valid;
      events[source].kind       = source_ras_event[source].kind;
      events[source].unit       = UNIT_TABLE;
      events[source].memory     = source_ras_event[source].memory;
      events[source].address    = 24'(source_ras_event[source].address);
      unused_background[source] = source_ras_event[source].background;
    end
  end

  // Two collectors, because one takes fewer sources than 2**RAS_TALLY_W
  rh_ras_collect #(
      .SOURCES(SOURCES)
  ) u_collect (
      .clk   (clk),
      .rst_n (rst_n),
      .events(events),
      .report(source_report)
  );

  rh_ras_collect #(
      .SOURCES(SCRUB_SOURCES)
  ) u_collect_scrub (
      .clk   (clk),
      .rst_n (rst_n),
      .events(scrub_ras_event),
      .report(scrub_report)
  );

  // ==========================================================================
  // REPORT
  // ==========================================================================
  // A cycle can find more events than a tally field counts, and the excess is
  // carried into the next report. Each retirement subarray serves its reads
  // and scrub reads on one port, so over a few cycles the table finds fewer
  // events than the reports can count, and the carry drains.
  logic       [      SUM_W-1:0] corrected_sum;
  logic       [      SUM_W-1:0] uncorrected_sum;
  logic       [RAS_TALLY_W-1:0] corrected_out;
  logic       [RAS_TALLY_W-1:0] uncorrected_out;
  logic       [RAS_TALLY_W-1:0] corrected_carry_q;
  logic       [RAS_TALLY_W-1:0] uncorrected_carry_q;
  ras_event_t                   first;

  assign corrected_sum = SUM_W'(source_report.corrected) + SUM_W'(scrub_report.corrected) +
      SUM_W'(corrected_carry_q);
  assign uncorrected_sum = SUM_W'(source_report.uncorrected) + SUM_W'(scrub_report.uncorrected) +
      SUM_W'(uncorrected_carry_q);
  assign corrected_out = (corrected_sum > TALLY_MAX) ? RAS_TALLY_W'(TALLY_MAX) :
      corrected_sum[RAS_TALLY_W-1:0];
  assign uncorrected_out = (uncorrected_sum > TALLY_MAX) ? RAS_TALLY_W'(TALLY_MAX) :
      uncorrected_sum[RAS_TALLY_W-1:0];
  assign first = source_report.first.valid ? source_report.first : scrub_report.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_carry_q   <= '0;
      uncorrected_carry_q <= '0;
      ht_ras_report       <= '0;
    end else begin
      corrected_carry_q         <= RAS_TALLY_W'(corrected_sum - SUM_W'(corrected_out));
      uncorrected_carry_q       <= RAS_TALLY_W'(uncorrected_sum - SUM_W'(uncorrected_out));
      ht_ras_report.first       <= first;
      ht_ras_report.corrected   <= corrected_out;
      ht_ras_report.uncorrected <= uncorrected_out;
    end
  end

endmodule
