// Pipeline invariants of one hash table bank.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_table_bank_checker #(
    parameter  int unsigned WAYS            = 8,
    parameter  int unsigned OVERFLOW_CHUNKS = 512,
    parameter  int unsigned RESULT_DEPTH    = 8,
    localparam int unsigned ALLOC_W         = $clog2(OVERFLOW_CHUNKS) + 1,
    localparam int unsigned CREDIT_W        = $clog2(RESULT_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ht_bank_probe,
    input logic                ht_bank_clear_valid,
    input logic                issue_read,
    input logic                write_s4,
    input logic                chunk_write_s7,
    input logic                chunk_merge_read,
    input logic                walk_bank_read,
    input logic                valid_s3,
    input logic [  2*WAYS-1:0] way_match,
    input logic [ ALLOC_W-1:0] allocated_q,
    input logic [CREDIT_W-1:0] outstanding_q,
    input logic                result_valid_s4,
    input logic                result_push_ready
);

  // ==========================================================================
  // RAM PORTS
  // ==========================================================================
  property p_bucket_port;
    @(posedge clk) disable iff (!rst_n) issue_read |-> !write_s4 && !ht_bank_clear_valid;
  endproperty
  a_bucket_port :
  assert property (p_bucket_port)
  else $error("bucket read and write in the same cycle");

  property p_chunk_port;
    @(posedge clk) disable iff (!rst_n) chunk_write_s7 |-> !chunk_merge_read;
  endproperty
  a_chunk_port :
  assert property (p_chunk_port)
  else $error("chunk read and write in the same cycle");

  property p_probe_read_only;
    @(posedge clk) disable iff (!rst_n) ht_bank_probe |-> !write_s4 && !chunk_write_s7;
  endproperty
  a_probe_read_only :
  assert property (p_probe_read_only)
  else $error("bank writes during a probe");

  property p_walk_in_probe;
    @(posedge clk) disable iff (!rst_n) walk_bank_read |-> ht_bank_probe;
  endproperty
  a_walk_in_probe :
  assert property (p_walk_in_probe)
  else $error("chain walk outside a probe");

  // ==========================================================================
  // TABLE CONTENTS
  // ==========================================================================
  property p_one_match;
    @(posedge clk) disable iff (!rst_n) valid_s3 |-> $onehot0(
        way_match
    );
  endproperty
  a_one_match :
  assert property (p_one_match)
  else $error("a key is held by two ways of its candidate buckets");

  property p_allocator_bound;
    @(posedge clk) disable iff (!rst_n) allocated_q <= ALLOC_W'(OVERFLOW_CHUNKS);
  endproperty
  a_allocator_bound :
  assert property (p_allocator_bound)
  else $error("overflow allocator past the region");

  // ==========================================================================
  // RESULT CREDITS
  // ==========================================================================
  property p_credit_bound;
    @(posedge clk) disable iff (!rst_n) outstanding_q <= CREDIT_W'(RESULT_DEPTH);
  endproperty
  a_credit_bound :
  assert property (p_credit_bound)
  else $error("more probe results outstanding than result entries");

  property p_result_room;
    @(posedge clk) disable iff (!rst_n) result_valid_s4 |-> result_push_ready;
  endproperty
  a_result_room :
  assert property (p_result_room)
  else $error("probe result pushed into a full result queue");

endmodule

bind rh_table_bank rh_table_bank_checker #(
    .WAYS           (WAYS),
    .OVERFLOW_CHUNKS(OVERFLOW_CHUNKS),
    .RESULT_DEPTH   (RESULT_DEPTH)
) u_checker (.*);
