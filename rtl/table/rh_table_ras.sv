// Collects table error events onto the single RAS event port.
module rh_table_ras
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter int unsigned SOURCES = 18
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  table_event_t [SOURCES-1:0] source_ras_event,
    output ras_event_t                 ht_ras_event
);

  // A source keeps one event until it is sent. A second event from the same
  // source meanwhile is dropped, which only matters for correctable errors
  // because an uncorrectable one also fails the job.
  table_event_t [SOURCES-1:0] pending_q;
  logic         [SOURCES-1:0] grant;
  table_event_t               chosen;

  always_comb begin
    grant  = '0;
    chosen = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (pending_q[source].valid) begin
        grant = '0;
        grant[source] = 1'b1;
        chosen = pending_q[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (grant[source]) begin
          pending_q[source] <= source_ras_event[source];
        end else if (!pending_q[source].valid) begin
          pending_q[source] <= source_ras_event[source];
        end
      end
    end
  end

  // The log does not tell scrubber findings from a job's
  logic unused_background;
  assign unused_background = chosen.background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_ras_event <= '0;
    end else begin
      ht_ras_event.valid   <= chosen.valid;
      ht_ras_event.kind    <= chosen.kind;
      ht_ras_event.unit    <= UNIT_TABLE;
      ht_ras_event.memory  <= chosen.memory;
      ht_ras_event.address <= chosen.address;
    end
  end

endmodule
