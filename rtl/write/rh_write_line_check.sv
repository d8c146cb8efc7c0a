// Checks single-line data writes against their job buffers and queues them.
module rh_write_line_check
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic port_open,

    input addr_t     [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_base,
    input end_addr_t [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_end,

    input  logic     line_valid,
    output logic     line_ready,
    input  wr_line_t line_in,

    input logic                    abort_valid,
    input job_tag_t                abort_job,
    input logic [NUM_JOB_TAGS-1:0] job_aborted,

    // Checked lines
    output logic        queue_valid,
    input  logic        queue_ready,
    output line_entry_t queue_entry,
    output logic        queue_push,  // a line was checked this cycle
    output job_tag_t    queue_push_job,

    output logic                    refused_valid,
    output job_tag_t                refused_job,
    output addr_t                   refused_address,
    output logic [NUM_JOB_TAGS-1:0] check_busy,  // jobs with a line in the check stages
    output logic                    parity_error,  // the granted line or its check failed parity
    output logic                    queue_job_lost  // both copies of the head job tag are bad
);

  localparam int unsigned HALF_W = 24;
  localparam int unsigned STAGES = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Only the owner and address of a line pass through the check stages. The
  // line itself waits in the queue, and its head leaves once its check is in.
  typedef struct packed {
    job_tag_t job;
    addr_t    address;
  } check_line_t;

  typedef struct packed {
    logic                    drop;
    logic [LINE_COUNT_W-1:0] bytes;
  } check_result_t;

  logic              push_ready;
  logic              line_take;
  logic              line_dead;
  logic              line_push;
  logic [STAGES-1:0] stage_valid;

  // A line of a job aborted in this cycle or before is taken and dropped, so
  // it is neither counted nor written.
  assign line_ready = port_open && push_ready;
  assign line_take  = line_valid && line_ready;
  assign line_dead  = job_aborted[line_in.job] || (abort_valid && abort_job == line_in.job);
  assign line_push  = line_take && !line_dead;

  // ==========================================================================
  // STAGE 1: STROBE EDGES AND BYTE COUNT
  // ==========================================================================
  check_line_t              line_s1_q;
  logic [LINE_OFFSET_W-1:0] first_s1_q;
  logic [LINE_OFFSET_W-1:0] last_s1_q;
  logic [ LINE_COUNT_W-1:0] bytes_s1_q;
  logic [LINE_OFFSET_W-1:0] first_lane;
  logic [LINE_OFFSET_W-1:0] last_lane;
  logic [ LINE_COUNT_W-1:0] strobe_count;

  always_comb begin
    first_lane   = '0;
    last_lane    = '0;
    strobe_count = '0;
    for (int lane = AXI_STRB_W - 1; lane >= 0; lane--) begin
      if (line_in.strobe[lane]) begin
        first_lane = LINE_OFFSET_W'(lane);
      end
    end
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      if (line_in.strobe[lane]) begin
        last_lane = LINE_OFFSET_W'(lane);
      end
      strobe_count = strobe_count + LINE_COUNT_W'(line_in.strobe[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], line_push};
    end
  end

  always_ff @(posedge clk) begin
    if (line_push) begin
      line_s1_q.job     <= line_in.job;
      line_s1_q.address <= line_in.address;
      first_s1_q        <= first_lane;
      last_s1_q         <= last_lane;
      bytes_s1_q        <= strobe_count;
    end
  end

  // ==========================================================================
  // STAGE 2: HALF COMPARES AGAINST EACH BUFFER
  // ==========================================================================
  check_line_t                line_s2_q;
  logic [ LINE_COUNT_W-1:0]   bytes_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_below_low_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_below_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_equal_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_above_low_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_above_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_equal_high_s2_q;
  addr_t                      first_byte;
  addr_t                      last_byte;

  assign first_byte = {line_s1_q.address[AXI_ADDR_W-1:LINE_OFFSET_W], first_s1_q};
  assign last_byte  = {line_s1_q.address[AXI_ADDR_W-1:LINE_OFFSET_W], last_s1_q};
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      line_s2_q  <= line_s1_q;
      bytes_s2_q <= bytes_s1_q;
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        base_below_low_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][HALF_W-1:0] <= first_byte[HALF_W-1:0];
        base_below_high_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][AXI_ADDR_W-1:HALF_W] <
            first_byte[AXI_ADDR_W-1:HALF_W];
        base_equal_high_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][AXI_ADDR_W-1:HALF_W] ==
            first_byte[AXI_ADDR_W-1:HALF_W];
        end_above_low_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][HALF_W-1:0] > last_byte[HALF_W-1:0];
        end_above_high_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][END_W-1:HALF_W] >
            {1'b0, last_byte[AXI_ADDR_W-1:HALF_W]};
        end_equal_high_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][END_W-1:HALF_W] ==
            {1'b0, last_byte[AXI_ADDR_W-1:HALF_W]};
      end
    end
  end

  // ==========================================================================
  // STAGE 3: DECISION
  // ==========================================================================
  check_line_t               line_s3_q;
  logic [LINE_COUNT_W-1:0]   bytes_s3_q;
  logic                      inside_s3_q;
  logic [NUM_JOB_BUFFERS-1:0] buffer_inside;

  always_comb begin
    for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
      buffer_inside[buffer] = (base_below_high_s2_q[buffer] ||
                        (base_equal_high_s2_q[buffer] && base_below_low_s2_q[buffer])) &&
          (end_above_high_s2_q[buffer] ||
           (end_equal_high_s2_q[buffer] && end_above_low_s2_q[buffer]));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      line_s3_q   <= line_s2_q;
      bytes_s3_q  <= bytes_s2_q;
      inside_s3_q <= |buffer_inside;
    end
  end

  assign queue_push      = stage_valid[2];
  assign queue_push_job  = line_s3_q.job;
  assign refused_valid   = stage_valid[2] && !inside_s3_q && bytes_s3_q != '0;
  assign refused_job     = line_s3_q.job;
  assign refused_address = line_s3_q.address;

  always_comb begin
    check_busy = '0;
    if (stage_valid[0]) begin
      check_busy[line_s1_q.job] = 1'b1;
    end
    if (stage_valid[1]) begin
      check_busy[line_s2_q.job] = 1'b1;
    end
    if (stage_valid[2]) begin
      check_busy[line_s3_q.job] = 1'b1;
    end
  end

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  job_copy_t                         push_copy;
  job_copy_t                         pop_copy;
  wr_line_t                          queue_head;
  logic                              line_valid_head;
  logic          [QUEUE_COUNT_W-1:0] queue_count;
  logic                              line_parity_error;
  check_result_t                     push_result;
  check_result_t                     pop_result;
  logic                              result_valid;
  logic                              result_push_ready;
  logic          [QUEUE_COUNT_W-1:0] result_count;
  logic                              result_parity_error;
  logic                              head_good;
  logic                              queue_pop;
  logic                              unused_queue;

  assign push_copy = make_job_copy(line_in.job);

  rh_fifo #(
      .WIDTH ($bits(job_copy_t) + $bits(wr_line_t)),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (line_push),
      .push_ready   (push_ready),
      .push_data    ({push_copy, line_in}),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (line_valid_head),
      .pop_ready    (queue_pop),
      .pop_data     ({pop_copy, queue_head}),
      .count        (queue_count),
      .parity_error (line_parity_error)
  );

  // Each queued line has its check result pushed three cycles after it, so
  // the result queue can never be full. A line outside the job's buffers is
  // dropped as overflow, and one with no strobe quietly.
  assign push_result.drop  = !inside_s3_q || bytes_s3_q == '0;
  assign push_result.bytes = bytes_s3_q;

  rh_fifo #(
      .WIDTH($bits(check_result_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_result_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (stage_valid[2]),
      .push_ready   (result_push_ready),
      .push_data    (push_result),
      .inject_single(1'b0),
      .inject_double(1'b0),
      .pop_valid    (result_valid),
      .pop_ready    (queue_pop),
      .pop_data     (pop_result),
      .count        (result_count),
      .parity_error (result_parity_error)
  );

  assign unused_queue = ^{queue_count, result_count, result_push_ready};

  // A line whose own job field fails its parity takes the job from the copy
  line_entry_t head_entry;

  assign head_good = pop_copy.head_check == ^queue_head.job;

  always_comb begin
    head_entry.line  = queue_head;
    head_entry.bytes = pop_result.bytes;
    head_entry.drop  = pop_result.drop;
    if (!head_good && copy_good(pop_copy.job, pop_copy.check)) begin
      head_entry.line.job = pop_copy.job;
    end
  end

  // ==========================================================================
  // OUTPUT STAGE
  // ==========================================================================
  // The head and its parity result are registered before the grant, so the
  // parity tree of the queue head stays off the issue path. The error is
  // reported when the line is granted, as it would be at a pop.
  logic        stage_valid_q;
  line_entry_t stage_entry_q;
  logic        stage_damaged_q;
  logic        stage_lost_q;

  assign queue_pop = line_valid_head && result_valid && (!stage_valid_q || queue_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q   <= 1'b0;
      stage_damaged_q <= 1'b0;
      stage_lost_q    <= 1'b0;
    end else if (queue_pop) begin
      stage_valid_q   <= 1'b1;
      stage_damaged_q <= line_parity_error || result_parity_error;
      stage_lost_q    <= !head_good && !copy_good(pop_copy.job, pop_copy.check);
    end else if (queue_ready) begin
      stage_valid_q   <= 1'b0;
      stage_damaged_q <= 1'b0;
      stage_lost_q    <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      stage_entry_q <= head_entry;
    end
  end

  assign queue_valid    = stage_valid_q;
  assign queue_entry    = stage_entry_q;
  assign parity_error   = stage_damaged_q && queue_ready;
  assign queue_job_lost = stage_lost_q;

endmodule
