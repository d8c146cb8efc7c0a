// Handshake and lane assertions of the recovery row filter.
/* verilator lint_off SYNCASYNCNET */
// The whole input beat comes in by the bind, and only its lane valids are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_recovery_filter_checker
  import rh_pkg::*;
  import rh_recovery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input rcv_field_t   rcv_filter_field,
    input logic         hash_filter_valid,
    input logic         filter_hash_ready,
    input hashed_beat_t hash_filter_beat,
    input logic         filter_unit_valid,
    input logic         unit_filter_ready,
    input hashed_beat_t filter_unit_beat,

    input logic [HASH_LANES-1:0] lane_keep,
    input logic                  beat_drop
);

  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Field of every output lane, and lanes packed from lane 0
  logic [HASH_LANES-1:0] lane_in_field;
  logic                  lanes_packed;

  always_comb begin
    lanes_packed = 1'b1;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      logic [31:0] high_half;
      high_half = filter_unit_beat.rows[lane].hash[63:HASH_PART_LSB];
      lane_in_field[lane] = !rcv_filter_field.enable
                          || (RCV_INDEX_W'(high_half >> rcv_filter_field.shift)
                              == rcv_filter_field.index);
      if ((lane > 0) && filter_unit_beat.lane_valid[lane] && !filter_unit_beat.lane_valid[lane-1]) begin
        lanes_packed = 1'b0;
      end
    end
  end

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      filter_unit_valid && !unit_filter_ready |=> filter_unit_valid)
  else $error("row filter: beat withdrawn before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
      filter_unit_valid && !unit_filter_ready |=> $stable(filter_unit_beat))
  else $error("row filter: beat changed while stalled");

  a_in_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !filter_unit_valid |-> filter_hash_ready)
  else $error("row filter: input stalled with the output register empty");

  // ==========================================================================
  // LANES
  // ==========================================================================
  a_lanes_in_field :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_unit_valid |-> ((filter_unit_beat.lane_valid & ~lane_in_field) == '0))
  else $error("row filter: row of another sub-partition passed");

  a_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_unit_valid |-> lanes_packed)
  else $error("row filter: kept lanes not packed from lane 0");

  a_no_empty_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      filter_unit_valid |-> (filter_unit_beat.lane_valid != '0) || filter_unit_beat.last
                            || filter_unit_beat.error || filter_unit_beat.poison)
  else $error("row filter: empty beat passed on");

  c_rows_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hash_filter_valid && filter_hash_ready && (lane_keep != hash_filter_beat.lane_valid));

  c_beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hash_filter_valid && filter_hash_ready && beat_drop);

endmodule

bind rh_recovery_row_filter rh_recovery_filter_checker u_checker (.*);

/* verilator coverage_on */
