// Protocol checks bound into rh_page_decoder.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_page_decoder_checker
  import rh_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          seq_dec_abort,
    input logic                          dec_seq_cmd_ready,
    input logic                          dec_seq_done_valid,
    input logic      [NUM_DEC_PORTS-1:0] dec_rd_cmd_valid,
    input logic      [NUM_DEC_PORTS-1:0] rd_dec_cmd_ready,
    input rd_cmd_t   [NUM_DEC_PORTS-1:0] dec_rd_cmd,
    input logic                          dec_row_valid,
    input logic                          row_dec_ready,
    input row_beat_t                     dec_row_beat
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // ROW STREAM
  // ==========================================================================
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_row_valid && !row_dec_ready && !seq_dec_abort
      |=> seq_dec_abort || (dec_row_valid && $stable(
      dec_row_beat
  )))
  else $error("decoder row beat changed or dropped before it was taken");

  a_row_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_row_valid |-> ((dec_row_beat.lane_valid & (dec_row_beat.lane_valid + 1'b1)) == '0))
  else $error("decoder row lanes are not packed from lane 0");

  a_error_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_row_valid && dec_row_beat.error |-> dec_row_beat.last && (dec_row_beat.lane_valid == '0))
  else $error("decoder error beat without last, or with rows");

  a_empty_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dec_row_valid && (dec_row_beat.lane_valid == '0) |-> dec_row_beat.last)
  else $error("decoder beat with no rows that does not end the stream");

  // ==========================================================================
  // READ COMMANDS
  // ==========================================================================
  for (genvar port = 0; port < NUM_DEC_PORTS; port++) begin : g_port
    a_command_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        dec_rd_cmd_valid[port] && !rd_dec_cmd_ready[port] && !seq_dec_abort
        |=> seq_dec_abort || (dec_rd_cmd_valid[port] && $stable(
        dec_rd_cmd[port]
    )))
    else $error("read command %0d changed before it was taken", port);

    a_command_stream :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        dec_rd_cmd_valid[port]
        |-> (dec_rd_cmd[port].stream == STREAM_W'(STREAM_SIDE_A + port))
            && (dec_rd_cmd[port].lines != '0)
            && (dec_rd_cmd[port].address[LINE_OFFSET_W-1:0] == '0))
    else $error("read command %0d malformed", port);
  end

  // ==========================================================================
  // COMPLETION, ABORT AND RESET
  // ==========================================================================
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dec_seq_done_valid |=> !dec_seq_done_valid)
  else $error("decoder done held for more than one cycle");

  a_abort_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_dec_abort |=> !dec_row_valid && !dec_seq_done_valid && (dec_rd_cmd_valid == '0))
  else $error("decoder still busy in the cycle after abort");

  a_reset_not_ready :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !dec_seq_cmd_ready)
  else $error("decoder takes a command while in reset");

endmodule

bind rh_page_decoder rh_page_decoder_checker u_checker (.*);

/* verilator coverage_on */
