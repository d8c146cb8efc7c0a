// Pipeline invariants of one hash table bank.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_table_bank_checker
  import rh_table_pkg::*;
#(
    parameter  int unsigned WAYS            = 8,
    parameter  int unsigned OVERFLOW_CHUNKS = 512,
    parameter  int unsigned RESULT_DEPTH    = 8,
    localparam int unsigned ALLOC_W         = $clog2(OVERFLOW_CHUNKS) + 1,
    localparam int unsigned CREDIT_W        = $clog2(RESULT_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ht_bank_probe,
    input logic                     ht_bank_clear_valid,
    input logic                     ht_bank_build,
    input logic                     ht_bank_scrub_hold,
    input logic                     issue,
    input logic                     issue_read,
    input logic                     scrub_issue,
    input logic                     write_s4,
    input logic                     scrub_write_s4,
    input logic                     scrub_s1,
    input logic                     scrub_s2,
    input logic                     scrub_s3,
    input logic                     scrub_s4,
    input logic                     walk_bank_read,
    input logic                     valid_s3,
    input logic    [    2*WAYS-1:0] way_match,
    input logic    [   ALLOC_W-1:0] allocated_q,
    input logic    [  CREDIT_W-1:0] outstanding_q,
    input logic                     result_valid_s4,
    input logic                     result_push_ready,
    input logic                     ht_bank_flush,
    input logic                     bank_retire_next_valid,
    input subarray_t                bank_retire_next_subarray,
    input logic                     bank_retire_valid,
    input result_t                  bank_retire_result
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // RAM PORTS
  // ==========================================================================
  property p_bucket_port;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    issue_read || scrub_issue |-> !write_s4 && !scrub_write_s4 && !ht_bank_clear_valid;
  endproperty
  a_bucket_port :
  assert property (p_bucket_port)
  else $error("bucket read and write in the same cycle");

  // Both bucket halves share the encoders, so a clear row takes no data write
  property p_build_write_alone;
    @(posedge clk) disable iff (!rst_n || !reset_seen) write_s4 |-> !ht_bank_clear_valid;
  endproperty
  a_build_write_alone :
  assert property (p_build_write_alone)
  else $error("bucket write during the clear");

  property p_probe_read_only;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_bank_probe |-> !write_s4;
  endproperty
  a_probe_read_only :
  assert property (p_probe_read_only)
  else $error("bank writes during a probe");

  property p_walk_in_probe;
    @(posedge clk) disable iff (!rst_n || !reset_seen) walk_bank_read |-> ht_bank_probe;
  endproperty
  a_walk_in_probe :
  assert property (p_walk_in_probe)
  else $error("chain walk outside a probe");

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  property p_scrub_low_priority;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_issue |-> !issue;
  endproperty
  a_scrub_low_priority :
  assert property (p_scrub_low_priority)
  else $error("scrub read issued together with a queue operation");

  property p_scrub_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_issue |-> !ht_bank_scrub_hold && !ht_bank_clear_valid;
  endproperty
  a_scrub_held :
  assert property (p_scrub_held)
  else $error("scrub read issued while the table is being cleared");

  property p_scrub_write_alone;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_write_s4 |-> !write_s4 && !ht_bank_clear_valid;
  endproperty
  a_scrub_write_alone :
  assert property (p_scrub_write_alone)
  else $error("scrub write-back met a build write or a clear on the bucket port");

  property p_scrub_write_own_slot;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_write_s4 |-> scrub_s4;
  endproperty
  a_scrub_write_own_slot :
  assert property (p_scrub_write_own_slot)
  else $error("scrub write-back without a scrub operation in stage 4");

  property p_clear_without_scrub;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    ht_bank_clear_valid |-> !scrub_s1 && !scrub_s2 && !scrub_s3 && !scrub_s4;
  endproperty
  a_clear_without_scrub :
  assert property (p_clear_without_scrub)
  else $error("bucket clear while a scrub operation is in the bank pipeline");

  property p_build_after_scrub;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_bank_build && scrub_s4 |-> !issue;
  endproperty
  a_build_after_scrub :
  assert property (p_build_after_scrub)
  else $error("build operation issued into the chunk slot of a scrub operation");

  // ==========================================================================
  // TABLE CONTENTS
  // ==========================================================================
  property p_one_match;
    @(posedge clk) disable iff (!rst_n || !reset_seen) valid_s3 && !scrub_s3 |-> $onehot0(
        way_match
    );
  endproperty
  a_one_match :
  assert property (p_one_match)
  else $error("a key is held by two ways of its candidate buckets");

  property p_allocator_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) allocated_q <= ALLOC_W'(OVERFLOW_CHUNKS);
  endproperty
  a_allocator_bound :
  assert property (p_allocator_bound)
  else $error("overflow allocator past the region");

  // ==========================================================================
  // RESULT CREDITS
  // ==========================================================================
  property p_credit_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) outstanding_q <= CREDIT_W'(RESULT_DEPTH);
  endproperty
  a_credit_bound :
  assert property (p_credit_bound)
  else $error("more probe results outstanding than result entries");

  // The next head that the bank tells the retirement buffer is the head it has
  property p_next_head_valid;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !ht_bank_flush |=> bank_retire_valid == $past(
        bank_retire_next_valid
    );
  endproperty
  a_next_head_valid :
  assert property (p_next_head_valid)
  else $error("bank result queue head differs from the one told a cycle before");

  property p_next_head_subarray;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
        !ht_bank_flush && bank_retire_next_valid |=>
        bank_retire_result.seq[SUBARRAY_W-1:0] == $past(
        bank_retire_next_subarray
    );
  endproperty
  a_next_head_subarray :
  assert property (p_next_head_subarray)
  else $error("bank result queue head in another subarray than told a cycle before");

  property p_result_room;
    @(posedge clk) disable iff (!rst_n || !reset_seen) result_valid_s4 |-> result_push_ready;
  endproperty
  a_result_room :
  assert property (p_result_room)
  else $error("probe result pushed into a full result queue");

endmodule

bind rh_table_bank rh_table_bank_checker #(
    .WAYS           (WAYS),
    .OVERFLOW_CHUNKS(OVERFLOW_CHUNKS),
    .RESULT_DEPTH   (RESULT_DEPTH)
) u_checker (
    .*,
    .way_match  (u_decide.way_match),
    .allocated_q(u_decide.allocated_q)
);

/* verilator coverage_on */
