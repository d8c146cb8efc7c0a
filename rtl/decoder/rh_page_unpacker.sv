// Bit unpacking of one column's value lines into up to eight values a cycle.
module rh_page_unpacker
  import rh_pkg::*;
#(
    parameter  int unsigned BITMAP_LINES  = 64,
    localparam int unsigned BITMAP_ADDR_W = $clog2(BITMAP_LINES)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            start,
    input  logic                            start_signed,
    input  logic                            start_ignore_nulls,
    // Value lines
    input  logic                            value_valid,
    output logic                            value_ready,
    input  line_t                           value_data,
    input  logic                            value_last,
    // Page descriptions
    input  logic                            info_valid,
    output logic                            info_pop,
    input  logic  [             63:0]       info_rows,
    input  logic  [              6:0]       info_width,
    input  logic                            info_bitmap,
    input  logic                            info_empty,
    input  addr_t                           info_address,
    // Bitmap reads
    output logic                            bitmap_read,
    output logic  [BITMAP_ADDR_W-1:0]       bitmap_read_address,
    output logic  [              2:0]       bitmap_word,
    output logic                            bitmap_word_check,
    input  logic  [             63:0]       bitmap_word_data,
    // Values to the queue
    output logic                            out_valid,
    output logic  [              3:0]       out_count,
    output logic  [    ROW_LANES-1:0][63:0] out_values,
    output logic  [    ROW_LANES-1:0]       out_nulls,
    input  logic                            queue_room,
    output addr_t                           page_address,
    output logic                            parity_error,  // a window line read last cycle failed parity
    output logic                            idle
);

  localparam int unsigned WINDOW_SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned OFFSET_W = 6;  // bytes into the current line
  localparam int unsigned STEP_W = 7;  // bytes per group of eight values
  localparam int unsigned GROUP_W = 61;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BYTE_INDEX_W = 6;
  localparam int unsigned VALUE_W = 64;

  // ==========================================================================
  // LINE WINDOW
  // ==========================================================================
  line_t              slot_data_q    [WINDOW_SLOTS];
  logic               slot_last_q    [WINDOW_SLOTS];
  logic               slot_parity_q  [WINDOW_SLOTS];  // even parity over the line and its last flag
  logic  [WINDOW_SLOTS-1:0] slot_bad;
  logic               value_parity;
  logic  [SLOT_W-1:0] window_head_q;
  logic  [SLOT_W-1:0] window_tail_q;
  logic  [SLOT_W-1:0] window_count_q;
  logic  [SLOT_W-1:0] window_next;
  logic  [       1:0] window_pop;
  logic               window_push;

  line_t              current_line;
  line_t              next_line;
  logic               current_valid;
  logic               next_valid;
  logic               current_last;

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot,
                                                   input logic [1:0] step);
    logic [SLOT_W:0] sum;
    sum = {1'b0, slot} + {1'b0, step};
    slot_after = (sum >= (SLOT_W + 1)'(WINDOW_SLOTS)) ? SLOT_W'(sum - WINDOW_SLOTS) : SLOT_W'(sum);
  endfunction

  assign value_ready = (window_count_q != SLOT_W'(WINDOW_SLOTS));
  assign window_push = value_valid && value_ready;
  assign window_next = slot_after(window_head_q, 2'd1);

  assign current_line = slot_data_q[window_head_q];
  assign next_line = slot_data_q[window_next];
  assign current_last = slot_last_q[window_head_q];
  assign current_valid = (window_count_q != '0);
  assign next_valid = (window_count_q > SLOT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head_q  <= '0;
      window_tail_q  <= '0;
      window_count_q <= '0;
    end else if (flush) begin
      window_head_q  <= '0;
      window_tail_q  <= '0;
      window_count_q <= '0;
    end else begin
      window_head_q  <= slot_after(window_head_q, window_pop);
      window_tail_q  <= slot_after(window_tail_q, {1'b0, window_push});
      window_count_q <= window_count_q + SLOT_W'(window_push) - window_pop;
    end
  end

  assign value_parity = ^{value_last, value_data};

  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (window_push && (window_tail_q == SLOT_W'(slot))) begin
        slot_data_q[slot]   <= value_data;
        slot_last_q[slot]   <= value_last;
        slot_parity_q[slot] <= value_parity;
      end
    end

    assign slot_bad[slot] = ^{slot_parity_q[slot], slot_last_q[slot], slot_data_q[slot]};
  end

  // ==========================================================================
  // PAGE STATE
  // ==========================================================================
  logic                     run_q;
  logic                     signed_q;
  logic                     ignore_nulls_q;
  logic                     has_bitmap_q;
  logic [              6:0] width_q;
  logic [       STEP_W-1:0] step_q;
  logic [      GROUP_W-1:0] groups_q;
  logic [       LANE_W-1:0] tail_q;
  logic                     groups_zero_q;
  logic                     groups_one_q;
  logic [     OFFSET_W-1:0] offset_q;
  logic [ BYTE_INDEX_W-1:0] byte_index_q;
  logic [BITMAP_ADDR_W-1:0] bitmap_line_q;

  logic                     page_load;
  logic                     page_skip;
  logic                     emit;
  logic                     emit_final;
  logic [              3:0] emit_count;
  logic [     OFFSET_W-1:0] offset_sum;
  logic                     need_next;
  logic                     cross_q;  // the next group ends past this line
  logic                     fill_q;  // the next group ends at or past the line end
  logic [         STEP_W:0] next_offset_sum;

  // A page with no rows has no value lines and is retired without loading.
  assign page_skip = !run_q && info_valid && info_empty;
  assign page_load = !run_q && info_valid && !info_empty && current_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signed_q       <= 1'b0;
      ignore_nulls_q <= 1'b0;
    end else if (start) begin
      signed_q       <= start_signed;
      ignore_nulls_q <= start_ignore_nulls;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      groups_q      <= '0;
      tail_q        <= '0;
      groups_zero_q <= 1'b1;
      groups_one_q  <= 1'b0;
      offset_q      <= '0;
      cross_q       <= 1'b0;
      fill_q        <= 1'b0;
      byte_index_q  <= '0;
    end else if (flush) begin
      run_q <= 1'b0;
    end else if (page_load) begin
      run_q         <= 1'b1;
      groups_q      <= info_rows[63:LANE_W];
      tail_q        <= info_rows[LANE_W-1:0];
      groups_zero_q <= (info_rows[63:LANE_W] == '0);
      groups_one_q  <= (info_rows[63:LANE_W] == GROUP_W'(1));
      offset_q      <= '0;
      cross_q       <= ((STEP_W + 1)'(info_width) > (STEP_W + 1)'(LINE_BYTES));
      fill_q        <= ((STEP_W + 1)'(info_width) >= (STEP_W + 1)'(LINE_BYTES));
      byte_index_q  <= '0;
    end else if (emit) begin
      if (emit_final) begin
        run_q <= 1'b0;
      end else begin
        groups_q      <= groups_q - 1'b1;
        groups_zero_q <= groups_one_q;
        groups_one_q  <= (groups_q == GROUP_W'(2));
        offset_q      <= offset_sum;
        cross_q       <= (next_offset_sum > (STEP_W + 1)'(LINE_BYTES));
        fill_q        <= (next_offset_sum >= (STEP_W + 1)'(LINE_BYTES));
        byte_index_q  <= byte_index_q + 1'b1;
      end
    end
  end

  // Per-page constants
  always_ff @(posedge clk) begin
    if (page_load) begin
      has_bitmap_q <= info_bitmap;
      page_address <= info_address;
      width_q <= info_width;
      step_q <= STEP_W'(info_width);
    end
  end

  // ==========================================================================
  // NULL BITMAP LINES
  // ==========================================================================
  // The bitmap buffer output holds the line in use. The first line is read as
  // the page loads and each next one with the emit that finishes the line
  // before it, so the data is there for the following emit. Nothing writes
  // the buffer while a page is unpacked, so the output stays put.
  logic bitmap_next;

  assign bitmap_next = emit && has_bitmap_q && !emit_final && (byte_index_q == '1);
  assign bitmap_read = (page_load && info_bitmap) || bitmap_next;
  assign bitmap_read_address = page_load ? '0 : bitmap_line_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap_line_q <= '0;
    end else if (page_load) begin
      bitmap_line_q <= '0;
    end else if (bitmap_next) begin
      bitmap_line_q <= bitmap_line_q + 1'b1;
    end
  end

  // Each 64-bit word is checked once, when its first byte is used
  assign bitmap_word = byte_index_q[5:3];
  assign bitmap_word_check = emit && has_bitmap_q && (byte_index_q[2:0] == '0);

  // ==========================================================================
  // EMIT
  // ==========================================================================
  logic                     aligned_valid_q;
  logic                     split_valid_q;
  logic                     out_valid_q;
  logic                     push_ok;
  logic                     out_load;
  logic                     split_free;
  logic                     aligned_free;
  logic  [             3:0] split_count_q;
  logic  [             7:0] null_byte;
  logic  [2*AXI_DATA_W-1:0] window_bits;
  line_t                    window_aligned;

  // A group of eight values spans eight widths of bits, a whole number of
  // bytes, so the offset and the window shift count bytes.
  assign emit_final = groups_zero_q || (groups_one_q && (tail_q == '0));
  assign emit_count = groups_zero_q ? {1'b0, tail_q} : 4'd8;
  assign offset_sum = offset_q + OFFSET_W'(step_q);

  // The line crossing of the next group is worked out a cycle ahead, because
  // the offset drives the whole window shift and reaches the emit late.
  assign next_offset_sum = {2'b00, offset_sum} + {1'b0, step_q};

  // The final group may cross into the next line unless this one is the last.
  assign need_next = emit_final ? !current_last : cross_q;

  // The aligned, split and output registers stall while the queue has no
  // room for a full group. Stalling there, instead of reserving room at the
  // emit for every group in flight, leaves space for a page's final part
  // group beside three full ones, so a 32-entry queue keeps the rate.
  assign push_ok = queue_room;
  assign out_load = !out_valid_q || push_ok;
  assign split_free = !split_valid_q || out_load;
  assign aligned_free = !aligned_valid_q || split_free;

  assign emit = run_q && current_valid && (!need_next || next_valid) && aligned_free;

  always_comb begin
    window_pop = 2'd0;
    if (emit) begin
      if (emit_final) begin
        window_pop = current_last ? 2'd1 : 2'd2;
      end else if (fill_q) begin
        window_pop = 2'd1;
      end
    end
  end

  assign info_pop = page_skip || (emit && emit_final);

  assign window_bits = {next_line, current_line};

  rh_page_shift_right #(
      .IN_W    (2 * AXI_DATA_W),
      .OUT_W   (AXI_DATA_W),
      .AMOUNT_W(OFFSET_W),
      .STEP    (8)
  ) u_window_shift (
      .data   (window_bits),
      .amount (offset_q),
      .shifted(window_aligned)
  );
  assign null_byte = bitmap_word_data[byte_index_q[2:0]*8+:8];

  // ==========================================================================
  // WINDOW PARITY
  // ==========================================================================
  // Every emit reads the current line, and the next one when the group
  // crosses into it. The check is registered beside the aligned group, and
  // only the first failure of a job is reported, because a line is read by
  // several emits and the column is flushed a few cycles later.
  logic window_bad;
  logic parity_error_q;
  logic parity_seen_q;

  assign window_bad = slot_bad[window_head_q] || (need_next && slot_bad[window_next]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
      parity_seen_q  <= 1'b0;
    end else if (flush) begin
      parity_error_q <= 1'b0;
      parity_seen_q  <= 1'b0;
    end else begin
      parity_error_q <= emit && window_bad && !parity_seen_q;
      if (emit && window_bad) begin
        parity_seen_q <= 1'b1;
      end
    end
  end

  assign parity_error = parity_error_q;

  // ==========================================================================
  // ALIGNED GROUP
  // ==========================================================================
  // The aligned group is registered before the lane split, because the slot
  // select, the window shift and two split levels do not fit in one cycle.
  // The register loads whenever it is free, to keep emit off its enables.
  line_t                 aligned_q;
  logic  [          3:0] aligned_count_q;
  logic  [ROW_LANES-1:0] aligned_nulls_q;
  logic  [          6:0] aligned_width_q;
  logic  [   VALUE_W-1:0] aligned_mask_q;
  logic  [          6:0] aligned_sign_low_q;
  logic  [          6:0] aligned_sign_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_valid_q <= 1'b0;
    end else if (flush) begin
      aligned_valid_q <= 1'b0;
    end else begin
      aligned_valid_q <= emit || (aligned_valid_q && !split_free);
    end
  end

  always_ff @(posedge clk) begin
    if (aligned_free) begin
      aligned_q       <= window_aligned;
      aligned_count_q <= emit_count;
      aligned_nulls_q <= (has_bitmap_q && !ignore_nulls_q) ? null_byte : '0;
      aligned_width_q <= width_q;
      aligned_mask_q <= (width_q >= 7'd64) ? '1 : ((VALUE_W'(1) << width_q) - 1'b1);
      aligned_sign_low_q <= 7'(width_q - 1'b1);
      aligned_sign_high_q <= 7'({width_q, 1'b0} - 1'b1);
    end
  end

  // ==========================================================================
  // LANE SPLIT
  // ==========================================================================
  // Lane k starts k widths into the aligned group. The lanes are split off in
  // three levels, by four widths, then two, then one, so the shifters narrow
  // at each level instead of each lane shifting the whole line. The first two
  // levels follow the aligned register, and the last one goes with the
  // normalize after the split register. The width goes along because the
  // next page may load meanwhile.
  logic [1:0][4*VALUE_W-1:0] by_four;
  logic [3:0][2*VALUE_W-1:0] by_two;
  logic [3:0][2*VALUE_W-1:0] split_q;
  logic [ROW_LANES-1:0] split_nulls_q;
  logic [6:0] split_width_q;
  logic [VALUE_W-1:0] split_mask_q;
  logic [6:0] split_sign_low_q;  // sign bit of the even lanes
  logic [6:0] split_sign_high_q;  // sign bit of the odd lanes
  logic [ROW_LANES-1:0][VALUE_W-1:0] by_one;

  if (ROW_LANES != 8) begin : g_bad_lanes
    $error("rh_page_unpacker: the lane split is built for eight lanes");
  end

  assign by_four[0] = aligned_q[4*VALUE_W-1:0];

  rh_page_shift_right #(
      .IN_W    (AXI_DATA_W),
      .OUT_W   (4 * VALUE_W),
      .AMOUNT_W(7),
      .STEP    (4)
  ) u_by_four (
      .data   (aligned_q),
      .amount (aligned_width_q),
      .shifted(by_four[1])
  );

  for (genvar half = 0; half < 2; half++) begin : g_by_two
    assign by_two[2*half] = by_four[half][2*VALUE_W-1:0];

    rh_page_shift_right #(
        .IN_W    (4 * VALUE_W),
        .OUT_W   (2 * VALUE_W),
        .AMOUNT_W(7),
        .STEP    (2)
    ) u_shift (
        .data   (by_four[half]),
        .amount (aligned_width_q),
        .shifted(by_two[2*half+1])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (flush) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= (aligned_valid_q && split_free) || (split_valid_q && !out_load);
    end
  end

  // The mask and the sign bit positions are worked out from the width two
  // cycles ahead of the normalize, which is left with the selects alone, and
  // apart from the aligned width, whose fan-out to the shifts is wide.
  always_ff @(posedge clk) begin
    if (split_free) begin
      split_q <= by_two;
      split_count_q <= aligned_count_q;
      split_nulls_q <= aligned_nulls_q;
      split_width_q <= aligned_width_q;
      split_mask_q <= aligned_mask_q;
      split_sign_low_q <= aligned_sign_low_q;
      split_sign_high_q <= aligned_sign_high_q;
    end
  end

  // ==========================================================================
  // NORMALIZE
  // ==========================================================================
  for (genvar quarter = 0; quarter < 4; quarter++) begin : g_by_one
    assign by_one[2*quarter] = split_q[quarter][VALUE_W-1:0];

    rh_page_shift_right #(
        .IN_W    (2 * VALUE_W),
        .OUT_W   (VALUE_W),
        .AMOUNT_W(7),
        .STEP    (1)
    ) u_shift (
        .data   (split_q[quarter]),
        .amount (split_width_q),
        .shifted(by_one[2*quarter+1])
    );
  end

  // The sign bits are picked from the register, beside the last shift
  logic [ROW_LANES-1:0] sign_bits;

  always_comb begin
    for (int quarter = 0; quarter < 4; quarter++) begin
      sign_bits[2*quarter]   = split_q[quarter][split_sign_low_q];
      sign_bits[2*quarter+1] = split_q[quarter][split_sign_high_q];
    end
  end

  logic [ROW_LANES-1:0][VALUE_W-1:0] normal_values;
  logic [ROW_LANES-1:0]              normal_nulls;

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      logic [VALUE_W-1:0] raw;
      logic               sign;
      raw = by_one[lane];
      sign = sign_bits[lane];
      normal_values[lane] = raw & split_mask_q;
      if (signed_q) begin
        if (sign) begin
          normal_values[lane] = normal_values[lane] | ~split_mask_q;
        end
        normal_values[lane][VALUE_W-1] = !normal_values[lane][VALUE_W-1];
      end
      normal_nulls[lane] = split_nulls_q[lane] && (4'(lane) < split_count_q);
    end
  end

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================
  // The queue's parity tree and bank rotation take most of a cycle, so the
  // normalized group is registered before it.
  logic [3:0] out_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= (split_valid_q && out_load) || (out_valid_q && !push_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (split_valid_q && out_load) begin
      out_values  <= normal_values;
      out_nulls   <= normal_nulls;
      out_count_q <= split_count_q;
    end
  end

  assign out_valid = out_valid_q && push_ok;
  assign out_count = out_count_q;

  assign idle = !run_q && !aligned_valid_q && !split_valid_q && !out_valid_q && !info_valid && (window_count_q == '0);

endmodule
