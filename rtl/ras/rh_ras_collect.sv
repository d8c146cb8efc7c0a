// Merges the error events of one unit's sources into a counted report.
module rh_ras_collect
  import rh_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  ras_event_t [SOURCES-1:0] events,
    output ras_report_t              report
);

  if (SOURCES >= (1 << RAS_TALLY_W)) begin : g_too_many
    $error("rh_ras_collect: SOURCES must be below 2**RAS_TALLY_W");
  end

  // ==========================================================================
  // STAGE 1: CAPTURE
  // ==========================================================================
  logic       [SOURCES-1:0] valid_s1;
  ras_event_t [SOURCES-1:0] events_s1;

  for (genvar source = 0; source < SOURCES; source++) begin : g_capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1[source] <= 1'b0;
      end else begin
        valid_s1[source] <= events[source].valid && (events[source].kind != RAS_NONE);
      end
    end

    always_ff @(posedge clk) begin
      if (events[source].valid) begin
        events_s1[source] <= events[source];
      end
    end
  end

  // ==========================================================================
  // STAGE 2: COUNT AND PICK
  // ==========================================================================
  // Every event is counted. Only the lowest-numbered one of a cycle is
  // offered to the log, which keeps the first error.
  logic [RAS_TALLY_W-1:0] corrected_s1;
  logic [RAS_TALLY_W-1:0] uncorrected_s1;
  ras_event_t             first_s1;

  always_comb begin
    corrected_s1   = '0;
    uncorrected_s1 = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (valid_s1[source] && (events_s1[source].kind == RAS_CORRECTABLE)) begin
        corrected_s1 += RAS_TALLY_W'(1);
      end
      if (valid_s1[source] && (events_s1[source].kind != RAS_CORRECTABLE)) begin
        uncorrected_s1 += RAS_TALLY_W'(1);
      end
    end
  end

  always_comb begin
    first_s1 = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (valid_s1[source]) begin
        first_s1 = events_s1[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report <= '0;
    end else begin
      report.first       <= first_s1;
      report.corrected   <= corrected_s1;
      report.uncorrected <= uncorrected_s1;
    end
  end

endmodule
