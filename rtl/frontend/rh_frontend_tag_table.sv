// Job tag table with the address guards handed to the rings.
module rh_frontend_tag_table
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_RINGS-1:0] ring_reset,
    input logic [NUM_RINGS-1:0] own_ring_reset,  // ring resets without the soft reset's

    // Dispatch from the parameter buffer
    input logic         dispatch_fire,
    input job_tag_t     offer_tag_q,
    input ring_t        pb_ring_q,
    input param_state_e pb_state_q,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that the tag keeps are read.
    input fe_job_t      pb_job_q,
    // verilator lint_on UNUSEDSIGNAL

    // Completion and status write-back
    input logic      seq_fe_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ring and silent flag of a done are read by the status path.
    input job_done_t seq_fe_done,
    // verilator lint_on UNUSEDSIGNAL
    input logic      done_silent,
    input logic      status_drop,
    input logic      status_issue,
    input job_tag_t  status_head,
    input logic      ack_status,
    input job_tag_t  ack_tag,

    // Table contents
    output tag_control_t                    tag_q        [NUM_JOB_TAGS],
    output tag_data_t                       tag_data_q   [NUM_JOB_TAGS],
    output logic         [NUM_JOB_TAGS-1:0] tag_valid,
    output logic         [NUM_JOB_TAGS-1:0] tag_running,
    output logic         [NUM_JOB_TAGS-1:0] tag_quiet_now,
    output logic         [NUM_JOB_TAGS-1:0] tag_own_quiet_now,
    output logic                            running_valid,
    output ring_t                           running_ring,
    output job_tag_t                        running_tag,
    output addr_t        [  TAG_GUARDS-1:0] guard_address,
    output logic         [  TAG_GUARDS-1:0] guard_valid,
    output logic         [NUM_JOB_TAGS-1:0] tag_checked,  // the check below is of the settled word
    output logic         [NUM_JOB_TAGS-1:0] tag_damaged
);

  // ==========================================================================
  // TAG SUMMARY
  // ==========================================================================
  always_comb begin
    running_valid = 1'b0;
    running_ring  = '0;
    running_tag   = '0;
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      tag_valid[tag]     = tag_q[tag].valid;
      tag_running[tag]   = tag_q[tag].valid && (tag_q[tag].state == TAG_RUNNING);
      tag_quiet_now[tag] = tag_q[tag].quiet || ring_reset[tag_q[tag].ring];
      tag_own_quiet_now[tag] = tag_q[tag].own_quiet || own_ring_reset[tag_q[tag].ring];
      if (tag_running[tag]) begin
        running_valid = 1'b1;
        running_ring  = tag_q[tag].ring;
        running_tag   = JOB_TAG_W'(tag);
      end
    end
  end

  // ==========================================================================
  // TAG TABLE UPDATE
  // ==========================================================================
  for (genvar tag = 0; tag < NUM_JOB_TAGS; tag++) begin : g_tag
    logic dispatch_here;
    logic done_here;
    logic drop_here;
    logic issue_here;
    logic ack_here;

    assign dispatch_here = dispatch_fire && (offer_tag_q == JOB_TAG_W'(tag));
    assign done_here     = seq_fe_done_valid && (seq_fe_done.job == JOB_TAG_W'(tag));
    assign drop_here     = status_drop && (status_head == JOB_TAG_W'(tag));
    assign issue_here    = status_issue && (status_head == JOB_TAG_W'(tag));
    assign ack_here      = ack_status && (ack_tag == JOB_TAG_W'(tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q[tag].valid <= 1'b0;
        tag_q[tag].state <= TAG_RUNNING;
        tag_q[tag].quiet <= 1'b0;
        tag_q[tag].own_quiet <= 1'b0;
        tag_q[tag].ring  <= '0;
      end else if (dispatch_here) begin
        tag_q[tag].valid <= 1'b1;
        tag_q[tag].state <= TAG_RUNNING;
        tag_q[tag].quiet <= ring_reset[pb_ring_q];
        tag_q[tag].own_quiet <= own_ring_reset[pb_ring_q];
        tag_q[tag].ring  <= pb_ring_q;
      end else if ((done_here && done_silent) || drop_here || ack_here) begin
        tag_q[tag].valid <= 1'b0;
      end else begin
        if (done_here) begin
          tag_q[tag].state <= TAG_DONE;
        end else if (issue_here) begin
          tag_q[tag].state <= TAG_WRITING;
        end
        if (tag_q[tag].valid && ring_reset[tag_q[tag].ring]) begin
          tag_q[tag].quiet <= 1'b1;
        end
        if (tag_q[tag].valid && own_ring_reset[tag_q[tag].ring]) begin
          tag_q[tag].own_quiet <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (dispatch_here) begin
        tag_data_q[tag].address       <= pb_job_q.address;
        tag_data_q[tag].ioc           <= pb_job_q.ioc;
        tag_data_q[tag].release_table <= (pb_job_q.opcode == OP_PROBE) && pb_job_q.release_table;
      end
      if (done_here) begin
        tag_data_q[tag].code          <= seq_fe_done.code;
        tag_data_q[tag].flags         <= seq_fe_done.flags;
        tag_data_q[tag].detail        <= seq_fe_done.detail;
        tag_data_q[tag].rows_in       <= seq_fe_done.rows_in;
        tag_data_q[tag].rows_out      <= seq_fe_done.rows_out;
        tag_data_q[tag].error_address <= seq_fe_done.error_address;
      end
    end
  end

  // ==========================================================================
  // STATUS WORD PARITY
  // ==========================================================================
  // The fields written at dispatch and those written at completion each have
  // a parity bit. Each is taken from the word in the cycle after its write,
  // off the sequencer's done path, and the check is registered.
  logic [NUM_JOB_TAGS-1:0] start_parity;
  logic [NUM_JOB_TAGS-1:0] end_parity;
  logic [NUM_JOB_TAGS-1:0] start_parity_q;
  logic [NUM_JOB_TAGS-1:0] end_parity_q;
  logic [NUM_JOB_TAGS-1:0] start_fresh_q;
  logic [NUM_JOB_TAGS-1:0] end_fresh_q;
  logic [NUM_JOB_TAGS-1:0] tag_write;
  logic [NUM_JOB_TAGS-1:0] tag_damaged_q;
  logic [NUM_JOB_TAGS-1:0] tag_checked_q;

  always_comb begin
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      start_parity[tag] = ^{tag_data_q[tag].address, tag_data_q[tag].ioc,
                            tag_data_q[tag].release_table};
      end_parity[tag]   = ^{tag_data_q[tag].code, tag_data_q[tag].flags, tag_data_q[tag].detail,
                            tag_data_q[tag].rows_in, tag_data_q[tag].rows_out,
                            tag_data_q[tag].error_address};
      tag_write[tag]    = (dispatch_fire && (offer_tag_q == JOB_TAG_W'(tag)))
                        || (seq_fe_done_valid && (seq_fe_done.job == JOB_TAG_W'(tag)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_fresh_q <= '0;
      end_fresh_q   <= '0;
      tag_checked_q <= '0;
    end else begin
      for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
        start_fresh_q[tag] <= dispatch_fire && (offer_tag_q == JOB_TAG_W'(tag));
        end_fresh_q[tag]   <= seq_fe_done_valid && (seq_fe_done.job == JOB_TAG_W'(tag));
      end
      tag_checked_q <= ~tag_write & ~start_fresh_q & ~end_fresh_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      if (start_fresh_q[tag]) begin
        start_parity_q[tag] <= start_parity[tag];
      end
      if (end_fresh_q[tag]) begin
        end_parity_q[tag] <= end_parity[tag];
      end
    end
    tag_damaged_q <= (start_parity ^ start_parity_q) | (end_parity ^ end_parity_q);
  end

  assign tag_checked = tag_checked_q;
  assign tag_damaged = tag_damaged_q;

  always_comb begin
    for (int tag = 0; tag < NUM_JOB_TAGS; tag++) begin
      guard_address[tag] = tag_data_q[tag].address;
      guard_valid[tag]   = tag_q[tag].valid;
    end
    guard_address[NUM_JOB_TAGS] = pb_job_q.address;
    guard_valid[NUM_JOB_TAGS]   = pb_state_q != PB_EMPTY;
  end

endmodule
