// Packs one linear output stream into lines and bursts inside its buffer limit.
module rh_write_packer
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned BUFFER_LINES = 64,
    parameter int unsigned BURST_QUEUE_DEPTH = 8,
    localparam int unsigned POINTER_W = $clog2(BUFFER_LINES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic port_open,  // low in reset, the cycle after it, and while a job is registered

    // Job buffers
    input addr_t     [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_base,
    input end_addr_t [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_end,

    // Stream open and bytes
    input  logic      open_valid,
    output logic      open_ready,
    input  wr_open_t  open_request,
    input  logic      bytes_valid,
    output logic      bytes_ready,
    input  wr_bytes_t bytes_beat,
    input  logic      bytes_poison,  // the beat failed its parity on the way here

    input logic                    abort_valid,
    input job_tag_t                abort_job,
    input logic [NUM_JOB_TAGS-1:0] job_aborted,

    // Closed bursts
    output logic      burst_valid,
    input  logic      burst_ready,
    output wr_burst_t burst,
    output logic      burst_push,       // a burst was queued this cycle
    output job_tag_t  burst_push_job,

    // Line buffer reads, in burst order
    input  logic                    read_enable,
    output logic                    read_valid,
    output line_t                   read_data,
    input  logic                    skip_valid,
    input  logic [BURST_LEN_W:0]    skip_lines,

    output logic     overflow_valid,
    output job_tag_t overflow_job,
    output addr_t    overflow_address,
    output logic     stream_active,
    output job_tag_t stream_job,
    output logic     burst_parity_error,  // the burst popped this cycle failed parity
    output logic     burst_job_lost,      // both copies of its job tag failed their parity
    output logic     buffer_uncorrectable,
    output logic     buffer_correctable,
    input  ras_scrub_t scrub,
    output ras_event_t scrub_event
);

  localparam int unsigned HALF_W = 24;  // wide adds and compares are split in two stages

  typedef enum logic [2:0] {
    SETUP_IDLE    = 3'd0,
    SETUP_SUM_LOW = 3'd1,
    SETUP_SELECT  = 3'd2,
    SETUP_COMPARE = 3'd3,
    SETUP_MINIMUM = 3'd4,
    SETUP_LAST_LO = 3'd5,
    SETUP_LAST_HI = 3'd6,
    SETUP_LOAD    = 3'd7
  } setup_e;

  // ==========================================================================
  // STREAM STATE
  // ==========================================================================
  setup_e      setup_q;
  logic        stream_active_q;  // from open until the last token leaves stage 2
  logic        accepting_q;  // bytes are taken for the open stream
  logic        draining_q;  // an aborted stream's bytes are taken and dropped
  job_tag_t    job_q;
  addr_t       start_q;
  logic [63:0] capacity_q;
  logic        abort_hit;
  logic        open_take;
  logic        open_dead;
  logic        open_start;

  // An open of a job aborted in this cycle or before is taken and dropped, so
  // no stream stays active for a job that sends no bytes.
  assign abort_hit  = abort_valid && abort_job == job_q && stream_active_q;
  assign open_take  = open_valid && open_ready;
  assign open_dead  = job_aborted[open_request.job] ||
      (abort_valid && abort_job == open_request.job);
  assign open_start = open_take && !open_dead;

  assign stream_active = stream_active_q;
  assign stream_job    = job_q;

  // ==========================================================================
  // LIMIT SETUP
  // ==========================================================================
  // The stream may write up to the smaller of its own end and the end of the
  // job buffer that holds its start. No buffer, or no capacity, admits nothing.
  logic [HALF_W:0]                 sum_low_q;
  logic [NUM_JOB_BUFFERS-1:0]      base_below_low_q;
  logic [NUM_JOB_BUFFERS-1:0]      base_below_high_q;
  logic [NUM_JOB_BUFFERS-1:0]      base_equal_high_q;
  logic [NUM_JOB_BUFFERS-1:0]      end_above_low_q;
  logic [NUM_JOB_BUFFERS-1:0]      end_above_high_q;
  logic [NUM_JOB_BUFFERS-1:0]      end_equal_high_q;
  end_addr_t                       stream_end_q;
  end_addr_t                       buffer_end_q;
  logic                            admits_nothing_q;
  logic                            stream_below_low_q;
  logic                            stream_below_high_q;
  logic                            stream_equal_high_q;
  end_addr_t                       limit_q;
  logic [HALF_W:0]                 last_low_q;  // borrow in the top bit
  addr_t                           last_byte_q;
  line_addr_t                      limit_line_q;
  logic [LINE_COUNT_W-1:0]         limit_bytes_q;  // bytes of the limit line the stream may write
  logic                            past_limit_q;

  logic                            unused_limit_top;
  logic [NUM_JOB_BUFFERS-1:0]      buffer_holds;
  logic [HALF_W:0]                 sum_high;
  end_addr_t                       buffer_end_pick;
  logic                            buffer_found;

  always_comb begin
    buffer_holds = '0;
    for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
      buffer_holds[buffer] = (base_below_high_q[buffer] ||
                              (base_equal_high_q[buffer] && base_below_low_q[buffer])) &&
          (end_above_high_q[buffer] || (end_equal_high_q[buffer] && end_above_low_q[buffer]));
    end
  end

  always_comb begin
    buffer_end_pick = '0;
    buffer_found    = 1'b0;
    for (int buffer = NUM_JOB_BUFFERS - 1; buffer >= 0; buffer--) begin
      if (buffer_holds[buffer]) begin
        buffer_end_pick = job_buffer_end[job_q][buffer];
        buffer_found    = 1'b1;
      end
    end
  end

  assign sum_high = {1'b0, start_q[AXI_ADDR_W-1:HALF_W]} + capacity_q[AXI_ADDR_W-1:HALF_W] +
      (HALF_W + 1)'(sum_low_q[HALF_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= SETUP_IDLE;
    end else if (abort_hit) begin
      setup_q <= SETUP_IDLE;
    end else if (open_start) begin
      setup_q <= SETUP_SUM_LOW;
    end else if (setup_q == SETUP_LOAD) begin
      setup_q <= SETUP_IDLE;
    end else if (setup_q != SETUP_IDLE) begin
      setup_q <= setup_e'(setup_q + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (open_start) begin
      job_q      <= open_request.job;
      start_q    <= {open_request.address[AXI_ADDR_W-1:LINE_OFFSET_W], {LINE_OFFSET_W{1'b0}}};
      capacity_q <= open_request.capacity;
    end

    // Low halves, and the high compares of the start against each buffer
    if (setup_q == SETUP_SUM_LOW) begin
      sum_low_q <= {1'b0, start_q[HALF_W-1:0]} + {1'b0, capacity_q[HALF_W-1:0]};
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        base_below_low_q[buffer]  <= job_buffer_base[job_q][buffer][HALF_W-1:0] <=
            start_q[HALF_W-1:0];
        base_below_high_q[buffer] <= job_buffer_base[job_q][buffer][AXI_ADDR_W-1:HALF_W] <
            start_q[AXI_ADDR_W-1:HALF_W];
        base_equal_high_q[buffer] <= job_buffer_base[job_q][buffer][AXI_ADDR_W-1:HALF_W] ==
            start_q[AXI_ADDR_W-1:HALF_W];
        end_above_low_q[buffer]   <= job_buffer_end[job_q][buffer][HALF_W-1:0] >
            start_q[HALF_W-1:0];
        end_above_high_q[buffer]  <= job_buffer_end[job_q][buffer][END_W-1:HALF_W] >
            {1'b0, start_q[AXI_ADDR_W-1:HALF_W]};
        end_equal_high_q[buffer]  <= job_buffer_end[job_q][buffer][END_W-1:HALF_W] ==
            {1'b0, start_q[AXI_ADDR_W-1:HALF_W]};
      end
    end

    // Stream end, saturated, and the holding buffer
    if (setup_q == SETUP_SELECT) begin
      if (sum_high[HALF_W] || capacity_q[63:AXI_ADDR_W] != '0) begin
        stream_end_q <= END_W'(1) << AXI_ADDR_W;
      end else begin
        stream_end_q <= {1'b0, sum_high[HALF_W-1:0], sum_low_q[HALF_W-1:0]};
      end
      buffer_end_q     <= buffer_end_pick;
      admits_nothing_q <= !buffer_found || capacity_q == '0;
    end

    if (setup_q == SETUP_COMPARE) begin
      stream_below_low_q  <= stream_end_q[HALF_W-1:0] < buffer_end_q[HALF_W-1:0];
      stream_below_high_q <= stream_end_q[END_W-1:HALF_W] < buffer_end_q[END_W-1:HALF_W];
      stream_equal_high_q <= stream_end_q[END_W-1:HALF_W] == buffer_end_q[END_W-1:HALF_W];
    end

    if (setup_q == SETUP_MINIMUM) begin
      limit_q <= (stream_below_high_q || (stream_equal_high_q && stream_below_low_q)) ?
          stream_end_q : buffer_end_q;
    end

    // Last byte the stream may write, limit minus one
    if (setup_q == SETUP_LAST_LO) begin
      last_low_q <= {1'b0, limit_q[HALF_W-1:0]} - 1'b1;
    end

    if (setup_q == SETUP_LAST_HI) begin
      last_byte_q <= {limit_q[AXI_ADDR_W-1:HALF_W] - (AXI_ADDR_W - HALF_W)'(last_low_q[HALF_W]),
                      last_low_q[HALF_W-1:0]};
    end
  end

  // A limit of exactly 2^48 still gives a last byte below 2^48 after the wrap.
  assign unused_limit_top = limit_q[END_W-1];

  // ==========================================================================
  // STAGE 1: FUNNEL SHIFTER
  // ==========================================================================
  logic                      token_valid_q;
  line_t                     token_data_q;
  logic [LINE_COUNT_W-1:0]   token_bytes_q;
  logic                      token_last_q;
  logic                      token_take;
  logic                      token_free;
  line_t                     partial_q;
  logic                      token_poison_q;  // the token holds bytes of a poisoned beat
  logic                      partial_poison_q;
  logic [LINE_OFFSET_W-1:0]  fill_q;
  logic                      flush_q;  // a last beat left a second line to send
  logic                      beat_take;
  logic [2*AXI_DATA_W-1:0]   shifted;
  line_t                     merged;
  logic [LINE_COUNT_W:0]     fill_sum;
  logic                      fill_full;
  logic                      setup_done;

  assign setup_done = setup_q == SETUP_LOAD;
  assign token_free = !token_valid_q || token_take;

  assign bytes_ready = port_open && (draining_q || (accepting_q && !flush_q && token_free));
  assign beat_take   = bytes_valid && bytes_ready;

  assign shifted   = {{AXI_DATA_W{1'b0}}, bytes_beat.data & strobe_to_bits(
      strobe_below(bytes_beat.count))} << {fill_q, 3'b000};
  assign merged    = partial_q | shifted[AXI_DATA_W-1:0];
  assign fill_sum  = {1'b0, LINE_COUNT_W'(fill_q)} + {1'b0, bytes_beat.count};
  assign fill_full = fill_sum >= (LINE_COUNT_W + 1)'(LINE_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting_q <= 1'b0;
      draining_q  <= 1'b0;
      flush_q     <= 1'b0;
      fill_q      <= '0;
    end else if (abort_hit) begin
      accepting_q <= 1'b0;
      draining_q  <= accepting_q || setup_q != SETUP_IDLE;
      flush_q     <= 1'b0;
      fill_q      <= '0;
    end else begin
      if (open_take) begin
        draining_q <= open_dead;
      end else if (draining_q && beat_take && bytes_beat.last) begin
        draining_q <= 1'b0;
      end

      if (setup_done) begin
        accepting_q <= 1'b1;
      end else if (accepting_q && beat_take && bytes_beat.last) begin
        accepting_q <= 1'b0;
      end

      if (flush_q && token_free) begin
        flush_q <= 1'b0;
        fill_q  <= '0;
      end else if (accepting_q && beat_take) begin
        flush_q <= bytes_beat.last && fill_sum > (LINE_COUNT_W + 1)'(LINE_BYTES);
        fill_q  <= bytes_beat.last && !fill_full ? '0 : fill_sum[LINE_OFFSET_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_q && token_free) begin
      partial_q <= '0;
    end else if (open_start) begin
      partial_q <= '0;
    end else if (accepting_q && beat_take) begin
      if (fill_full) begin
        partial_q <= shifted[2*AXI_DATA_W-1:AXI_DATA_W];
      end else begin
        partial_q <= bytes_beat.last ? '0 : merged;
      end
    end
  end

  // POISON
  // A poisoned beat marks every line that takes one of its bytes. The line is
  // then read out of the buffer as an uncorrectable word.
  logic beat_poison;

  assign beat_poison = bytes_poison && accepting_q && beat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_poison_q <= 1'b0;
    end else if (abort_hit || open_start || (flush_q && token_free)) begin
      partial_poison_q <= 1'b0;
    end else if (accepting_q && beat_take) begin
      if (fill_full) begin
        partial_poison_q <= beat_poison && fill_sum > (LINE_COUNT_W + 1)'(LINE_BYTES);
      end else begin
        partial_poison_q <= !bytes_beat.last && (partial_poison_q || beat_poison);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_q && token_free) begin
      token_poison_q <= partial_poison_q;
    end else if (accepting_q && beat_take) begin
      token_poison_q <= partial_poison_q || beat_poison;
    end
  end

  // A token is a line for stage 2, or a zero-byte token that only ends the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else if (abort_hit) begin
      token_valid_q <= 1'b0;
    end else if (flush_q && token_free) begin
      token_valid_q <= 1'b1;
    end else if (accepting_q && beat_take) begin
      token_valid_q <= fill_full || bytes_beat.last;
    end else if (token_take) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_q && token_free) begin
      token_data_q   <= partial_q;
      token_bytes_q  <= LINE_COUNT_W'(fill_q);
      token_last_q   <= 1'b1;
    end else if (accepting_q && beat_take) begin
      token_data_q <= merged;
      if (fill_full) begin
        token_bytes_q  <= LINE_COUNT_W'(LINE_BYTES);
        token_last_q   <= bytes_beat.last && fill_sum == (LINE_COUNT_W + 1)'(LINE_BYTES);
      end else begin
        token_bytes_q  <= fill_sum[LINE_COUNT_W-1:0];
        token_last_q   <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // STAGE 2: LIMIT CHECK, LINE BUFFER AND BURSTS
  // ==========================================================================
  line_addr_t               line_q;
  logic [POINTER_W-1:0]     write_pointer_q;
  logic [POINTER_W-1:0]     read_pointer_q;
  logic [POINTER_W-1:0]     used;
  logic [BURST_LEN_W:0]     burst_lines_q;
  line_addr_t               burst_line_q;
  logic [BURST_BYTES_W-1:0] burst_bytes_q;
  logic                     burst_queue_ready;
  logic                     at_limit;
  logic                     line_allowed;
  logic                     line_write;
  logic                     line_refused;
  logic                     close_with_line;
  logic                     close_without_line;
  wr_burst_t                burst_push_data;
  logic [BURST_LEN_W:0]     lines_after;

  assign used = write_pointer_q - read_pointer_q;

  // Stage 2 always waits for room for one line and one burst, whether or not
  // the token needs them, to keep the ready path short.
  assign token_take = token_valid_q && !abort_hit && burst_queue_ready &&
      used < POINTER_W'(BUFFER_LINES);

  assign at_limit     = line_q == limit_line_q;
  assign line_allowed = !past_limit_q && (!at_limit || token_bytes_q <= limit_bytes_q);
  assign line_write   = token_take && token_bytes_q != '0 && line_allowed;
  assign line_refused = token_take && token_bytes_q != '0 && !line_allowed;
  assign lines_after  = burst_lines_q + 1'b1;

  assign close_with_line = line_write && (lines_after == (BURST_LEN_W + 1)'(MAX_BURST_BEATS) ||
                                          line_q[LINE_OFFSET_W-1:0] == '1 || token_last_q);
  assign close_without_line = token_take && !line_write && burst_lines_q != '0 &&
      (line_refused || token_last_q);

  always_comb begin
    burst_push_data = '0;
    burst_push_data.job = job_q;
    if (close_with_line) begin
      burst_push_data.line        = (burst_lines_q == '0) ? line_q : burst_line_q;
      burst_push_data.len         = BURST_LEN_W'(burst_lines_q);
      burst_push_data.last_bytes  = token_bytes_q;
      burst_push_data.bytes       = burst_bytes_q + BURST_BYTES_W'(token_bytes_q);
    end else begin
      burst_push_data.line        = burst_line_q;
      burst_push_data.len         = BURST_LEN_W'(burst_lines_q - 1'b1);
      burst_push_data.last_bytes  = LINE_COUNT_W'(LINE_BYTES);
      burst_push_data.bytes       = burst_bytes_q;
    end
  end

  assign burst_push     = close_with_line || close_without_line;
  assign burst_push_job = job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      past_limit_q    <= 1'b0;
      write_pointer_q <= '0;
      burst_lines_q   <= '0;
      burst_bytes_q   <= '0;
    end else if (abort_hit) begin
      // The open burst was never queued, so its lines are simply taken back
      stream_active_q <= 1'b0;
      write_pointer_q <= write_pointer_q - POINTER_W'(burst_lines_q);
      burst_lines_q   <= '0;
      burst_bytes_q   <= '0;
    end else begin
      if (open_start) begin
        stream_active_q <= 1'b1;
      end else if (token_take && token_last_q) begin
        stream_active_q <= 1'b0;
      end

      if (setup_done) begin
        past_limit_q <= admits_nothing_q;
      end else if (token_take && token_bytes_q != '0 && (at_limit || !line_allowed)) begin
        past_limit_q <= 1'b1;
      end

      if (line_write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end

      if (burst_push) begin
        burst_lines_q <= '0;
        burst_bytes_q <= '0;
      end else if (line_write) begin
        burst_lines_q <= lines_after;
        burst_bytes_q <= burst_bytes_q + BURST_BYTES_W'(token_bytes_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_done) begin
      line_q         <= start_q[AXI_ADDR_W-1:LINE_OFFSET_W];
      limit_line_q   <= last_byte_q[AXI_ADDR_W-1:LINE_OFFSET_W];
      limit_bytes_q  <= LINE_COUNT_W'(last_byte_q[LINE_OFFSET_W-1:0]) + 1'b1;
    end else if (token_take && token_bytes_q != '0) begin
      line_q <= line_q + 1'b1;
    end

    if (line_write && burst_lines_q == '0) begin
      burst_line_q <= line_q;
    end
  end

  assign overflow_valid   = line_refused;
  assign overflow_job     = job_q;
  assign overflow_address = {line_q, {LINE_OFFSET_W{1'b0}}};

  assign open_ready = port_open && !stream_active_q && !token_valid_q;

  // ==========================================================================
  // BURST QUEUE AND LINE BUFFER
  // ==========================================================================
  logic [$clog2(BURST_QUEUE_DEPTH + 1)-1:0] burst_count;
  burst_copy_t                     burst_push_copy;
  burst_copy_t                     burst_pop_copy;
  wr_burst_t                       burst_head;
  logic                            burst_head_good;
  logic                            burst_copy_good;
  logic                            inject_taken;
  logic                            read_correctable;
  logic                            read_uncorrectable;

  // An uncorrectable line leaves on the parity path of the engine, which
  // fails the jobs with writes in flight. A corrected line is only counted.
  logic unused_ram;
  assign unused_ram = ^{burst_count, inject_taken};

  // Each entry holds a second copy of its job tag and length, and each copy
  // has a parity bit of its own. One flipped bit leaves a good copy, so the
  // damaged burst is dropped against its own job, frees exactly its own
  // lines, and the parity error fails that job alone.
  assign burst_push_copy = make_burst_copy(burst_push_data.job, burst_push_data.len);

  rh_fifo #(
      .WIDTH ($bits(burst_copy_t) + $bits(wr_burst_t)),
      .DEPTH (BURST_QUEUE_DEPTH)
  ) u_burst_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (burst_push),
      .push_ready   (burst_queue_ready),
      .push_data    ({burst_push_copy, burst_push_data}),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (burst_valid),
      .pop_ready    (burst_ready),
      .pop_data     ({burst_pop_copy, burst_head}),
      .count        (burst_count),
      .parity_error (burst_parity_error)
  );

  assign burst_head_good = burst_pop_copy.head_check == ^{burst_head.job, burst_head.len};
  assign burst_copy_good = burst_pop_copy.check == ^{burst_pop_copy.job, burst_pop_copy.len};

  always_comb begin
    burst = burst_head;
    if (!burst_head_good && burst_copy_good) begin
      burst.job = burst_pop_copy.job;
      burst.len = burst_pop_copy.len;
    end
  end

  assign burst_job_lost = !burst_head_good && !burst_copy_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (skip_valid || read_enable) begin
      read_pointer_q <= read_pointer_q + (skip_valid ? POINTER_W'(skip_lines) : '0) +
          POINTER_W'(read_enable);
    end
  end

  rh_ram_1r1w #(
      .DATA_W (AXI_DATA_W),
      .DEPTH  (BUFFER_LINES),
      .MEMORY (MEM_FIFO)
  ) u_line_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (line_write),
      .write_address      (write_pointer_q[POINTER_W-2:0]),
      .write_data         (token_data_q),
      .inject             ('0),
      .inject_taken       (inject_taken),
      .scrub              (scrub),
      .scrub_event        (scrub_event),
      .read_enable        (read_enable),
      .read_address       (read_pointer_q[POINTER_W-2:0]),
      .read_valid         (read_valid),
      .read_data          (read_data),
      .read_correctable   (read_correctable),
      .read_uncorrectable (read_uncorrectable)
  );

  // POISON FLAGS
  // Each buffer line keeps its poison flag twice, and either copy set poisons
  // the line, so one flipped flag never lets a damaged line pass. The copies
  // are kept apart in synthesis, which would otherwise merge them.
  logic [BUFFER_LINES-1:0] line_poison_q;
  logic [BUFFER_LINES-1:0] line_poison_copy_q;
  logic                    read_poison_s1_q;
  logic                    read_poison_q;

  (* keep *)
  always_ff @(posedge clk) begin
    if (line_write) begin
      line_poison_q[write_pointer_q[POINTER_W-2:0]]      <= token_poison_q;
      line_poison_copy_q[write_pointer_q[POINTER_W-2:0]] <= token_poison_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_poison_s1_q <= line_poison_q[read_pointer_q[POINTER_W-2:0]] ||
          line_poison_copy_q[read_pointer_q[POINTER_W-2:0]];
    end
  end

  always_ff @(posedge clk) begin
    read_poison_q <= read_poison_s1_q;
  end

  assign buffer_uncorrectable = read_valid && (read_uncorrectable || read_poison_q);
  assign buffer_correctable   = read_valid && read_correctable;

endmodule
