// Protocol and invariant checks bound into rh_hash_table.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_hash_table_checker
  import rh_pkg::*;
#(
    parameter int unsigned RETIRE_DEPTH = 128,
    localparam int unsigned INDEX_W = $clog2(RETIRE_DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ht_seq_cmd_ready,
    input logic                   seq_ht_abort,
    input logic                   ht_hash_ready,
    input logic                   ht_wr_valid,
    input logic                   wr_ht_ready,
    input wr_bytes_t              ht_wr_bytes,
    input logic                   ht_seq_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Counts are checked against the testbench model, not here.
    input unit_done_t             ht_seq_done,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   job_active,
    input logic                   probe_mode,
    input logic       [INDEX_W:0] retire_used
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUT STREAM
  // ==========================================================================
  property p_output_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    ht_wr_valid && !wr_ht_ready && !seq_ht_abort |=> ht_wr_valid && $stable(
        ht_wr_bytes
    );
  endproperty
  a_output_held :
  assert property (p_output_held)
  else $error("table output beat changed or dropped before it was taken");

  property p_output_whole_rows;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    ht_wr_valid |-> (ht_wr_bytes.count <= 7'd64) && (ht_wr_bytes.count[2:0] == 3'd0);
  endproperty
  a_output_whole_rows :
  assert property (p_output_whole_rows)
  else $error("table output beat is not a whole number of row identifiers");

  property p_output_in_probe;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_wr_valid && ht_wr_bytes.last |-> probe_mode;
  endproperty
  a_output_in_probe :
  assert property (p_output_in_probe)
  else $error("table output stream closed outside a probe");

  // ==========================================================================
  // COMMAND AND DONE
  // ==========================================================================
  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_seq_done_valid |=> !ht_seq_done_valid;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("table done longer than one cycle");

  property p_done_code;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_seq_done_valid |-> (ht_seq_done.code != CC_PENDING);
  endproperty
  a_done_code :
  assert property (p_done_code)
  else $error("table done without a completion code");

  property p_abort_idle;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    seq_ht_abort |=> ht_seq_cmd_ready && !ht_wr_valid && !ht_seq_done_valid;
  endproperty
  a_abort_idle :
  assert property (p_abort_idle)
  else $error("table not idle and empty in the cycle after an abort");

  property p_input_in_job;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_hash_ready |-> job_active;
  endproperty
  a_input_in_job :
  assert property (p_input_in_job)
  else $error("table takes rows outside a build or probe");

  property p_command_alone;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_seq_cmd_ready |-> !job_active;
  endproperty
  a_command_alone :
  assert property (p_command_alone)
  else $error("table takes a command while a job runs");

  property p_reset_quiet;
    @(posedge clk) disable iff (!reset_seen) !rst_n |-> !ht_seq_cmd_ready && !ht_hash_ready && !ht_wr_valid;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else $error("table port active in reset");

  // ==========================================================================
  // RETIREMENT
  // ==========================================================================
  property p_retire_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) retire_used <= (INDEX_W + 1)'(RETIRE_DEPTH);
  endproperty
  a_retire_bound :
  assert property (p_retire_bound)
  else $error("more probes in flight than retirement entries");

endmodule

bind rh_hash_table rh_hash_table_checker #(.RETIRE_DEPTH(RETIRE_DEPTH)) u_checker (.*);

/* verilator coverage_on */
