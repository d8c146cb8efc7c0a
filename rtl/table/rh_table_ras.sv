// Counts the table's error events and offers the first of each cycle to the log.
module rh_table_ras
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter int unsigned SOURCES = 18,
    parameter int unsigned SCRUB_SOURCES = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  table_event_t [      SOURCES-1:0] source_ras_event,
    input  ras_event_t   [SCRUB_SOURCES-1:0] scrub_ras_event,
    output ras_report_t                      ht_ras_report
);

  // Every source has its own input, so a burst of scrub findings from all
  // banks is counted in full.
  ras_event_t [SOURCES+SCRUB_SOURCES-1:0] events;

  // The log does not tell scrubber findings from a job's
  logic [SOURCES-1:0] unused_background;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      events[source].valid     = source_ras_event[source].valid;
      events[source].kind      = source_ras_event[source].kind;
      events[source].unit      = UNIT_TABLE;
      events[source].memory    = source_ras_event[source].memory;
      events[source].address   = 24'(source_ras_event[source].address);
      unused_background[source] = source_ras_event[source].background;
    end
    for (int source = 0; source < SCRUB_SOURCES; source++) begin
      events[SOURCES+source] = scrub_ras_event[source];
    end
  end

  rh_ras_collect #(
      .SOURCES(SOURCES + SCRUB_SOURCES)
  ) u_collect (
      .clk   (clk),
      .rst_n (rst_n),
      .events(events),
      .report(ht_ras_report)
  );

endmodule
