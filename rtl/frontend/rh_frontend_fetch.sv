// Stream 0 descriptor and parameter reads, and the parameter buffer.
module rh_frontend_fetch
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring descriptor fetch
    input  logic  [NUM_RINGS-1:0] ring_fetch_request,
    input  addr_t [NUM_RINGS-1:0] ring_fetch_address,
    output logic  [NUM_RINGS-1:0] ring_fetch_grant,
    input  logic  [NUM_RINGS-1:0] ring_flush,
    input  logic  [NUM_RINGS-1:0] ring_stopped,
    input  logic  [NUM_RINGS-1:0] ring_reset,

    // Read engine stream 0
    output logic     fe_rd_cmd_valid,
    input  logic     rd_fe_cmd_ready,
    output rd_cmd_t  fe_rd_cmd,
    input  logic     rd_fe_data_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Stream 0 lines belong to no job, so their job field is not read.
    input  rd_data_t rd_fe_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     rd_fe_data_corrected,
    output logic     fe_rd_ready,

    // Injection into the read queue
    input  ras_inject_t inject,
    output logic        inject_taken,

    // Descriptor lines to the rings
    output logic  desc_return_valid,
    output logic  desc_return_error,
    output logic  desc_return_corrected,
    output ring_t desc_return_ring,

    // Job selection and dispatch
    input logic                     select_fire,
    input ring_t                    arb_pick_ring,
    input fe_job_t [NUM_RINGS-1:0] ring_head,
    input logic                     dispatch_fire,
    input logic                     offer_active,  // the job is offered and must hold still

    // Parameter buffer
    output param_state_e                            pb_state_q,
    output ring_t                                   pb_ring_q,
    output fe_job_t                                 pb_job_q,
    output logic [PARAM_LINES-1:0][AXI_DATA_W-1:0] pb_data_q,
    output addr_t                                   pb_error_address_q,
    output logic                                    pb_drop,
    output logic                                    pb_ready,         // checked, may be offered
    output logic                                    pb_parity_error,

    // Outstanding reads
    output logic                                          cmd_valid_q,
    output logic [$clog2(READ_QUEUE_DEPTH+1)-1:0]         queue_count,
    output logic [                        NUM_RINGS-1:0] param_outstanding_q,

    // Checker visibility
    output logic  cmd_load,
    output logic  param_request,
    output ring_t desc_pick,
    output logic  queue_push_ready,
    output logic  queue_pop_valid,
    output logic  queue_parity_error
);

  // ==========================================================================
  // STREAM 0 ISSUE
  // ==========================================================================
  rd_cmd_t     cmd_q;
  logic        cmd_free;
  logic        param_grant;
  logic        desc_found;
  ring_t       fetch_pointer_q;
  read_entry_t queue_push_entry;
  logic        queue_pop;
  read_entry_t queue_head;
  read_slot_t  queue_push_slot;
  read_slot_t  queue_slot;

  assign cmd_free      = !cmd_valid_q || rd_fe_cmd_ready;
  assign param_request = (pb_state_q == PB_REQUEST) && !pb_drop;

  always_comb begin
    desc_found = 1'b0;
    desc_pick  = fetch_pointer_q;
    for (int offset = 0; offset < NUM_RINGS; offset++) begin
      if (!desc_found && ring_fetch_request[RING_W'(fetch_pointer_q+RING_W'(offset))]) begin
        desc_found = 1'b1;
        desc_pick  = RING_W'(fetch_pointer_q + RING_W'(offset));
      end
    end
  end

  // The parameter read goes first because it is on the path of the next job.
  assign cmd_load    = cmd_free && queue_push_ready && (param_request || desc_found);
  assign param_grant = cmd_load && param_request;

  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_fetch_grant[ring] = cmd_load && !param_request && (desc_pick == RING_W'(ring));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pointer_q <= '0;
    end else if (cmd_load && !param_request) begin
      fetch_pointer_q <= RING_W'(desc_pick + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_free) begin
      cmd_valid_q <= cmd_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      cmd_q.stream <= STREAM_W'(STREAM_FRONTEND);
      cmd_q.job    <= '0;
      cmd_q.chunk  <= '0;
      if (param_request) begin
        cmd_q.address <= pb_job_q.buffer1;
        cmd_q.lines   <= 32'(PARAM_LINES);
      end else begin
        cmd_q.address <= ring_fetch_address[desc_pick];
        cmd_q.lines   <= 32'd1;
      end
    end
  end

  assign fe_rd_cmd_valid       = cmd_valid_q;
  assign fe_rd_cmd             = cmd_q;

  assign queue_push_entry.kind = param_request ? READ_PARAM : READ_DESC;
  assign queue_push_entry.ring = param_request ? pb_ring_q : desc_pick;

  // Destinations are reserved before a command is issued, so lines are always taken.
  assign fe_rd_ready           = 1'b1;

  assign queue_push_slot.head_check = ^queue_push_entry;
  assign queue_push_slot.copy       = queue_push_entry;
  assign queue_push_slot.copy_check = ^queue_push_entry;
  assign queue_push_slot.entry      = queue_push_entry;

  rh_fifo #(
      .WIDTH($bits(read_slot_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_read_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (cmd_load),
      .push_ready  (queue_push_ready),
      .push_data   (queue_push_slot),
      .inject_single(inject.single_bit),
      .inject_double(inject.double_bit),
      .pop_valid   (queue_pop_valid),
      .pop_ready   (queue_pop),
      .pop_data    (queue_slot),
      .count       (queue_count),
      .parity_error(queue_parity_error)
  );

  assign inject_taken = cmd_load && queue_push_ready && (inject.single_bit || inject.double_bit);

  // Every beat of a read goes where the good copy of its entry says
  assign queue_head = ((queue_slot.head_check != ^queue_slot.entry)
                       && (queue_slot.copy_check == ^queue_slot.copy))
                    ? queue_slot.copy : queue_slot.entry;

  // ==========================================================================
  // STREAM 0 RETURN
  // ==========================================================================
  logic                 beat_valid;
  logic                 param_beat;
  logic                 param_beat_live;
  logic                 param_beat_last;
  logic [          1:0] param_stale_q;

  assign beat_valid        = rd_fe_data_valid && (rd_fe_data.stream == STREAM_W'(STREAM_FRONTEND))
                           && queue_pop_valid;
  assign queue_pop = beat_valid && rd_fe_data.last;
  assign desc_return_valid = beat_valid && (queue_head.kind == READ_DESC);
  // A parity error of the queue entry is found as its last beat pops, and
  // poisons that line, so a descriptor line stops its ring and a parameter
  // block line fails its job.
  assign desc_return_error = rd_fe_data.error || rd_fe_data.poison || queue_parity_error;
  assign desc_return_corrected = rd_fe_data_corrected;
  assign desc_return_ring = queue_head.ring;
  assign param_beat = beat_valid && (queue_head.kind == READ_PARAM);
  assign param_beat_live = param_beat && (param_stale_q == '0);
  assign param_beat_last = param_beat && rd_fe_data.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param_outstanding_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (param_grant && (pb_ring_q == RING_W'(ring))) begin
          param_outstanding_q[ring] <= 1'b1;
        end else if (param_beat_last && (queue_head.ring == RING_W'(ring))) begin
          param_outstanding_q[ring] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // PARAMETER BUFFER
  // ==========================================================================
  logic [PARAM_LINE_W-1:0] pb_line_q;
  logic                    pb_parity_fail;  // a damaged line fails the job at the next edge

  // A job whose ring is reset, disabled or stopped leaves the buffer. If its
  // read is still out, the lines that come back are counted off as stale.
  assign pb_drop = (pb_state_q != PB_EMPTY)
                 && (ring_flush[pb_ring_q] || ring_stopped[pb_ring_q] || ring_reset[pb_ring_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param_stale_q <= '0;
    end else begin
      unique case ({
        pb_drop && (pb_state_q == PB_LOADING) && !(param_beat_live && rd_fe_data.last),
        param_beat_last && (param_stale_q != '0)
      })
        2'b10:   param_stale_q <= param_stale_q + 1'b1;
        2'b01:   param_stale_q <= param_stale_q - 1'b1;
        default: param_stale_q <= param_stale_q;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_state_q <= PB_EMPTY;
      pb_ring_q  <= '0;
      pb_line_q  <= '0;
    end else if (pb_drop) begin
      pb_state_q <= PB_EMPTY;
    end else begin
      unique case (pb_state_q)
        PB_EMPTY: begin
          if (select_fire) begin
            pb_ring_q <= arb_pick_ring;
            pb_state_q <= (ring_head[arb_pick_ring].fail_code == CC_PENDING) ? PB_REQUEST : PB_FULL;
          end
        end
        PB_REQUEST: begin
          if (param_grant) begin
            pb_state_q <= PB_LOADING;
            pb_line_q  <= '0;
          end
        end
        PB_LOADING: begin
          if (param_beat_live) begin
            pb_line_q <= pb_line_q + 1'b1;
            if (rd_fe_data.last) begin
              pb_state_q <= PB_FULL;
            end
          end
        end
        PB_FULL: begin
          if (dispatch_fire) begin
            pb_state_q <= PB_EMPTY;
          end
        end
        default: begin
          pb_state_q <= PB_EMPTY;
        end
      endcase
    end
  end

  // A bus error on any line of the block fails the job with that line's address.
  localparam int unsigned LINE_ADDRESS_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic [LINE_ADDRESS_W-1:0] pb_line_address_q;
  logic                      pb_error_beat;
  logic                      pb_corrected_beat;
  logic [LINE_ADDRESS_W-1:0] pb_bad_line_address;  // lowest damaged line

  assign pb_error_beat = param_beat_live && (pb_state_q == PB_LOADING)
                       && (rd_fe_data.error || rd_fe_data.poison || queue_parity_error);
  assign pb_corrected_beat = param_beat_live && (pb_state_q == PB_LOADING)
                           && rd_fe_data_corrected;

  // A corrected line of the block marks the job for FLAGS bit 2
  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_job_q <= ring_head[arb_pick_ring];
    end else begin
      if (pb_error_beat && (pb_job_q.fail_code == CC_PENDING)) begin
        pb_job_q.fail_code <= rd_fe_data.error ? CC_BUS_ERROR : CC_ECC_ERROR;
      end else if (pb_parity_fail) begin
        pb_job_q.fail_code <= CC_ECC_ERROR;
      end
      if (pb_corrected_beat) begin
        pb_job_q.corrected <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (param_grant) begin
      pb_line_address_q <= pb_job_q.buffer1[AXI_ADDR_W-1:LINE_OFFSET_W];
    end else if (param_beat_live && (pb_state_q == PB_LOADING)) begin
      pb_line_address_q <= pb_line_address_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_error_address_q <= ring_head[arb_pick_ring].address;
    end else if (pb_error_beat && (pb_job_q.fail_code == CC_PENDING)) begin
      pb_error_address_q <= {pb_line_address_q, LINE_OFFSET_W'(0)};
    end else if (pb_parity_fail) begin
      pb_error_address_q <= {pb_bad_line_address, LINE_OFFSET_W'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (select_fire) begin
      pb_data_q <= '0;
    end else if (param_beat_live && (pb_state_q == PB_LOADING)) begin
      pb_data_q[pb_line_q] <= rd_fe_data.data;
    end
  end

  // ==========================================================================
  // PARAMETER BUFFER PARITY
  // ==========================================================================
  // A line's parity is taken from the buffer in the cycle after the line is
  // written, and every line is checked from the buffer into a register. The
  // job is offered only after a check of the settled buffer, and the check is
  // not acted on once the offer stands, because an offer must not change.
  logic                    pb_write;
  logic                    pb_fresh_q;
  logic [PARAM_LINE_W-1:0] pb_fresh_line_q;
  logic [ PARAM_LINES-1:0] pb_parity_q;
  logic [ PARAM_LINES-1:0] pb_line_parity;
  logic [ PARAM_LINES-1:0] pb_line_bad_q;
  logic                    pb_checked_q;
  logic                    pb_parity_seen_q;
  logic                    pb_bad_found;
  logic [PARAM_LINE_W-1:0] pb_bad_line;

  assign pb_write = param_beat_live && (pb_state_q == PB_LOADING);

  always_comb begin
    for (int line = 0; line < PARAM_LINES; line++) begin
      pb_line_parity[line] = ^pb_data_q[line];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_fresh_q   <= 1'b0;
      pb_checked_q <= 1'b0;
    end else begin
      pb_fresh_q   <= pb_write && !select_fire;
      pb_checked_q <= !pb_write && !select_fire && !pb_fresh_q;
    end
  end

  always_ff @(posedge clk) begin
    pb_fresh_line_q <= pb_line_q;
    pb_line_bad_q   <= pb_line_parity ^ pb_parity_q;
    if (select_fire) begin
      pb_parity_q <= '0;
    end else if (pb_fresh_q) begin
      pb_parity_q[pb_fresh_line_q] <= pb_line_parity[pb_fresh_line_q];
    end
  end

  // Lowest damaged line
  always_comb begin
    pb_bad_line = '0;
    for (int line = PARAM_LINES - 1; line >= 0; line--) begin
      if (pb_line_bad_q[line]) begin
        pb_bad_line = PARAM_LINE_W'(line);
      end
    end
  end

  assign pb_bad_line_address = pb_job_q.buffer1[AXI_ADDR_W-1:LINE_OFFSET_W]
                             + LINE_ADDRESS_W'(pb_bad_line);
  assign pb_bad_found   = pb_checked_q && (pb_line_bad_q != '0) && (pb_state_q != PB_EMPTY)
                        && !pb_drop && !pb_parity_seen_q && !offer_active;
  assign pb_parity_fail = pb_bad_found && (pb_job_q.fail_code == CC_PENDING) && !pb_error_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_parity_seen_q <= 1'b0;
    end else if (select_fire) begin
      pb_parity_seen_q <= 1'b0;
    end else if (pb_bad_found) begin
      pb_parity_seen_q <= 1'b1;
    end
  end

  assign pb_parity_error = pb_bad_found;
  assign pb_ready        = pb_checked_q && ((pb_line_bad_q == '0) || pb_parity_seen_q);

endmodule
