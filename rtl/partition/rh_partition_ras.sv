// Collects the partitioner's memory and queue errors onto its one RAS event port.
module rh_partition_ras
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  part_event_t [SOURCES-1:0] source_event,
    input  mem_e        [SOURCES-1:0] source_memory,
    output ras_event_t                part_ras_event
);

  // A source keeps one event until it is sent. A second event from the same
  // source meanwhile is dropped, which only loses a count, because an
  // uncorrectable one also fails the job.
  part_event_t [SOURCES-1:0] pending_q;
  logic        [SOURCES-1:0] grant;
  part_event_t               chosen;
  mem_e                      chosen_memory;

  always_comb begin
    grant = '0;
    chosen = '0;
    chosen_memory = MEM_PARTITION;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (pending_q[source].valid) begin
        grant = '0;
        grant[source] = 1'b1;
        chosen = pending_q[source];
        chosen_memory = source_memory[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (grant[source] || !pending_q[source].valid) begin
          pending_q[source] <= source_event[source];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_ras_event <= '0;
    end else begin
      part_ras_event.valid   <= chosen.valid;
      part_ras_event.kind    <= chosen.kind;
      part_ras_event.unit    <= UNIT_PARTITION;
      part_ras_event.memory  <= chosen_memory;
      part_ras_event.address <= chosen.address;
    end
  end

endmodule
