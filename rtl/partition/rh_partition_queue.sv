// Flop FIFO taking up to PUSHES entries a cycle in lane order, with parity per entry.
module rh_partition_queue #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSHES = 4,
    parameter int unsigned RESERVE = PUSHES,  // entries that must be free for room
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic [ PUSHES-1:0]            push_valid,
    input  logic [ PUSHES-1:0][WIDTH-1:0] push_data,
    output logic                          room,         // RESERVE more entries fit
    output logic                          pop_valid,
    input  logic                          pop_ready,
    output logic [  WIDTH-1:0]            pop_data,
    output logic [COUNT_W-1:0]            count,
    output logic                          parity_error  // the entry popped last cycle failed parity
);

  localparam int unsigned STEP_W = $clog2(PUSHES + 1);
  localparam int unsigned GROUP_W = 64;  // entry bits read through one index copy
  localparam int unsigned GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
    $error("rh_partition_queue: DEPTH must be a power of two");
  end
  if ((PUSHES > RESERVE) || (RESERVE > DEPTH)) begin : g_bad_reserve
    $error("rh_partition_queue: RESERVE must be PUSHES to DEPTH");
  end

  logic [  DEPTH-1:0][ WIDTH-1:0] entries_q;
  logic [  DEPTH-1:0]             parity_q;
  logic [INDEX_W-1:0]             write_index_q;
  logic [INDEX_W-1:0]             read_index_q;
  logic [COUNT_W-1:0]             count_q;
  logic [COUNT_W-1:0]             count_next;
  logic                           room_q;
  logic [ PUSHES-1:0][STEP_W-1:0] lane_rank;
  logic [ STEP_W-1:0]             push_count;
  logic                           pop;

  // LANE RANKS
  always_comb begin
    push_count = '0;
    for (int lane = 0; lane < PUSHES; lane++) begin
      lane_rank[lane] = push_count;
      push_count = push_count + STEP_W'(push_valid[lane]);
    end
  end

  assign pop = pop_valid && pop_ready;
  assign pop_valid = (count_q != '0);
  assign count = count_q;
  assign room = room_q;
  assign count_next = count_q + COUNT_W'(push_count) - COUNT_W'(pop);

  // HEAD READ
  // Every 64 bits of the head mux have their own copy of the read index, so
  // no index flop drives the whole width. The copies are kept apart in
  // synthesis, which would otherwise merge them into one.
  logic [ GROUPS-1:0][INDEX_W-1:0] read_copy_q;
  logic [ GROUPS-1:0]              group_parity;
  logic [INDEX_W-1:0]              read_index_next;

  assign read_index_next = flush ? '0 : read_index_q + INDEX_W'(pop);

  for (genvar group = 0; group < GROUPS; group++) begin : g_head
    localparam int unsigned LOW = group * GROUP_W;
    localparam int unsigned BITS = (WIDTH - LOW < GROUP_W) ? WIDTH - LOW : GROUP_W;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_copy_q[group] <= '0;
      end else begin
        read_copy_q[group] <= read_index_next;
      end
    end

    assign pop_data[LOW+:BITS] = entries_q[read_copy_q[group]][LOW+:BITS];
    assign group_parity[group] = ^entries_q[read_copy_q[group]][LOW+:BITS];
  end

  // The check of a popped entry is reported a cycle later, which keeps the
  // parity tree of a wide entry off the job's fail and the stages' flush.
  logic parity_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= pop && (parity_q[read_index_q] ^ (^group_parity));
    end
  end

  assign parity_error = parity_error_q;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
      room_q        <= 1'b1;
    end else if (flush) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
      room_q        <= 1'b1;
    end else begin
      write_index_q <= write_index_q + INDEX_W'(push_count);
      read_index_q  <= read_index_next;
      count_q       <= count_next;
      room_q        <= count_next <= COUNT_W'(DEPTH - RESERVE);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PUSHES; lane++) begin
      if (push_valid[lane]) begin
        entries_q[write_index_q+INDEX_W'(lane_rank[lane])] <= push_data[lane];
        parity_q[write_index_q+INDEX_W'(lane_rank[lane])]  <= ^push_data[lane];
      end
    end
  end

endmodule
