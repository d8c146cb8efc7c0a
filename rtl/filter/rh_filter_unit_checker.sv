// Protocol and invariant checks bound into rh_filter_unit.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
module rh_filter_unit_checker
  import rh_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 32
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            seq_filter_abort,
    input logic                                            filter_seq_job_ready,
    input logic                                            filter_seq_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the row counts of the done report and the lane flags of a row beat are checked.
    input unit_done_t                                      filter_seq_done,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                            filter_dec_cmd_valid,
    input logic                                            dec_filter_cmd_ready,
    input dec_cmd_t                                        filter_dec_cmd,
    input logic                                            row_filter_valid,
    input logic                                            filter_row_ready,
    // verilator lint_off UNUSEDSIGNAL
    input row_beat_t                                       row_filter_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [NUM_WR_STREAMS-1:0]                  filter_wr_open_valid,
    input logic      [NUM_WR_STREAMS-1:0]                  wr_filter_open_ready,
    input wr_open_t  [NUM_WR_STREAMS-1:0]                  filter_wr_open,
    input logic      [NUM_WR_STREAMS-1:0]                  filter_wr_valid,
    input logic      [NUM_WR_STREAMS-1:0]                  wr_filter_ready,
    input wr_bytes_t [NUM_WR_STREAMS-1:0]                  filter_wr_bytes,
    input logic                                            filter_wr_line_valid,
    input logic                                            wr_filter_line_ready,
    input wr_line_t                                        filter_wr_line,
    input logic                                            two_keys,
    input logic                                            with_nulls,
    input logic                                            eval_valid,
    // verilator lint_off UNUSEDSIGNAL
    input row_beat_t                                       eval_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [     ROW_LANES-1:0]                  eval_select,
    input logic                                            beat_take,
    input logic                                            last_taken_q,
    input logic      [$clog2(ROW_LANES+1)-1:0]             push_count,
    input logic      [$clog2(BUFFER_DEPTH)-1:0]            write_index_q,
    input logic      [$clog2(BUFFER_DEPTH)-1:0]            read_index_q,
    input logic      [$clog2(BUFFER_DEPTH+1)-1:0]          count_q,
    input logic                                            close_sent_q
);

  localparam int unsigned INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned RECORDS = 0;
  localparam int unsigned NULLS = 1;

  // Lanes that hold rows are packed from lane 0
  function automatic logic packed_lanes(input logic [ROW_LANES-1:0] lanes);
    logic gap;
    logic ok;
    gap = 1'b0;
    ok  = 1'b1;
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      if (lanes[lane] && gap) begin
        ok = 1'b0;
      end
      if (!lanes[lane]) begin
        gap = 1'b1;
      end
    end
    return ok;
  endfunction

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_dec_cmd_valid && !dec_filter_cmd_ready && !seq_filter_abort
      |=> filter_dec_cmd_valid && $stable(
      filter_dec_cmd
  ))
  else $error("filter: decoder command changed or dropped before it was taken");

  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_wr_line_valid && !wr_filter_line_ready && !seq_filter_abort
      |=> filter_wr_line_valid && $stable(
      filter_wr_line
  ))
  else $error("filter: bitmap line changed or dropped before it was taken");

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    a_bytes_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        filter_wr_valid[stream] && !wr_filter_ready[stream] && !seq_filter_abort
        |=> filter_wr_valid[stream] && $stable(
        filter_wr_bytes[stream]
    ))
    else $error("filter: stream %0d bytes changed or dropped before they were taken", stream);

    a_open_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        filter_wr_open_valid[stream] && !wr_filter_open_ready[stream] && !seq_filter_abort
        |=> filter_wr_open_valid[stream] && $stable(
        filter_wr_open[stream]
    ))
    else $error("filter: stream %0d open changed or dropped before it was taken", stream);

    a_bytes_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        filter_wr_valid[stream] |-> filter_wr_bytes[stream].count <= WR_COUNT_W'(LINE_BYTES))
    else $error("filter: stream %0d beat of more than a line", stream);
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        filter_wr_valid,
        filter_wr_open_valid,
        filter_wr_line_valid,
        filter_dec_cmd_valid,
        filter_seq_done_valid,
        filter_row_ready,
        filter_seq_job_ready
      }
  ))
  else $error("filter: a valid or ready is unknown");

  // ==========================================================================
  // LANES
  // ==========================================================================
  a_rows_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_filter_valid && filter_row_ready |-> packed_lanes(
      row_filter_beat.lane_valid
  ))
  else $error("filter: row beat with a gap between its lanes");

  a_select_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_valid |-> (eval_select & ~eval_beat.lane_valid) == '0)
  else $error("filter: a lane with no row was selected");

  a_push_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> push_count == $countones(eval_select))
  else $error("filter: appended count differs from the selected lanes");

  // ==========================================================================
  // COMPACTION BUFFER
  // ==========================================================================
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= BUFFER_DEPTH)
  else $error("filter: compaction buffer holds %0d records", count_q);

  a_buffer_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      INDEX_W'(write_index_q - read_index_q) == INDEX_W'(count_q))
  else $error("filter: compaction buffer pointers disagree with its count");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> int'(count_q) + int'(push_count) <= BUFFER_DEPTH)
  else $error("filter: beat taken into a full compaction buffer");

  a_no_beat_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_taken_q |-> !beat_take)
  else $error("filter: beat taken after the side's last one");

  // ==========================================================================
  // OUTPUT ORDER
  // ==========================================================================
  // Only the side's last stream beat may hold fewer records than a full beat.
  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_wr_valid[RECORDS] && !filter_wr_bytes[RECORDS].last && !last_taken_q
      |-> filter_wr_bytes[RECORDS].count ==
          (two_keys ? WR_COUNT_W'(2 * RECORD2_BYTES) : WR_COUNT_W'(4 * RECORD1_BYTES)))
  else $error("filter: partial record beat before the side ended");

  a_record_multiple :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_wr_valid[RECORDS] && !filter_wr_bytes[RECORDS].last |->
      (filter_wr_bytes[RECORDS].count != '0) &&
      (two_keys ? (int'(filter_wr_bytes[RECORDS].count) % RECORD2_BYTES == 0) :
                  (int'(filter_wr_bytes[RECORDS].count) % RECORD1_BYTES == 0)))
  else $error("filter: record beat of %0d bytes", filter_wr_bytes[RECORDS].count);

  a_nulls_follow_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      with_nulls && filter_wr_valid[NULLS] && filter_wr_valid[RECORDS] &&
      !filter_wr_bytes[RECORDS].last |->
      (two_keys ? int'(filter_wr_bytes[NULLS].count) * RECORD2_BYTES :
                  int'(filter_wr_bytes[NULLS].count) * RECORD1_BYTES) ==
      int'(filter_wr_bytes[RECORDS].count))
  else $error("filter: null bytes and records disagree in one beat");

  a_nulls_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) !with_nulls |-> !filter_wr_valid[NULLS])
  else $error("filter: null array written with no null output");

  a_last_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_wr_valid[RECORDS] && filter_wr_bytes[RECORDS].last |->
      filter_wr_bytes[RECORDS].count == '0)
  else $error("filter: closing beat carries bytes");

  a_nothing_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_sent_q |-> (filter_wr_valid == '0) || filter_wr_bytes[RECORDS].last)
  else $error("filter: record beat after the streams were closed");

  // ==========================================================================
  // DONE AND ABORT
  // ==========================================================================
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_seq_done_valid |=> !filter_seq_done_valid)
  else $error("filter: done held for more than one cycle");

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_seq_done_valid |-> (filter_wr_valid == '0) && !filter_wr_line_valid && (count_q == '0))
  else $error("filter: done sent with output still to hand over");

  a_done_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_seq_done_valid |-> filter_seq_done.rows_out <= filter_seq_done.rows_in)
  else $error("filter: more rows out than in");

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_filter_abort |=> filter_seq_job_ready && (filter_wr_valid == '0) &&
                           !filter_dec_cmd_valid && !filter_seq_done_valid && (count_q == '0))
  else $error("filter: still active the cycle after an abort");

endmodule

bind rh_filter_unit rh_filter_unit_checker #(.BUFFER_DEPTH(BUFFER_DEPTH)) u_checker (.*);
