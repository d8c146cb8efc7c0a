// Formal harness of the read drain pick and pipeline, with the reassembly buffer cut out.
module rh_read_drain_formal
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS      = 4,
    parameter  int unsigned SLOT_LINES = 4,
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned LINE_W     = $clog2(SLOT_LINES),
    localparam int unsigned COUNT_W    = LINE_W + 1,
    localparam int unsigned WAIT_W     = SLOT_W + 2,
    localparam int unsigned STAGES     = 3                    // pick to output
) (
    input logic clk,
    input logic reset_request,

    input logic     [SLOTS-1:0]              slot_valid_q,
    input stream_t  [SLOTS-1:0]              slot_stream_q,
    input job_tag_t [SLOTS-1:0]              slot_job_q,
    input logic     [SLOTS-1:0][COUNT_W-1:0] slot_lines_q,
    input logic     [SLOTS-1:0][COUNT_W-1:0] slot_received_q,
    input logic     [SLOTS-1:0][COUNT_W-1:0] slot_drained_q,
    input logic     [SLOTS-1:0]              slot_discard_q,
    input logic     [SLOTS-1:0]              slot_command_last_q,
    input logic     [SLOTS-1:0]              slot_error_q,
    input logic     [SLOTS-1:0][ LINE_W-1:0] slot_error_line_q,
    input logic     [SLOTS-1:0]              slot_stream_head_q,
    input logic     [SLOTS-1:0]              slot_stream_linked_q,
    input logic     [SLOTS-1:0][ SLOT_W-1:0] slot_stream_next_q,
    input logic     [SLOTS-1:0]              slot_ready_q,
    input logic                              abort_valid,
    input job_tag_t                          abort_job,

    input logic                            beat_write,
    input logic        [SLOT_W+LINE_W-1:0] beat_address,
    input line_t                           beat_data,
    input ras_inject_t                     ras_rd_inject,
    input ras_scrub_t                      ras_rd_scrub
);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  logic                    drain_pick;
  logic       [ SLOTS-1:0] drain_grant;
  logic                    drain_free;
  logic                    drain_linked;
  logic       [SLOT_W-1:0] drain_next;
  stream_t                 drain_stream;
  job_tag_t                drain_job;
  logic                    ram_write_ready;
  logic                    rd_unit_data_valid;
  rd_data_t                rd_unit_data;
  logic                    deliver_valid_d3_q;
  logic                    ram_read_valid;
  logic                    rd_seq_corrected_valid;
  job_tag_t                rd_seq_corrected_job;
  ras_event_t              rd_ras_event;
  logic                    rd_ras_inject_taken;
  ras_event_t              rd_ras_scrub_event;

  rh_read_drain #(
      .SLOTS     (SLOTS),
      .SLOT_LINES(SLOT_LINES)
  ) u_drain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slot_valid_q        (slot_valid_q),
      .slot_stream_q       (slot_stream_q),
      .slot_job_q          (slot_job_q),
      .slot_lines_q        (slot_lines_q),
      .slot_received_q     (slot_received_q),
      .slot_drained_q      (slot_drained_q),
      .slot_discard_q      (slot_discard_q),
      .slot_command_last_q (slot_command_last_q),
      .slot_error_q        (slot_error_q),
      .slot_error_line_q   (slot_error_line_q),
      .slot_stream_head_q  (slot_stream_head_q),
      .slot_stream_linked_q(slot_stream_linked_q),
      .slot_stream_next_q  (slot_stream_next_q),
      .slot_ready_q        (slot_ready_q),
      .abort_valid         (abort_valid),
      .abort_job           (abort_job),
      .drain_pick          (drain_pick),
      .drain_grant         (drain_grant),
      .drain_free          (drain_free),
      .drain_linked        (drain_linked),
      .drain_next          (drain_next),
      .drain_stream        (drain_stream),
      .drain_job           (drain_job),
      .beat_write          (beat_write),
      .beat_address        (beat_address),
      .beat_data           (beat_data),
      .ram_write_ready     (ram_write_ready),
      .rd_unit_data_valid  (rd_unit_data_valid),
      .rd_unit_data        (rd_unit_data),
      .deliver_valid_d3_q  (deliver_valid_d3_q),
      .ram_read_valid      (ram_read_valid),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job  (rd_seq_corrected_job),
      .rd_ras_event        (rd_ras_event),
      .ras_rd_inject       (ras_rd_inject),
      .rd_ras_inject_taken (rd_ras_inject_taken),
      .ras_rd_scrub        (ras_rd_scrub),
      .rd_ras_scrub_event  (rd_ras_scrub_event)
  );

  // DISCARDED SLOTS
  // Once every response of a discarded slot is in, the slot table holds it at its stream head
  // until it is freed. It must then leave within one turn of the round robin.
  logic [SLOTS-1:0] discard_waiting;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic              waiting_q;
    logic [WAIT_W-1:0] wait_q;

    assign discard_waiting[slot] = u_drain.drain_request[slot] && slot_discard_q[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        wait_q    <= '0;
      end else begin
        waiting_q <= discard_waiting[slot] && !drain_grant[slot];
        wait_q    <= (discard_waiting[slot] && !drain_grant[slot]) ? wait_q + 1'b1 : '0;
      end
    end

    assume property (@(posedge clk) !rst_n || !waiting_q || discard_waiting[slot]);

    a_drain_bound :
    assert property (@(posedge clk) !rst_n || wait_q < WAIT_W'(SLOTS));

    a_discard_freed :
    assert property (@(posedge clk) !rst_n || !drain_grant[slot] || !slot_discard_q[slot]
        || drain_free);

    // Invariant for the induction: a waiting slot has been passed over by the slots after it
    // in priority, so it waits behind fewer than that.
    a_wait_zero :
    assert property (@(posedge clk) !rst_n || waiting_q || wait_q == '0);
  end

  // ABORT CUT
  // A line of an aborted job that was picked in the last three cycles never leaves.
  logic     [STAGES-1:0] abort_seen_q;
  job_tag_t [STAGES-1:0] abort_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= '0;
      abort_job_q  <= '0;
    end else begin
      abort_seen_q <= {abort_seen_q[STAGES-2:0], abort_valid};
      abort_job_q  <= {abort_job_q[STAGES-2:0], abort_job};
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    a_abort_cut :
    assert property (@(posedge clk) !rst_n || !rd_unit_data_valid
        || rd_unit_data.stream == stream_t'(STREAM_FRONTEND) || !abort_seen_q[stage]
        || abort_job_q[stage] != rd_unit_data.job);
  end

  a_one_grant :
  assert property (@(posedge clk) !rst_n || (drain_grant & (drain_grant - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || (drain_grant & ~u_drain.drain_request) == '0);

endmodule
