// Port invariants of a bank's overflow chunk RAM.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_table_chunk_checker (
    input logic clk,
    input logic rst_n,
    input logic ht_bank_probe,
    input logic chunk_clear,
    input logic chunk_write_now,
    input logic chunk_merge_read,
    input logic scrub_chunk_read,
    input logic walk_now,
    input logic append_write_s8,
    input logic scrub_chunk_write_s8,
    input logic bank_chunk_scrub_s4
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // PORT
  property p_chunk_port;
    @(posedge clk) disable iff (!rst_n || !reset_seen) chunk_write_now |-> !chunk_merge_read && !scrub_chunk_read;
  endproperty
  a_chunk_port :
  assert property (p_chunk_port)
  else $error("chunk read and write in the same cycle");

  property p_walk_first;
    @(posedge clk) disable iff (!rst_n || !reset_seen) walk_now |-> !chunk_write_now && !chunk_merge_read;
  endproperty
  a_walk_first :
  assert property (p_walk_first)
  else $error("chain walk read lost the chunk port");

  property p_probe_no_append;
    @(posedge clk) disable iff (!rst_n || !reset_seen) ht_bank_probe |-> !append_write_s8 && !chunk_merge_read;
  endproperty
  a_probe_no_append :
  assert property (p_probe_no_append)
  else $error("chunk append during a probe");

  property p_clear_alone;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    chunk_clear |-> !chunk_write_now && !chunk_merge_read && !scrub_chunk_read && !walk_now;
  endproperty
  a_clear_alone :
  assert property (p_clear_alone)
  else $error("chunk clear met another access of the chunk port");

  // SCRUB
  property p_scrub_write_alone;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_chunk_write_s8 |-> !append_write_s8;
  endproperty
  a_scrub_write_alone :
  assert property (p_scrub_write_alone)
  else $error("chunk scrub write-back met an append write");

  property p_scrub_read_own_slot;
    @(posedge clk) disable iff (!rst_n || !reset_seen) scrub_chunk_read |-> bank_chunk_scrub_s4 && !chunk_merge_read;
  endproperty
  a_scrub_read_own_slot :
  assert property (p_scrub_read_own_slot)
  else $error("chunk scrub read outside its own pipeline slot");

endmodule

bind rh_table_bank_chunk rh_table_chunk_checker u_checker (.*);

/* verilator coverage_on */
