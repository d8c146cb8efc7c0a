// Turns decoder rows into sort records in full beats of four, closed into groups of sixteen.
module rh_sort_record_in
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,        // one-cycle pulse: a run formation pass begins
    input logic key1_enable,

    // Decoder rows
    input  logic      row_valid,
    output logic      row_ready,
    input  row_beat_t row_beat,

    // Bitonic network
    output logic                       out_valid,
    input  logic                       out_ready,
    output sort_rec_t [SORT_LANES-1:0] out_records,
    output logic      [SORT_LANES-1:0] out_lane_valid,
    output logic                       out_group_end,

    // Totals, held once ended is set
    output logic        ended,    // every record of the side has left
    output blocks_t     groups,   // groups sent
    output logic [63:0] rows,

    output logic parity_error  // a held record that left last cycle failed its parity
);

  localparam int unsigned HOLD = ROW_LANES + SORT_LANES - 1;  // 11
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(ROW_LANES + 1);
  localparam int unsigned GROUP_BEATS = SORT_GROUP / SORT_LANES;

  logic active_q;
  logic last_seen_q;
  logic [HOLD_W-1:0] hold_count_q;
  sort_rec_t [HOLD-1:0] hold_q;
  logic [HOLD-1:0] hold_parity_q;
  logic [$clog2(GROUP_BEATS)-1:0] group_beat_q;
  logic group_open_q;
  logic out_free;
  logic accept;

  assign out_free = !out_valid || out_ready;
  assign row_ready = active_q && !last_seen_q && out_free && (hold_count_q < HOLD_W'(SORT_LANES));
  assign accept = row_valid && row_ready;

  // ==========================================================================
  // ROWS TO RECORDS
  // ==========================================================================
  sort_rec_t [ROW_LANES-1:0] in_records;
  logic [ROW_LANES-1:0] in_parity;
  logic [LANE_COUNT_W-1:0] in_count;

  always_comb begin
    in_count = '0;
    for (int unsigned lane = 0; lane < ROW_LANES; lane++) begin
      in_records[lane].key.key0_present = !row_beat.rows[lane].key0_null;
      in_records[lane].key.key0 = row_beat.rows[lane].key0_null ? '0 : row_beat.rows[lane].key0;
      in_records[lane].key.key1_present = key1_enable && !row_beat.rows[lane].key1_null;
      in_records[lane].key.key1 = (key1_enable && !row_beat.rows[lane].key1_null) ?
          row_beat.rows[lane].key1 : '0;
      in_records[lane].key.rowid = row_beat.rows[lane].rowid;
      in_records[lane].side = 1'b0;
      in_records[lane].run_last = 1'b0;
      in_records[lane].poison = row_beat.poison;
      in_count = in_count + LANE_COUNT_W'(row_beat.lane_valid[lane]);
    end
  end

  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_parity
    assign in_parity[lane] = ^in_records[lane];
  end

  // ==========================================================================
  // REPACK INTO FULL BEATS
  // ==========================================================================
  sort_rec_t [HOLD-1:0] merged;
  logic [HOLD-1:0] merged_parity;
  logic [HOLD_W-1:0] merged_count;

  always_comb begin
    merged = hold_q;
    merged_parity = hold_parity_q;
    merged_count = hold_count_q;
    if (accept) begin
      for (int unsigned offset = 0; offset < SORT_LANES; offset++) begin
        if (hold_count_q == HOLD_W'(offset)) begin
          for (int unsigned lane = 0; lane < ROW_LANES; lane++) begin
            merged[offset+lane] = in_records[lane];
            merged_parity[offset+lane] = in_parity[lane];
          end
        end
      end
      merged_count = hold_count_q + HOLD_W'(in_count);
    end
  end

  logic input_done;
  logic emit_full;
  logic emit_tail;
  logic emit;
  logic emit_group_end;
  logic [2:0] emit_count;

  assign input_done = last_seen_q || (accept && row_beat.last);
  assign emit_full = merged_count >= HOLD_W'(SORT_LANES);
  // The tail closes the open group, even with no record left
  assign emit_tail = !emit_full && input_done && ((merged_count != '0) || group_open_q);
  assign emit = active_q && out_free && (emit_full || emit_tail);
  assign emit_group_end = emit_tail || (group_beat_q == $bits(group_beat_q)'(GROUP_BEATS - 1));
  assign emit_count = emit_full ? 3'(SORT_LANES) : 3'(merged_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      last_seen_q  <= 1'b0;
      hold_count_q <= '0;
      group_beat_q <= '0;
      group_open_q <= 1'b0;
      out_valid    <= 1'b0;
      ended        <= 1'b0;
      groups       <= '0;
    end else if (clear) begin
      active_q     <= 1'b0;
      last_seen_q  <= 1'b0;
      hold_count_q <= '0;
      group_beat_q <= '0;
      group_open_q <= 1'b0;
      out_valid    <= 1'b0;
      ended        <= 1'b0;
      groups       <= '0;
    end else if (start) begin
      active_q     <= 1'b1;
      last_seen_q  <= 1'b0;
      hold_count_q <= '0;
      group_beat_q <= '0;
      group_open_q <= 1'b0;
      out_valid    <= 1'b0;
      ended        <= 1'b0;
      groups       <= '0;
    end else begin
      if (out_free) begin
        out_valid <= emit;
      end
      if (accept && row_beat.last) begin
        last_seen_q <= 1'b1;
      end
      if (emit) begin
        hold_count_q <= emit_full ? merged_count - HOLD_W'(SORT_LANES) : '0;
        group_beat_q <= emit_group_end ? '0 : group_beat_q + 1'b1;
        group_open_q <= !emit_group_end;
        if (emit_group_end) begin
          groups <= groups + 1'b1;
        end
      end else if (accept) begin
        hold_count_q <= merged_count;
      end
      // Ended once the final beat has been taken by the network
      if (active_q && input_done && !emit && (merged_count == '0) && !group_open_q &&
          out_free) begin
        active_q <= 1'b0;
        ended    <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
        out_records[lane] <= merged[lane];
        out_lane_valid[lane] <= 3'(lane) < emit_count;
      end
      out_group_end <= emit_group_end;
    end
    if (emit || accept) begin
      for (int unsigned slot = 0; slot < HOLD; slot++) begin
        if (!emit || !emit_full) begin
          hold_q[slot] <= merged[slot];
          hold_parity_q[slot] <= merged_parity[slot];
        end else if (slot + SORT_LANES < HOLD) begin
          hold_q[slot] <= merged[slot+SORT_LANES];
          hold_parity_q[slot] <= merged_parity[slot+SORT_LANES];
        end
      end
    end
  end

  // ==========================================================================
  // HOLD PARITY
  // ==========================================================================
  // Held records move down as a beat leaves, so each is checked once, as it
  // leaves from one of the first four slots. The check is registered.
  logic [SORT_LANES-1:0] hold_bad;
  logic hold_found;

  always_comb begin
    hold_found = 1'b0;
    for (int unsigned slot = 0; slot < SORT_LANES; slot++) begin
      hold_bad[slot] = ^{hold_parity_q[slot], hold_q[slot]};
      hold_found = hold_found || (hold_bad[slot] && (HOLD_W'(slot) < hold_count_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error <= 1'b0;
    end else if (clear) begin
      parity_error <= 1'b0;
    end else begin
      parity_error <= emit && hold_found;
    end
  end

  // ==========================================================================
  // ROW COUNT
  // ==========================================================================
  // The high half takes the carry a cycle later, so the count settles one
  // cycle after the last beat, well before ended is set.
  logic [31:0] rows_low_q;
  logic [31:0] rows_high_q;
  logic        rows_carry_q;
  logic [32:0] rows_low_sum;

  assign rows_low_sum = {1'b0, rows_low_q} + 33'(in_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_low_q   <= '0;
      rows_high_q  <= '0;
      rows_carry_q <= 1'b0;
    end else if (clear || start) begin
      rows_low_q   <= '0;
      rows_high_q  <= '0;
      rows_carry_q <= 1'b0;
    end else begin
      rows_carry_q <= accept && rows_low_sum[32];
      if (accept) begin
        rows_low_q <= rows_low_sum[31:0];
      end
      if (rows_carry_q) begin
        rows_high_q <= rows_high_q + 1'b1;
      end
    end
  end

  assign rows = {rows_high_q, rows_low_q};

  // A page error ends the side through an abort from the sequencer
  logic unused_error;
  assign unused_error = row_beat.error;

endmodule
