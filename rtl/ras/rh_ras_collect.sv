// Merges the error events of one unit's sources into a counted report.
module rh_ras_collect
  import rh_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  ras_event_t  [SOURCES-1:0] events,
    output ras_report_t               report
);

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = (SOURCES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_TALLY_W = $clog2(GROUP_SIZE + 1);

  if (SOURCES >= (1 << RAS_TALLY_W)) begin : g_too_many
    $error("rh_ras_collect: SOURCES must be below 2**RAS_TALLY_W");
  end

  // ==========================================================================
  // STAGE 1: CAPTURE
  // ==========================================================================
  logic       [SOURCES-1:0] valid_s1;
  logic       [SOURCES-1:0] corrected_s1;
  logic       [SOURCES-1:0] uncorrected_s1;
  ras_event_t [SOURCES-1:0] events_s1;

  for (genvar source = 0; source < SOURCES; source++) begin : g_capture
    logic found;

    assign found = events[source].valid && (events[source].kind != RAS_NONE);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1[source]       <= 1'b0;
        corrected_s1[source]   <= 1'b0;
        uncorrected_s1[source] <= 1'b0;
      end else begin
        valid_s1[source]       <= found;
        corrected_s1[source]   <= found && (events[source].kind == RAS_CORRECTABLE);
        uncorrected_s1[source] <= found && (events[source].kind != RAS_CORRECTABLE);
      end
    end

    always_ff @(posedge clk) begin
      if (events[source].valid) begin
        events_s1[source] <= events[source];
      end
    end
  end

  // ==========================================================================
  // STAGE 2: GROUP TALLY AND PICK
  // ==========================================================================
  // Sources are tallied in groups of eight, and the lowest-numbered event of
  // each group is kept. Tallies and picks take the same two stages, so every
  // report still counts exactly the events of one input cycle.
  logic       [GROUPS-1:0][GROUP_TALLY_W-1:0] group_corrected_s1;
  logic       [GROUPS-1:0][GROUP_TALLY_W-1:0] group_uncorrected_s1;
  ras_event_t [GROUPS-1:0]                    group_first_s1;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_corrected_s1[group]   = '0;
      group_uncorrected_s1[group] = '0;
      group_first_s1[group]       = '0;
      for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
        if (group * GROUP_SIZE + member < SOURCES) begin
          group_corrected_s1[group] = group_corrected_s1[group]
              + GROUP_TALLY_W'(corrected_s1[group*GROUP_SIZE+member]);
          group_uncorrected_s1[group] = group_uncorrected_s1[group]
              + GROUP_TALLY_W'(uncorrected_s1[group*GROUP_SIZE+member]);
          if (valid_s1[group*GROUP_SIZE+member]) begin
            group_first_s1[group] = events_s1[group*GROUP_SIZE+member];
          end
        end
      end
    end
  end

  logic       [GROUPS-1:0][GROUP_TALLY_W-1:0] group_corrected_s2;
  logic       [GROUPS-1:0][GROUP_TALLY_W-1:0] group_uncorrected_s2;
  logic       [GROUPS-1:0]                    group_valid_s2;
  ras_event_t [GROUPS-1:0]                    group_first_s2;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_corrected_s2[group]   <= '0;
        group_uncorrected_s2[group] <= '0;
        group_valid_s2[group]       <= 1'b0;
      end else begin
        group_corrected_s2[group]   <= group_corrected_s1[group];
        group_uncorrected_s2[group] <= group_uncorrected_s1[group];
        group_valid_s2[group]       <= group_first_s1[group].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (group_first_s1[group].valid) begin
        group_first_s2[group] <= group_first_s1[group];
      end
    end
  end

  // ==========================================================================
  // STAGE 3: REPORT
  // ==========================================================================
  logic       [RAS_TALLY_W-1:0] corrected_s2;
  logic       [RAS_TALLY_W-1:0] uncorrected_s2;
  ras_event_t                   first_s2;

  always_comb begin
    corrected_s2   = '0;
    uncorrected_s2 = '0;
    first_s2       = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      corrected_s2   = corrected_s2 + RAS_TALLY_W'(group_corrected_s2[group]);
      uncorrected_s2 = uncorrected_s2 + RAS_TALLY_W'(group_uncorrected_s2[group]);
      if (group_valid_s2[group]) begin
        first_s2 = group_first_s2[group];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report <= '0;
    end else begin
      report.first       <= first_s2;
      report.corrected   <= corrected_s2;
      report.uncorrected <= uncorrected_s2;
    end
  end

endmodule
