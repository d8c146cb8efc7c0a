// Drain pick, reassembly buffer and in-order data delivery of the read engine.
module rh_read_drain
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS      = 32,
    parameter  int unsigned SLOT_LINES = 32,
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned LINE_W     = $clog2(SLOT_LINES),
    localparam int unsigned COUNT_W    = LINE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Slot table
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

    input logic     [SLOTS-1:0] slot_ready_q,  // the slot's consumer was ready
    input logic                 abort_valid,
    input job_tag_t             abort_job,

    // Drained line
    output logic                  drain_pick,
    output logic     [ SLOTS-1:0] drain_grant,
    output logic                  drain_free,
    output logic                  drain_linked,
    output logic     [SLOT_W-1:0] drain_next,
    output stream_t               drain_stream,
    output job_tag_t              drain_job,

    // Beat writes into the buffer
    input  logic                      beat_write,
    input  logic  [SLOT_W+LINE_W-1:0] beat_address,
    input  line_t                     beat_data,
    output logic                      ram_write_ready,

    // Stream data
    output logic     rd_unit_data_valid,
    output rd_data_t rd_unit_data,
    output logic     rd_unit_data_corrected,  // the line had a corrected error
    output logic     deliver_valid_d3_q,
    output logic     ram_read_valid,

    // Corrected lines of jobs
    output logic     rd_seq_corrected_valid,
    output job_tag_t rd_seq_corrected_job,

    // RAS
    output ras_event_t  rd_ras_event,
    input  ras_inject_t ras_rd_inject,
    output logic        rd_ras_inject_taken,
    input  ras_scrub_t  ras_rd_scrub,
    output ras_event_t  rd_ras_scrub_event
);

  localparam int unsigned BUFFER_LINES = SLOTS * SLOT_LINES;
  localparam int unsigned BUFFER_ADDR_W = SLOT_W + LINE_W;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BUFFER_ADDR_W-1:0] buffer_address_t;

  typedef struct packed {
    stream_t         stream;
    job_tag_t        job;
    buffer_address_t address;
    logic            last;
    logic            error;
  } drain_line_t;

  // ==========================================================================
  // DRAIN PICK
  // ==========================================================================
  logic  [ SLOTS-1:0] drain_request;
  slot_t              drain_slot;
  logic  [LINE_W-1:0] drain_line;
  logic               drain_drop;
  logic               drain_final;
  logic               drain_last;
  logic               drain_error;

  // A discarded slot leaves its list whole once its last beat is in, without
  // waiting for its consumer. Consumer ready is taken a cycle late, which the
  // drain skid of the consumers covers.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_drain_request
    logic has_line;
    logic complete;
    assign has_line = (slot_received_q[slot] != slot_drained_q[slot]);
    assign complete = (slot_received_q[slot] == slot_lines_q[slot]);
    assign drain_request[slot] = slot_valid_q[slot] && slot_stream_head_q[slot] &&
        (slot_discard_q[slot] ? complete : (has_line && slot_ready_q[slot]));
  end

  rh_read_arbiter #(
      .REQUESTS(SLOTS)
  ) u_drain_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(drain_request),
      .advance(1'b1),
      .grant  (drain_grant)
  );

  assign drain_pick = (drain_grant != '0);

  always_comb begin
    drain_slot   = '0;
    drain_line   = '0;
    drain_drop   = 1'b0;
    drain_final  = 1'b0;
    drain_linked = 1'b0;
    drain_next   = '0;
    drain_stream = '0;
    drain_job    = '0;
    drain_last   = 1'b0;
    drain_error  = 1'b0;
    // The grant is one-hot, so its fields are selected by AND-OR
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic grant;
      logic ends;
      grant = drain_grant[slot];
      ends = (slot_drained_q[slot] + count_t'(1) == slot_lines_q[slot]);
      drain_slot = drain_slot | ({SLOT_W{grant}} & slot_t'(slot));
      drain_line = drain_line | ({LINE_W{grant}} & slot_drained_q[slot][LINE_W-1:0]);
      drain_drop = drain_drop | (grant & slot_discard_q[slot]);
      drain_final = drain_final | (grant & (slot_discard_q[slot] || ends));
      drain_linked = drain_linked | (grant & slot_stream_linked_q[slot]);
      drain_next = drain_next | ({SLOT_W{grant}} & slot_stream_next_q[slot]);
      drain_stream = drain_stream | ({STREAM_W{grant}} & slot_stream_q[slot]);
      drain_job = drain_job | ({JOB_TAG_W{grant}} & slot_job_q[slot]);
      drain_last = drain_last | (grant & slot_command_last_q[slot] && ends);
      drain_error = drain_error | (grant & slot_error_q[slot] &&
          (slot_drained_q[slot] >= count_t'(slot_error_line_q[slot])));
    end
  end

  assign drain_free = drain_pick && drain_final;

  // ==========================================================================
  // DRAIN PIPELINE
  // ==========================================================================
  logic        deliver_valid_d1_q;
  logic        deliver_valid_d2_q;
  logic        read_issued_d2_q;
  drain_line_t line_d1_q;
  drain_line_t line_d2_q;
  drain_line_t line_d3_q;
  drain_line_t drain_line_info;

  assign drain_line_info = '{
          stream: drain_stream,
          job: drain_job,
          address: {drain_slot, drain_line},
          last: drain_last,
          error: drain_error
      };

  // Stream 0 lines belong to no job and are never cut by an abort.
  function automatic logic aborted(stream_t stream, job_tag_t job);
    return abort_valid && (stream != stream_t'(STREAM_FRONTEND)) && (abort_job == job);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_valid_d1_q <= 1'b0;
      deliver_valid_d2_q <= 1'b0;
      deliver_valid_d3_q <= 1'b0;
      read_issued_d2_q   <= 1'b0;
    end else begin
      deliver_valid_d1_q <= drain_pick && !drain_drop && !aborted(drain_stream, drain_job);
      deliver_valid_d2_q <= deliver_valid_d1_q && !aborted(line_d1_q.stream, line_d1_q.job);
      deliver_valid_d3_q <= deliver_valid_d2_q && !aborted(line_d2_q.stream, line_d2_q.job);
      read_issued_d2_q   <= deliver_valid_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_pick) begin
      line_d1_q <= drain_line_info;
    end
    if (deliver_valid_d1_q) begin
      line_d2_q <= line_d1_q;
    end
    if (read_issued_d2_q) begin
      line_d3_q <= line_d2_q;
    end
  end

  // ==========================================================================
  // REASSEMBLY BUFFER
  // ==========================================================================
  line_t ram_read_data;
  logic  ram_read_correctable;
  logic  ram_read_uncorrectable;

  // One-read one-write macros take a beat and a drained line in every cycle,
  // so the buffer needs no banks or write skid and never holds off a beat.
  rh_ram_1r1w #(
      .DATA_W(AXI_DATA_W),
      .DEPTH (BUFFER_LINES),
      .MEMORY(MEM_REASSEMBLY)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (beat_write),
      .write_address     (beat_address),
      .write_data        (beat_data),
      .inject            (ras_rd_inject),
      .inject_taken      (rd_ras_inject_taken),
      .scrub             (ras_rd_scrub),
      .scrub_event       (rd_ras_scrub_event),
      .read_enable       (deliver_valid_d1_q),
      .read_address      (line_d1_q.address),
      .read_valid        (ram_read_valid),
      .read_data         (ram_read_data),
      .read_correctable  (ram_read_correctable),
      .read_uncorrectable(ram_read_uncorrectable)
  );

  assign ram_write_ready = 1'b1;

  // ==========================================================================
  // DATA OUTPUT
  // ==========================================================================
  assign rd_unit_data_valid  = deliver_valid_d3_q;
  assign rd_unit_data.stream = line_d3_q.stream;
  assign rd_unit_data.job    = line_d3_q.job;
  assign rd_unit_data.data   = ram_read_data;
  assign rd_unit_data.last   = line_d3_q.last;
  assign rd_unit_data.error  = line_d3_q.error;
  assign rd_unit_data.poison = ram_read_uncorrectable;
  assign rd_unit_data_corrected = ram_read_correctable;

  // CORRECTED LINES
  // Front end lines carry no job, so their corrected mark goes with the line
  // to the front end instead.
  logic     corrected_valid_q;
  job_tag_t corrected_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_valid_q <= 1'b0;
    end else begin
      corrected_valid_q <= deliver_valid_d3_q && ram_read_correctable
                         && (line_d3_q.stream != stream_t'(STREAM_FRONTEND));
    end
  end

  always_ff @(posedge clk) begin
    if (deliver_valid_d3_q) begin
      corrected_job_q <= line_d3_q.job;
    end
  end

  assign rd_seq_corrected_valid = corrected_valid_q;
  assign rd_seq_corrected_job   = corrected_job_q;

  // RAS EVENT
  ras_event_t ras_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_event_q <= '0;
    end else begin
      ras_event_q.valid <= ram_read_valid && (ram_read_correctable || ram_read_uncorrectable);
      if (ram_read_valid) begin
        ras_event_q.kind    <= ram_read_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
        ras_event_q.unit    <= UNIT_READ;
        ras_event_q.memory  <= MEM_REASSEMBLY;
        ras_event_q.address <= 24'(line_d3_q.address);
      end
    end
  end

  assign rd_ras_event = ras_event_q;

endmodule
