// Protocol and invariant checks bound into rh_hash_unit.
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_hash_unit_checker
  import rh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               seq_hash_abort,
    input logic               row_hash_valid,
    input logic               hash_row_ready,
    input row_beat_t          row_hash_beat,
    input logic               hash_ht_valid,
    input logic               ht_hash_ready,
    input hashed_beat_t       hash_ht_beat,
    input logic         [1:0] skid_count_q,
    input logic               upper_pending_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // OUTPUT HANDSHAKE
  // ==========================================================================
  property p_output_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    hash_ht_valid && !ht_hash_ready && !seq_hash_abort
    |=> seq_hash_abort || (hash_ht_valid && $stable(
        hash_ht_beat
    ));
  endproperty
  a_output_held :
  assert property (p_output_held)
  else $error("hash output beat changed or dropped before it was taken");

  property p_output_packed;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    hash_ht_valid |-> ((hash_ht_beat.lane_valid & (hash_ht_beat.lane_valid + 1'b1)) == '0);
  endproperty
  a_output_packed :
  assert property (p_output_packed)
  else $error("hash output lanes are not packed from lane 0");

  property p_output_not_empty;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    hash_ht_valid && (hash_ht_beat.lane_valid == '0) |-> hash_ht_beat.last;
  endproperty
  a_output_not_empty :
  assert property (p_output_not_empty)
  else $error("hash output beat with no rows does not end the stream");

  property p_error_ends;
    @(posedge clk) disable iff (!rst_n || !reset_seen) hash_ht_valid && hash_ht_beat.error |-> hash_ht_beat.last;
  endproperty
  a_error_ends :
  assert property (p_error_ends)
  else $error("hash output error beat without last");

  // ==========================================================================
  // INPUT HANDSHAKE
  // ==========================================================================
  property p_input_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    row_hash_valid && !hash_row_ready && !seq_hash_abort
    |=> seq_hash_abort || (row_hash_valid && $stable(
        row_hash_beat
    ));
  endproperty
  a_input_held :
  assert property (p_input_held)
  else $error("row beat into the hash unit changed before it was taken");

  // ==========================================================================
  // ABORT AND STATE
  // ==========================================================================
  property p_abort_empties;
    @(posedge clk) disable iff (!rst_n || !reset_seen) seq_hash_abort |=> !hash_ht_valid && !upper_pending_q;
  endproperty
  a_abort_empties :
  assert property (p_abort_empties)
  else $error("hash unit still holds a beat after abort");

  property p_skid_bound;
    @(posedge clk) disable iff (!rst_n || !reset_seen) skid_count_q <= 2'd2;
  endproperty
  a_skid_bound :
  assert property (p_skid_bound)
  else $error("hash output skid over capacity");

  property p_reset_not_ready;
    @(posedge clk) disable iff (!reset_seen) !rst_n |-> !hash_row_ready;
  endproperty
  a_reset_not_ready :
  assert property (p_reset_not_ready)
  else $error("hash unit ready while in reset");

endmodule

bind rh_hash_unit rh_hash_unit_checker u_checker (.*);

/* verilator coverage_on */
