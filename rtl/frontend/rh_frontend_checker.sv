// Protocol and ownership assertions of the job front end, bound to rh_job_frontend.
/* verilator lint_off SYNCASYNCNET */
// Whole structs come in by port for the bind, and only some fields are checked.
/* verilator lint_off UNUSEDSIGNAL */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_frontend_checker
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic local_rst_n,

    input logic     fe_rd_cmd_valid,
    input logic     rd_fe_cmd_ready,
    input rd_cmd_t  fe_rd_cmd,
    input logic     rd_fe_data_valid,
    input rd_data_t rd_fe_data,
    input logic     queue_pop_valid,
    input logic     queue_push_ready,
    input logic     queue_parity_error,
    input logic     status_parity_error,
    input logic     fe_ras_inject_taken,

    input logic     fe_wr_line_valid,
    input logic     wr_fe_line_ready,
    input wr_line_t fe_wr_line,

    input logic          fe_seq_job_valid,
    input logic          seq_fe_job_ready,
    input job_dispatch_t fe_seq_job,
    input logic          pb_drop,
    input logic          seq_fe_done_valid,
    input job_done_t     seq_fe_done,

    input logic                   cmd_load,
    input logic                   param_request,
    input ring_t                  desc_pick,
    input addr_t [ NUM_RINGS-1:0] ring_fetch_address,
    input addr_t [TAG_GUARDS-1:0] guard_address,
    input logic  [TAG_GUARDS-1:0] guard_valid,

    input tag_control_t                    tag_q      [NUM_JOB_TAGS],
    input tag_data_t                       tag_data_q [NUM_JOB_TAGS],
    input logic         [NUM_JOB_TAGS-1:0] tag_running,

    input logic                    wr_fe_ack_valid,
    input wr_ack_t                 wr_fe_ack,
    input logic    [NUM_RINGS-1:0] status_busy_q,

    input logic  take_table,
    input logic  release_reset,
    input logic  soft_active,
    input logic  table_held_q,
    input ring_t table_owner_q,
    input ring_t pb_ring_q,

    input logic fe_soft_reset,
    input logic drained
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // HANDSHAKES
  // ==========================================================================
  rh_handshake_checker #(
      .WIDTH($bits(rd_cmd_t))
  ) u_rd_cmd_handshake (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .valid  (fe_rd_cmd_valid),
      .ready  (rd_fe_cmd_ready),
      .payload(fe_rd_cmd)
  );

  rh_handshake_checker #(
      .WIDTH($bits(wr_line_t))
  ) u_wr_line_handshake (
      .clk    (clk),
      .rst_n  (local_rst_n),
      .valid  (fe_wr_line_valid),
      .ready  (wr_fe_line_ready),
      .payload(fe_wr_line)
  );

  // The offer is withdrawn only when its ring drops the job.
  a_job_held :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      fe_seq_job_valid && !seq_fe_job_ready && !pb_drop |=> fe_seq_job_valid)
  else $error("frontend: job offer withdrawn without a drop");

  // The offer is copied in the first cycle of its stall, so the wide job is not sampled
  logic          offer_stalled_q;
  job_dispatch_t offer_q;
  logic          offer_changed;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      offer_stalled_q <= 1'b0;
    end else begin
      offer_stalled_q <= fe_seq_job_valid && !seq_fe_job_ready && !pb_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_seq_job_valid && !seq_fe_job_ready && !pb_drop && !offer_stalled_q) begin
      offer_q <= fe_seq_job;
    end
  end

  always_comb begin
    offer_changed = 1'b0;
    if (offer_stalled_q) begin
      offer_changed = (fe_seq_job != offer_q);
    end
  end

  a_job_stable :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      offer_stalled_q |-> !offer_changed)
  else $error("frontend: job offer changed while stalled");

  // ==========================================================================
  // STREAM 0 QUEUE
  // ==========================================================================
  a_queue_room :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen) queue_push_ready)
  else $error("frontend: stream 0 queue full, more reads out than destinations");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      rd_fe_data_valid && (rd_fe_data.stream == STREAM_W'(STREAM_FRONTEND)) |-> queue_pop_valid)
  else $error("frontend: stream 0 line with no read outstanding");

  // A bench that flips queue bits on purpose turns these two off, and so does
  // a flip armed through INJECT once a queue has taken it.
  bit   parity_injected;
  logic inject_seen_q;

  initial parity_injected = $test$plusargs("inject_parity");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
    end else if (fe_ras_inject_taken) begin
      inject_seen_q <= 1'b1;
    end
  end

  a_queue_parity :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen || parity_injected || inject_seen_q)
      !queue_parity_error)
  else $error("frontend: parity error in the stream 0 queue");

  a_status_parity :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen || parity_injected || inject_seen_q)
      !status_parity_error)
  else $error("frontend: parity error in the status queue");

  // ==========================================================================
  // DESCRIPTOR OWNERSHIP
  // ==========================================================================
  // A descriptor read never targets a job that runs, waits for its status
  // response or sits in the parameter buffer.
  logic fetch_hits_guard;

  always_comb begin
    fetch_hits_guard = 1'b0;
    for (int guard = 0; guard < TAG_GUARDS; guard++) begin
      if (guard_valid[guard] && (guard_address[guard] == ring_fetch_address[desc_pick])) begin
        fetch_hits_guard = 1'b1;
      end
    end
  end

  a_fetch_guarded :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      cmd_load && !param_request |-> !fetch_hits_guard)
  else $error("frontend: descriptor read of an address in use");

  logic address_twice;

  always_comb begin
    address_twice = 1'b0;
    for (int first = 0; first < NUM_JOB_TAGS; first++) begin
      for (int second = first + 1; second < NUM_JOB_TAGS; second++) begin
        if (tag_q[first].valid && tag_q[second].valid
            && (tag_data_q[first].address == tag_data_q[second].address)) begin
          address_twice = 1'b1;
        end
      end
    end
  end

  a_address_once :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen) !address_twice)
  else $error("frontend: two live jobs share a descriptor address");

  a_one_running :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen) $onehot0(tag_running))
  else $error("frontend: more than one job running");

  a_done_running :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      seq_fe_done_valid |-> tag_running[seq_fe_done.job]
                            && (tag_q[seq_fe_done.job].ring == seq_fe_done.ring))
  else $error("frontend: done for a job that is not running");

  a_status_line_owned :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      fe_wr_line_valid |-> (fe_wr_line.kind == WR_KIND_STATUS)
                           && (fe_wr_line.strobe == DESC_STATUS_STRB))
  else $error("frontend: status line with the wrong kind or strobe");

  a_ack_expected :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      wr_fe_ack_valid && (wr_fe_ack.kind == WR_KIND_STATUS) |-> status_busy_q[wr_fe_ack.ring])
  else $error("frontend: status response for a ring with no status write out");

  // ==========================================================================
  // TABLE AND SOFT RESET
  // ==========================================================================
  a_table_exclusive :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      take_table |-> !table_held_q || (table_owner_q == pb_ring_q))
  else $error("frontend: BUILD with NEW dispatched while another ring holds the table");

  a_take_kept :
  assert property (@(posedge clk) disable iff (!local_rst_n || !reset_seen)
      take_table && !release_reset && !soft_active
      |=> table_held_q && (table_owner_q == $past(
      pb_ring_q
  )))
  else $error("frontend: BUILD with NEW dispatched and its ring does not hold the table");

  // ==========================================================================
  // DESCRIPTOR OWNERSHIP
  // ==========================================================================
  // Stream 0 lines are matched to their read commands in order, and every status write must
  // answer an earlier read of its descriptor with OWN set. A soft reset leaves the lines of
  // given-up reads out, and the front end's own reset at its end forgets those reads.
  typedef struct {
    addr_t       address;
    logic [31:0] lines;
  } read_command_t;

  read_command_t read_commands[     $];
  int unsigned   line_offset;
  int unsigned   owned_reads  [addr_t];
  int unsigned   owned_now;
  logic          status_write;

  assign status_write = fe_wr_line_valid && wr_fe_line_ready && (fe_wr_line.kind == WR_KIND_STATUS);

  always_comb begin
    owned_now = 0;
    if (status_write && owned_reads.exists(fe_wr_line.address)) begin
      owned_now = owned_reads[fe_wr_line.address];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_commands.delete();
      owned_reads.delete();
      line_offset <= 0;
    end else begin
      if (!local_rst_n) begin
        read_commands.delete();
        line_offset <= 0;
      end
      if (fe_rd_cmd_valid && rd_fe_cmd_ready) begin
        read_commands.push_back('{address: fe_rd_cmd.address, lines: fe_rd_cmd.lines});
      end
      if (rd_fe_data_valid && (rd_fe_data.stream == STREAM_W'(STREAM_FRONTEND))
          && (read_commands.size() != 0)) begin
        if (rd_fe_data.data[31] && !rd_fe_data.error && !rd_fe_data.poison) begin
          owned_reads[read_commands[0].address+addr_t'(line_offset*LINE_BYTES)]++;
        end
        if (line_offset + 1 == read_commands[0].lines) begin
          void'(read_commands.pop_front());
          line_offset <= 0;
        end else begin
          line_offset <= line_offset + 1;
        end
      end
      if (status_write && (owned_now == 1)) begin
        owned_reads.delete(fe_wr_line.address);
      end else if (status_write && (owned_now != 0)) begin
        owned_reads[fe_wr_line.address]--;
      end
    end
  end

  a_status_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) status_write |-> owned_now != 0)
  else $error("frontend: status write to %h, which was not read with OWN set", fe_wr_line.address);

  a_soft_pulse_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      fe_soft_reset
  ) |=> fe_soft_reset)
  else $error("frontend: soft reset pulse shorter than two cycles");

  a_soft_pulse_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      fe_soft_reset
  ) |-> $past(
      drained
  ))
  else $error("frontend: soft reset pulse with work outstanding");

endmodule

bind rh_job_frontend rh_frontend_checker u_frontend_checker (.*);

/* verilator coverage_on */
