// Realigning value queue: pushes and pops of up to eight values in order.
module rh_page_value_queue
  import rh_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       push_valid,
    input  logic [          3:0]       push_count,
    input  logic [ROW_LANES-1:0][63:0] push_values,
    input  logic [ROW_LANES-1:0]       push_nulls,
    input  logic                       inject_single,  // flip one bit of the next push
    input  logic                       inject_double,  // flip two bits of the next push
    output logic                       inject_taken,
    input  logic [          3:0]       pop_count,
    output logic [ROW_LANES-1:0][63:0] pop_values,
    output logic [ROW_LANES-1:0]       pop_nulls,
    output logic [  COUNT_W-1:0]       count,
    output logic                       room,           // a full group of eight can be pushed
    output logic                       parity_error    // a value popped last cycle failed parity
);

  localparam int unsigned LANE_W = $clog2(ROW_LANES);
  localparam int unsigned ROWS = DEPTH / ROW_LANES;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned ROW_W = POINTER_W - LANE_W;
  localparam int unsigned ENTRY_W = 66;  // even parity, null, value

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [  COUNT_W-1:0] count_q;
  logic [  COUNT_W-1:0] count_pushed;
  logic [  COUNT_W-1:0] count_next;
  logic                 room_q;
  logic                 room_next;
  logic [          3:0] push_taken;

  assign push_taken   = push_valid ? push_count : 4'd0;
  assign inject_taken = (push_taken != 4'd0) && (inject_single || inject_double);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (flush) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + POINTER_W'(push_taken);
      read_pointer_q  <= read_pointer_q + POINTER_W'(pop_count);
      count_q         <= count_next;
    end
  end

  // The next count and room are worked out for every pop size from the
  // pushed count, and the pop picks one. The pop comes late from the
  // zipper's beat load, so it only drives the final mux.
  logic [15:0][COUNT_W-1:0] count_after_pop;
  logic [15:0]              room_after_pop;

  assign count_pushed = count_q + COUNT_W'(push_taken);

  always_comb begin
    for (int popped_values = 0; popped_values < 16; popped_values++) begin
      count_after_pop[popped_values] = count_pushed - COUNT_W'(popped_values);
      room_after_pop[popped_values] = (count_after_pop[popped_values]
                                       <= COUNT_W'(DEPTH - ROW_LANES));
    end
  end

  assign count_next = count_after_pop[pop_count];
  assign room_next  = room_after_pop[pop_count];

  // Room is kept as a flop beside the count, so the unpacker's push and the
  // armed flip below never wait on the zipper's pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b1;
    end else if (flush) begin
      room_q <= 1'b1;
    end else begin
      room_q <= room_next;
    end
  end

  assign count = count_q;
  assign room  = room_q;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  // Value i of a push goes to bank (write pointer + i) mod 8, so every bank
  // takes at most one value a cycle. The lanes are rotated onto the banks in
  // three mux levels, and rotated back the same way on the read side.
  logic [ROW_LANES-1:0][ENTRY_W-1:0] push_entries;
  logic [ROW_LANES-1:0][ENTRY_W-1:0] bank_write;
  logic [ROW_LANES-1:0][ENTRY_W-1:0] bank_read;
  logic [ROW_LANES-1:0][ENTRY_W-1:0] popped;
  logic [ROW_LANES-1:0]              bank_bad;
  logic                              parity_error_q;

  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      push_entries[lane] = {
        ^{push_nulls[lane], push_values[lane]}, push_nulls[lane], push_values[lane]
      };
    end
    // An armed flip lands on the first value of the push, after its parity
    push_entries[0][0] ^= inject_taken;
    push_entries[0][1] ^= inject_taken && inject_double;
    bank_write = push_entries;
    for (int level = 0; level < LANE_W; level++) begin
      logic [ROW_LANES-1:0][ENTRY_W-1:0] shifted;
      for (int bank = 0; bank < ROW_LANES; bank++) begin
        shifted[bank] = bank_write[LANE_W'(bank-(1<<level))];
      end
      if (write_pointer_q[level]) begin
        bank_write = shifted;
      end
    end
  end

  for (genvar bank = 0; bank < ROW_LANES; bank++) begin : g_bank
    logic [ENTRY_W-1:0] entry_q  [ROWS];
    logic [ LANE_W-1:0] lane;
    logic [  ROW_W-1:0] row;
    logic               write;
    logic [  ROW_W-1:0] read_row;

    assign lane  = LANE_W'(bank) - write_pointer_q[LANE_W-1:0];
    assign row   = ROW_W'((write_pointer_q + POINTER_W'(lane)) >> LANE_W);
    assign write = push_valid && ({1'b0, lane} < push_count);

    always_ff @(posedge clk) begin
      if (write) begin
        entry_q[row] <= bank_write[bank];
      end
    end

    // Read side: the bank holds position read pointer + ((bank - rp) mod 8)
    logic [LANE_W-1:0] read_lane;
    assign read_lane = LANE_W'(bank) - read_pointer_q[LANE_W-1:0];
    assign read_row = ROW_W'((read_pointer_q + POINTER_W'(read_lane)) >> LANE_W);
    assign bank_read[bank] = entry_q[read_row];

    // Parity is checked per bank, beside the rotation instead of after it
    assign bank_bad[bank] = ({1'b0, read_lane} < pop_count) && (^bank_read[bank]);
  end

  always_comb begin
    popped = bank_read;
    for (int level = 0; level < LANE_W; level++) begin
      logic [ROW_LANES-1:0][ENTRY_W-1:0] shifted;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        shifted[lane] = popped[LANE_W'(lane+(1<<level))];
      end
      if (read_pointer_q[level]) begin
        popped = shifted;
      end
    end
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      {pop_nulls[lane], pop_values[lane]} = popped[lane][ENTRY_W-2:0];
    end
  end

  // The error is registered because the pop that finds it depends on the
  // column's ended flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= (bank_bad != '0) && !flush;
    end
  end

  assign parity_error = parity_error_q;

  if (ROW_W < 1) begin : g_bad_depth
    $error("rh_page_value_queue: DEPTH must be at least twice the lane count");
  end

endmodule
