// Formal harness of one merge node, fed two ascending streams of small keys.
module rh_sort_merge_node_formal
  import rh_pkg::*;
#(
    parameter int unsigned KEY_BITS = 2,  // low bits of key 0 left free, the rest held at zero
    parameter int unsigned RUNS     = 3   // run ends followed on each side
) (
    input logic                                clk,
    input logic                                reset_request,
    input logic                                left_valid,
    input logic [SORT_LANES-1:0][KEY_BITS-1:0] left_keys,
    input logic [SORT_LANES-1:0]               left_lane_valid,
    input logic                                left_run_end,
    input logic                                right_valid,
    input logic [SORT_LANES-1:0][KEY_BITS-1:0] right_keys,
    input logic [SORT_LANES-1:0]               right_lane_valid,
    input logic                                right_run_end,
    input logic                                out_ready
);

  localparam int unsigned LANES = SORT_LANES;
  localparam int unsigned SIDES = 2;
  localparam int unsigned RUN_W = 3;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // RECORDS
  // Only the low bits of key 0 are free, and every other field is zero.
  function automatic sort_rec_t record_of(input logic [KEY_BITS-1:0] key);
    record_of = '0;
    record_of.key.key0 = 64'(key);
  endfunction

  sort_rec_t [SORT_LANES-1:0] left_records;
  sort_rec_t [SORT_LANES-1:0] right_records;

  logic [SORT_LANES-1:0] left_parity;
  logic [SORT_LANES-1:0] right_parity;

  for (genvar lane = 0; lane < SORT_LANES; lane++) begin : g_record
    assign left_records[lane]  = record_of(left_keys[lane]);
    assign right_records[lane] = record_of(right_keys[lane]);
    assign left_parity[lane]   = ^left_records[lane];
    assign right_parity[lane]  = ^right_records[lane];
  end

  // UNIT
  logic                       left_ready;
  logic                       right_ready;
  logic                       out_valid;
  sort_rec_t [SORT_LANES-1:0] out_records;
  logic      [SORT_LANES-1:0] out_lane_valid;
  logic                       out_run_end;
  logic      [SORT_LANES-1:0] out_parity;
  logic                       written;
  logic                       parity_found;

  rh_sort_merge_node u_node (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (1'b0),
      .left_valid      (left_valid),
      .left_ready      (left_ready),
      .left_records    (left_records),
      .left_lane_valid (left_lane_valid),
      .left_run_end    (left_run_end),
      .left_parity     (left_parity),
      .right_valid     (right_valid),
      .right_ready     (right_ready),
      .right_records   (right_records),
      .right_lane_valid(right_lane_valid),
      .right_run_end   (right_run_end),
      .right_parity    (right_parity),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_records     (out_records),
      .out_lane_valid  (out_lane_valid),
      .out_run_end     (out_run_end),
      .out_parity      (out_parity),
      .inject          ('0),
      .written         (written),
      .parity_found    (parity_found)
  );

  // BEAT HELPERS
  function automatic logic [KEY_BITS-1:0] key_of(input sort_rec_t record);
    return record.key.key0[KEY_BITS-1:0];
  endfunction

  // Ascending within the beat and from the last key of the open run
  function automatic logic ordered(input sort_rec_t [LANES-1:0] records,
                                   input logic [LANES-1:0] lane_valid, input logic run_open,
                                   input logic [KEY_BITS-1:0] last_key);
    ordered = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) begin
        if (lane == 0) begin
          if (run_open && key_of(records[lane]) < last_key) ordered = 1'b0;
        end else if (key_of(records[lane]) < key_of(records[lane-1])) begin
          ordered = 1'b0;
        end
      end
    end
  endfunction

  function automatic logic [KEY_BITS-1:0] last_of(input sort_rec_t [LANES-1:0] records,
                                                  input logic [LANES-1:0] lane_valid,
                                                  input logic [KEY_BITS-1:0] last_key);
    last_of = last_key;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) last_of = key_of(records[lane]);
    end
  endfunction

  // INPUT STREAMS
  // Each side sends packed beats of ascending small keys, full until its run end, and holds a
  // beat until it is taken.
  logic      [SIDES-1:0]            side_valid;
  logic      [SIDES-1:0]            side_ready;
  sort_rec_t [SIDES-1:0][LANES-1:0] side_records;
  logic      [SIDES-1:0][LANES-1:0] side_lane_valid;
  logic      [SIDES-1:0]            side_run_end;
  logic      [SIDES-1:0][RUN_W-1:0] ends_in_q;

  assign side_valid      = {right_valid, left_valid};
  assign side_ready      = {right_ready, left_ready};
  assign side_records    = {right_records, left_records};
  assign side_lane_valid = {right_lane_valid, left_lane_valid};
  assign side_run_end    = {right_run_end, left_run_end};

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    logic                     push;
    logic                     stalled_q;
    logic                     run_open_q;
    logic      [KEY_BITS-1:0] last_key_q;
    sort_rec_t [   LANES-1:0] records_q;
    logic      [   LANES-1:0] lane_valid_q;
    logic                     run_end_q;

    assign push = side_valid[side] && side_ready[side];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q    <= 1'b0;
        run_open_q   <= 1'b0;
        last_key_q   <= '0;
        ends_in_q[side]    <= '0;
      end else begin
        stalled_q <= side_valid[side] && !side_ready[side];
        if (push) begin
          run_open_q <= !side_run_end[side];
          last_key_q <= last_of(side_records[side], side_lane_valid[side], last_key_q);
          ends_in_q[side] <= ends_in_q[side] + RUN_W'(side_run_end[side]);
        end
      end
    end

    always_ff @(posedge clk) begin
      records_q    <= side_records[side];
      lane_valid_q <= side_lane_valid[side];
      run_end_q    <= side_run_end[side];
    end

    assume property (@(posedge clk) !side_valid[side] || ((side_lane_valid[side]
        & (side_lane_valid[side] + 1'b1)) == '0));

    assume property (@(posedge clk) !side_valid[side] || side_run_end[side]
        || (&side_lane_valid[side]));

    assume property (@(posedge clk) !side_valid[side] || ordered(
        side_records[side], side_lane_valid[side], run_open_q, last_key_q
    ));

    assume property (@(posedge clk) !stalled_q || (side_valid[side]
        && side_records[side] == records_q && side_lane_valid[side] == lane_valid_q
        && side_run_end[side] == run_end_q));

    // Only as many runs as are followed
    assume property (@(posedge clk) !side_valid[side] || ends_in_q[side] < RUN_W'(RUNS));
  end

  // OUTPUT STREAM
  logic                out_take;
  logic                out_run_open_q;
  logic [KEY_BITS-1:0] out_last_key_q;
  logic [   RUN_W-1:0] ends_out_q;
  logic [   RUN_W-1:0] ends_both;
  logic                node_empty;  // set below

  assign out_take  = out_valid && out_ready;
  assign ends_both = (ends_in_q[0] < ends_in_q[1]) ? ends_in_q[0] : ends_in_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_run_open_q <= 1'b0;
      out_last_key_q <= '0;
      ends_out_q     <= '0;
    end else if (out_take) begin
      out_run_open_q <= !out_run_end;
      out_last_key_q <= last_of(out_records, out_lane_valid, out_last_key_q);
      ends_out_q     <= ends_out_q + RUN_W'(out_run_end);
    end
  end

  // No record, marker or beat is left in the node
  logic [SIDES-1:0][LANES-1:0] bank_empty;

  for (genvar side = 0; side < SIDES; side++) begin : g_empty_side
    for (genvar lane = 0; lane < LANES; lane++) begin : g_empty_lane
      assign bank_empty[side][lane] = u_node.g_side[side].g_bank[lane].level_q == '0;
    end
  end

  assign node_empty = !u_node.stage_valid[0] && !u_node.stage_valid[1] && (&bank_empty);

  // PROPERTIES
  a_out_ascending :
  assert property (@(posedge clk) !rst_n || !out_valid || ordered(
      out_records, out_lane_valid, out_run_open_q, out_last_key_q
  ));

  a_out_run_end_paired :
  assert property (@(posedge clk) !rst_n || !out_take || !out_run_end || ends_out_q < ends_both);

  // A run that has ended on both sides has left by the time the node is empty
  a_out_run_end_kept :
  assert property (@(posedge clk) !rst_n || !node_empty || ends_out_q == ends_both);

  // Without a flip no parity error is found, and the parity leaves with its record
  logic [SORT_LANES-1:0] out_parity_good;

  for (genvar lane = 0; lane < SORT_LANES; lane++) begin : g_out_parity
    assign out_parity_good[lane] = (^out_records[lane]) == out_parity[lane];
  end

  a_no_parity_error :
  assert property (@(posedge clk) !rst_n || !parity_found);

  a_out_parity :
  assert property (@(posedge clk) !rst_n || !out_valid || (&out_parity_good));

  logic unused_written;
  assign unused_written = written;

endmodule
