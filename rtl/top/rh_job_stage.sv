// Register stage for a job handed from the sequencer to one execution unit.
module rh_job_stage (
    input logic clk,
    input logic rst_n,

    // Sequencer side
    input  logic seq_stage_job_valid,
    output logic stage_seq_job_ready,
    input  logic seq_stage_abort,

    // Unit side
    output logic stage_unit_job_valid,
    input  logic unit_stage_job_ready,
    output logic stage_unit_abort
);

  // The job payload is not copied. The sequencer holds it from the check of
  // the job until its report, and the stage empties before either an abort or
  // a report can let the sequencer take another job.
  logic full_q;
  logic abort_q;

  assign stage_seq_job_ready  = !full_q;
  assign stage_unit_job_valid = full_q;
  assign stage_unit_abort     = abort_q;

  // A job not yet taken by the unit is dropped by its abort, so the unit sees
  // the abort alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (seq_stage_abort) begin
      full_q <= 1'b0;
    end else if (!full_q) begin
      full_q <= seq_stage_job_valid;
    end else if (unit_stage_job_ready) begin
      full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_stage_abort;
    end
  end

endmodule
