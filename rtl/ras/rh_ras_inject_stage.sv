// Armed error injection held next to the memory that takes it.
module rh_ras_inject_stage
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  ras_inject_t ras_stage_arm,     // one-cycle arm from the RAS unit
    output ras_inject_t stage_mem_inject,
    input  logic        mem_stage_taken,
    output logic        stage_ras_taken    // a cycle after the take
);

  // An arm wins over a take in the same cycle, because the take used the
  // flip armed before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_mem_inject <= '0;
    end else if (ras_stage_arm != '0) begin
      stage_mem_inject <= ras_stage_arm;
    end else if (mem_stage_taken) begin
      stage_mem_inject <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ras_taken <= 1'b0;
    end else begin
      stage_ras_taken <= mem_stage_taken;
    end
  end

endmodule
