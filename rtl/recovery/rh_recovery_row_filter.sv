// Drops hashed rows outside the sub-partition that a recovery job reads.
module rh_recovery_row_filter
  import rh_pkg::*;
  import rh_recovery_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  rcv_field_t   rcv_filter_field,
    input  logic         hash_filter_valid,
    output logic         filter_hash_ready,
    input  hashed_beat_t hash_filter_beat,
    output logic         filter_unit_valid,
    input  logic         unit_filter_ready,
    output hashed_beat_t filter_unit_beat
);

  localparam int unsigned SLOT_W = $clog2(HASH_LANES);

  // ==========================================================================
  // LANE SELECT
  // ==========================================================================
  // A sub-partition is read from the null array line that holds its first
  // record, so up to 63 rows of lower sub-partitions come first. Their field
  // differs from the one read, so they are dropped here before any unit sees them.
  logic         [HASH_LANES-1:0] lane_keep;
  hashed_beat_t                  packed_beat;
  logic                          beat_empty;
  logic                          beat_drop;

  always_comb begin
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      logic [31:0] high_half;
      logic [RCV_INDEX_W-1:0] field;
      high_half = hash_filter_beat.rows[lane].hash[63:HASH_PART_LSB];
      field = RCV_INDEX_W'(high_half >> rcv_filter_field.shift);
      lane_keep[lane] = hash_filter_beat.lane_valid[lane]
                      && (!rcv_filter_field.enable || (field == rcv_filter_field.index));
    end
  end

  // Kept lanes stay packed from lane 0
  always_comb begin
    logic [$clog2(HASH_LANES+1)-1:0] slot;
    slot                   = '0;
    packed_beat            = hash_filter_beat;
    packed_beat.lane_valid = '0;
    for (int lane = 0; lane < HASH_LANES; lane++) begin
      if (lane_keep[lane]) begin
        packed_beat.rows[slot[SLOT_W-1:0]]       = hash_filter_beat.rows[lane];
        packed_beat.lane_valid[slot[SLOT_W-1:0]] = 1'b1;
        slot                                     = slot + 1'b1;
      end
    end
  end

  assign beat_empty = lane_keep == '0;
  assign beat_drop  = beat_empty && !hash_filter_beat.last && !hash_filter_beat.error
                    && !hash_filter_beat.poison;

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================
  logic         out_valid_q;
  hashed_beat_t out_beat_q;
  logic         take;
  logic         load;

  assign filter_hash_ready = !out_valid_q || unit_filter_ready;
  assign take              = hash_filter_valid && filter_hash_ready;
  assign load              = take && !beat_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (filter_hash_ready) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_beat_q <= packed_beat;
    end
  end

  assign filter_unit_valid = out_valid_q;
  assign filter_unit_beat  = out_beat_q;

endmodule
