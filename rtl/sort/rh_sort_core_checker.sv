// Stream assertions of the bitonic network, the merge nodes and the merge tree.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_sort_core_checker
  import rh_pkg::*;
#(
    parameter int unsigned INPUTS        = 1,
    parameter bit          INPUT_ORDERED = 1'b1,  // outputs ascend while the inputs do
    parameter bit          ORDER_FLAGGED = 1'b0   // order_error follows an unordered input
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       flush,
    input logic                                       order_error,
    input logic      [    INPUTS-1:0]                 in_valid,
    input logic      [    INPUTS-1:0]                 in_ready,
    input sort_rec_t [    INPUTS-1:0][SORT_LANES-1:0] in_records,
    input logic      [    INPUTS-1:0][SORT_LANES-1:0] in_lane_valid,
    input logic      [    INPUTS-1:0]                 in_end,
    input logic                                       out_valid,
    input logic                                       out_ready,
    input sort_rec_t [SORT_LANES-1:0]                 out_records,
    input logic      [SORT_LANES-1:0]                 out_lane_valid,
    input logic                                       out_end
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int unsigned LANES = SORT_LANES;

  typedef struct packed {
    sort_rec_t [LANES-1:0] records;
    logic [LANES-1:0]      lane_valid;
    logic                  run_end;
  } beat_t;

  function automatic logic lanes_packed(input logic [LANES-1:0] lane_valid);
    lanes_packed = ((lane_valid & (lane_valid + 1'b1)) == '0);
  endfunction

  // Ascending within the beat, and from the last key of the open run
  function automatic logic beat_ordered(input sort_rec_t [LANES-1:0] records,
                                        input logic [LANES-1:0] lane_valid, input logic run_open,
                                        input sort_key_t last_key);
    beat_ordered = 1'b1;
    for (int position = 0; position < LANES; position++) begin
      if (lane_valid[position]) begin
        if (position == 0) begin
          if (run_open && (records[position].key < last_key)) begin
            beat_ordered = 1'b0;
          end
        end else if (records[position].key < records[position-1].key) begin
          beat_ordered = 1'b0;
        end
      end
    end
  endfunction

  function automatic sort_key_t beat_last_key(input sort_rec_t [LANES-1:0] records,
                                              input logic [LANES-1:0] lane_valid,
                                              input sort_key_t last_key);
    beat_last_key = last_key;
    for (int position = 0; position < LANES; position++) begin
      if (lane_valid[position]) begin
        beat_last_key = records[position].key;
      end
    end
  endfunction

  // ==========================================================================
  // INPUT STREAMS
  // ==========================================================================
  // An input that is not ascending is legal, as a run read back from a damaged
  // buffer is. It relaxes the output order until the next flush.
  logic [INPUTS-1:0] wrong_take;
  logic              disordered_q;
  // Stalled beats are compared with a registered copy rather than through
  // $stable, which Verilator evaluates wrongly inside generate loops. The copy
  // is taken in the first cycle of a stall only, and every later cycle of the
  // stall is compared with it.
  for (genvar stream = 0; stream < INPUTS; stream++) begin : g_input
    beat_t beat;
    beat_t beat_q;
    logic  stalled_q;

    assign beat = '{
            records: in_records[stream],
            lane_valid: in_lane_valid[stream],
            run_end: in_end[stream]
        };

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= in_valid[stream] && !in_ready[stream] && !flush;
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid[stream] && !in_ready[stream] && !stalled_q) begin
        beat_q <= beat;
      end
    end

    a_in_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
        in_valid[stream]
    ))
    else $error("sort core: input %0d valid is unknown", stream);

    a_in_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stalled_q |-> in_valid[stream] || flush)
    else $error("sort core: input %0d valid dropped before ready", stream);

    // The wide compare runs only in a stall, and the assertion samples one bit
    logic beat_changed;

    always_comb begin
      beat_changed = 1'b0;
      if (stalled_q) begin
        beat_changed = (beat != beat_q);
      end
    end

    a_in_beat_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        stalled_q |-> !beat_changed || flush)
    else $error("sort core: input %0d beat changed while stalled", stream);

    a_in_lanes_packed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid[stream] |-> lanes_packed(
        in_lane_valid[stream]
    ))
    else $error("sort core: input %0d lanes not packed from lane 0", stream);

    a_in_full_before_end :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        in_valid[stream] && !in_end[stream] |-> &in_lane_valid[stream])
    else $error("sort core: input %0d beat short of four records before the end", stream);

    if (!INPUT_ORDERED) begin : g_unordered
      assign wrong_take[stream] = 1'b0;
    end else begin : g_ordered
      logic      run_open_q;
      sort_key_t last_key_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          run_open_q <= 1'b0;
          last_key_q <= '0;
        end else if (flush) begin
          run_open_q <= 1'b0;
        end else if (in_valid[stream] && in_ready[stream]) begin
          run_open_q <= !in_end[stream];
          last_key_q <= beat_last_key(in_records[stream], in_lane_valid[stream], last_key_q);
        end
      end

      always_comb begin
        wrong_take[stream] = 1'b0;
        if (in_valid[stream] && in_ready[stream]) begin
          wrong_take[stream] =
              !beat_ordered(in_records[stream], in_lane_valid[stream], run_open_q, last_key_q);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disordered_q <= 1'b0;
    end else if (flush) begin
      disordered_q <= 1'b0;
    end else if (|wrong_take) begin
      disordered_q <= 1'b1;
    end
  end

  // ORDER FLAG
  // Raised two cycles after the unordered beat is taken, and never otherwise
  if (ORDER_FLAGGED) begin : g_flagged
    logic [1:0] wrong_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wrong_q <= '0;
      end else if (flush) begin
        wrong_q <= '0;
      end else begin
        wrong_q <= {wrong_q[0], |wrong_take};
      end
    end

    a_order_flagged :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush) wrong_q[1] |-> order_error)
    else $error("sort core: unordered input taken and no order error raised");

    a_order_cause :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush) order_error && !$past(
        order_error
    ) |-> wrong_q[1])
    else $error("sort core: order error raised without an unordered input");
  end else begin : g_not_flagged
    logic unused_order_error;
    assign unused_order_error = order_error;
  end

  // ==========================================================================
  // OUTPUT STREAM
  // ==========================================================================
  beat_t     out_beat;
  logic      out_take;
  logic      out_run_open_q;
  sort_key_t out_last_key_q;

  assign out_beat = '{records: out_records, lane_valid: out_lane_valid, run_end: out_end};
  assign out_take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_run_open_q <= 1'b0;
      out_last_key_q <= '0;
    end else if (flush) begin
      out_run_open_q <= 1'b0;
    end else if (out_take) begin
      out_run_open_q <= !out_end;
      out_last_key_q <= beat_last_key(out_records, out_lane_valid, out_last_key_q);
    end
  end

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(out_valid))
  else $error("sort core: output valid is unknown");

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && !out_ready && !flush |=> out_valid || flush)
  else $error("sort core: output valid dropped before ready");

  logic  out_stalled_q;
  beat_t out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stalled_q <= 1'b0;
    end else begin
      out_stalled_q <= out_valid && !out_ready && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && !out_ready && !out_stalled_q) begin
      out_beat_q <= out_beat;
    end
  end

  // The wide compare and the order check run only when there is a beat, and the
  // assertions sample one bit each
  logic out_changed;
  logic out_unordered;

  always_comb begin
    out_changed = 1'b0;
    if (out_stalled_q) begin
      out_changed = (out_beat != out_beat_q);
    end
  end

  always_comb begin
    out_unordered = 1'b0;
    if (out_valid) begin
      out_unordered = !beat_ordered(out_records, out_lane_valid, out_run_open_q, out_last_key_q);
    end
  end

  a_out_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_stalled_q |-> !out_changed || flush)
  else $error("sort core: output beat changed while stalled");

  a_out_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> !$isunknown(
      {out_lane_valid, out_end}
  ))
  else $error("sort core: output lane valid or end is unknown");

  a_out_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> lanes_packed(
      out_lane_valid
  ))
  else $error("sort core: output lanes not packed from lane 0");

  a_out_full_before_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_end |-> &out_lane_valid)
  else $error("sort core: output beat short of four records before the end");

  a_out_empty_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && (out_lane_valid == '0) |-> !out_run_open_q)
  else $error("sort core: empty output beat inside a run");

  a_out_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || disordered_q)
      out_valid |-> !out_unordered)
  else $error("sort core: output run not ascending");

endmodule

bind rh_sort_bitonic rh_sort_core_checker #(
    .INPUTS       (1),
    .INPUT_ORDERED(1'b0)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .order_error   (1'b0),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_records    (in_records),
    .in_lane_valid (in_lane_valid),
    .in_end        (in_group_end),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_records   (out_records),
    .out_lane_valid(out_lane_valid),
    .out_end       (out_group_end)
);

bind rh_sort_merge_node rh_sort_core_checker #(
    .INPUTS       (2),
    .INPUT_ORDERED(1'b1)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .order_error   (1'b0),
    .in_valid      ({right_valid, left_valid}),
    .in_ready      ({right_ready, left_ready}),
    .in_records    ({right_records, left_records}),
    .in_lane_valid ({right_lane_valid, left_lane_valid}),
    .in_end        ({right_run_end, left_run_end}),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_records   (out_records),
    .out_lane_valid(out_lane_valid),
    .out_end       (out_run_end)
);

bind rh_sort_merge_tree rh_sort_core_checker #(
    .INPUTS       (NUM_LEAVES),
    .INPUT_ORDERED(1'b1),
    .ORDER_FLAGGED(1'b1)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .order_error   (order_error),
    .in_valid      (leaf_valid),
    .in_ready      (leaf_ready),
    .in_records    (leaf_records),
    .in_lane_valid (leaf_lane_valid),
    .in_end        (leaf_run_end),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_records   (out_records),
    .out_lane_valid(out_lane_valid),
    .out_end       (out_run_end)
);

/* verilator coverage_on */
