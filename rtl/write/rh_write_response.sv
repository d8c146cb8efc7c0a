// Write response intake, outstanding-write tracking and ring busy flags.
module rh_write_response
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned TRACK_DEPTH = 64,
    parameter int unsigned RING_TRACK_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic alive,
    input logic hold,           // soft reset requested or running
    input logic soft_answered,  // from the cycle after the soft reset's answer

    // AXI4 write response
    input  logic          m_axi_bvalid,
    output logic          m_axi_bready,
    input  axi_id_t       m_axi_bid,
    input  logic    [1:0] m_axi_bresp,

    // Registered response
    output logic    b_valid,
    output axi_id_t b_id,

    // Data write tracking per job
    input  logic       [NUM_JOB_TAGS-1:0] track_push,
    output logic       [NUM_JOB_TAGS-1:0] track_ready,
    input  line_addr_t                    track_line,
    output logic       [NUM_JOB_TAGS-1:0] track_valid,
    output logic       [NUM_JOB_TAGS-1:0] track_pop,

    // Answered data writes with their lines, two cycles after the pop
    output logic                          answer_valid,
    output job_tag_t                      answer_job,
    output logic                          answer_error,
    output line_addr_t                    answer_line,
    output logic       [NUM_JOB_TAGS-1:0] answer_busy,        // a pop of the job is in the read
    output logic       [NUM_JOB_TAGS-1:0] track_parity_error, // with answer_valid

    // Status and MSI tracking
    input  logic  status_track_push,
    output logic  status_track_ready,
    output logic  status_track_valid,
    output logic  status_track_parity_error,
    input  logic  msi_track_push,
    output logic  msi_track_ready,
    output logic  msi_track_valid,
    output logic  msi_track_parity_error,
    input  ring_t track_ring,
    input  logic  track_poisoned,   // the line was replaced after a parity error
    input  logic  [NUM_RINGS-1:0] status_damaged,  // a W entry of the ring's status line
    input  logic  [NUM_RINGS-1:0] msi_damaged,
    output logic  ring_track_lost,  // both ring copies of a popped entry are bad

    // Status and MSI lines accepted from the units
    input logic  status_accept,
    input ring_t status_accept_ring,
    input logic  msi_accept,
    input ring_t msi_accept_ring,

    // Lines dropped unwritten, answered as failed writes
    input  logic  status_drop_valid,
    output logic  status_drop_ready,
    input  ring_t status_drop_ring,
    input  logic  msi_drop_valid,
    output logic  msi_drop_ready,
    input  ring_t msi_drop_ring,

    output logic                    wr_fe_ack_valid,
    output wr_ack_t                 wr_fe_ack,
    output logic                    wr_fe_ack_poisoned,
    output logic                    wr_irq_ack_valid,
    output wr_ack_t                 wr_irq_ack,
    output logic    [NUM_RINGS-1:0] wr_fe_ring_busy
);

  localparam axi_id_t STATUS_ID = axi_id_t'(NUM_JOB_TAGS);
  localparam axi_id_t MSI_ID = axi_id_t'(NUM_JOB_TAGS + 1);
  localparam int unsigned RING_COUNT_W = 4;

  typedef struct packed {
    ring_copy_t copy;
    logic       poisoned;
    ring_t      ring;
  } ring_track_t;

  function automatic logic ring_lost(input ring_copy_t copy, input ring_t ring);
    return copy.head_check != ^ring && copy.check != ^copy.ring;
  endfunction

  function automatic ring_t recover_ring(input ring_copy_t copy, input ring_t ring);
    return (copy.head_check != ^ring && copy.check == ^copy.ring) ? copy.ring : ring;
  endfunction

  logic                                   b_valid_q;
  axi_id_t                                b_id_q;
  logic                                   b_error_q;
  logic                                   b_soft_late_q;
  ring_t                                  status_track_head;
  ring_t                                  msi_track_head;
  logic                                   status_track_poisoned;
  logic                                   msi_track_poisoned;
  logic                                   status_track_lost;
  logic                                   msi_track_lost;
  logic                                   status_b;
  logic                                   msi_b;

  assign m_axi_bready = alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q     <= 1'b0;
      b_id_q        <= '0;
      b_error_q     <= 1'b0;
      b_soft_late_q <= 1'b0;
    end else begin
      b_valid_q     <= m_axi_bvalid && m_axi_bready;
      b_id_q        <= m_axi_bid;
      b_error_q     <= m_axi_bresp[1];
      b_soft_late_q <= soft_answered;
    end
  end

  // ==========================================================================
  // DATA WRITE TRACKING
  // ==========================================================================
  // The first line of every outstanding data write is kept so that a bad B
  // can name its burst. One RAM holds a region of TRACK_DEPTH words per job,
  // and each region is a FIFO in B order, since B keeps order within an ID.
  localparam int unsigned SLOT_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned TRACK_WORDS = NUM_JOB_TAGS * TRACK_DEPTH;
  localparam int unsigned TRACK_WORD_W = 64;

  // The slot pointers wrap by overflow
  if (TRACK_DEPTH != (1 << SLOT_W)) begin : g_bad_depth
    $error("rh_write_response: TRACK_DEPTH must be a power of two");
  end

  logic                                      push_valid_q;
  job_tag_t                                  push_job_q;
  line_addr_t                                push_line_q;
  job_tag_t                                  push_job;
  logic       [NUM_JOB_TAGS-1:0][SLOT_W-1:0] write_slot_q;
  logic       [NUM_JOB_TAGS-1:0][SLOT_W-1:0] read_slot_q;
  job_tag_t                                  pop_job;
  logic                                      pop_any;

  assign pop_job = b_id_q[JOB_TAG_W-1:0];
  assign pop_any = track_pop != '0;

  always_comb begin
    push_job = '0;
    for (int job = 0; job < NUM_JOB_TAGS; job++) begin
      if (track_push[job]) begin
        push_job = job_tag_t'(job);
      end
    end
  end

  // The grant settles late in the cycle, so its line is written to the RAM a
  // cycle later. Its B cannot come back before that write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= track_push != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_push != '0) begin
      push_job_q  <= push_job;
      push_line_q <= track_line;
    end
  end

  for (genvar job = 0; job < NUM_JOB_TAGS; job++) begin : g_track
    logic [TRACK_COUNT_W-1:0] count_q;
    logic                     full_q;

    assign track_pop[job] = b_valid_q && b_id_q == axi_id_t'(job);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        full_q  <= 1'b0;
      end else if (track_push[job] != track_pop[job]) begin
        count_q <= track_push[job] ? count_q + 1'b1 : count_q - 1'b1;
        full_q  <= track_push[job] && count_q == TRACK_COUNT_W'(TRACK_DEPTH - 1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_slot_q[job] <= '0;
        read_slot_q[job]  <= '0;
      end else begin
        if (push_valid_q && push_job_q == job_tag_t'(job)) begin
          write_slot_q[job] <= write_slot_q[job] + 1'b1;
        end
        if (track_pop[job]) begin
          read_slot_q[job] <= read_slot_q[job] + 1'b1;
        end
      end
    end

    assign track_ready[job] = !full_q;
    assign track_valid[job] = count_q != '0;
  end

  logic                          track_read_valid;
  logic       [TRACK_WORD_W-1:0] track_read_word;
  logic                          track_read_corrected;
  logic                          track_read_uncorrectable;
  logic                          unused_track_inject;
  ras_event_t                    unused_track_scrub;

  // Scrubbing is left off because a word lives only from its write address
  // to its response.
  rh_ram_1r1w #(
      .DATA_W(TRACK_WORD_W),
      .DEPTH (TRACK_WORDS),
      .MEMORY(MEM_FIFO),
      .SCRUB (1'b0)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (push_valid_q),
      .write_address     ({push_job_q, write_slot_q[push_job_q]}),
      .write_data        (TRACK_WORD_W'(push_line_q)),
      .inject            ('0),
      .inject_taken      (unused_track_inject),
      .scrub             ('0),
      .scrub_event       (unused_track_scrub),
      .read_enable       (pop_any),
      .read_address      ({pop_job, read_slot_q[pop_job]}),
      .read_valid        (track_read_valid),
      .read_data         (track_read_word),
      .read_correctable  (track_read_corrected),
      .read_uncorrectable(track_read_uncorrectable)
  );

  // The pop's job and response follow the two-cycle read
  logic     pop_s1_q;
  job_tag_t job_s1_q;
  logic     error_s1_q;
  job_tag_t job_s2_q;
  logic     error_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_s1_q <= 1'b0;
    end else begin
      pop_s1_q <= pop_any;
    end
  end

  always_ff @(posedge clk) begin
    job_s1_q   <= pop_job;
    error_s1_q <= b_error_q;
    job_s2_q   <= job_s1_q;
    error_s2_q <= error_s1_q;
  end

  assign answer_valid = track_read_valid;
  assign answer_job   = job_s2_q;
  assign answer_error = error_s2_q;
  assign answer_line  = track_read_word[LINE_ADDR_W-1:0];

  // Every flip found in a tracking word fails the word's job as a parity error
  // does in the other job queues, whether or not the code corrected it.
  always_comb begin
    answer_busy        = '0;
    track_parity_error = '0;
    if (pop_s1_q) begin
      answer_busy[job_s1_q] = 1'b1;
    end
    if (track_read_valid) begin
      answer_busy[job_s2_q]        = 1'b1;
      track_parity_error[job_s2_q] = track_read_corrected || track_read_uncorrectable;
    end
  end

  assign status_b = b_valid_q && b_id_q == STATUS_ID;
  assign msi_b    = b_valid_q && b_id_q == MSI_ID;

  logic [$clog2(RING_TRACK_DEPTH + 1)-1:0] status_track_count;
  logic [$clog2(RING_TRACK_DEPTH + 1)-1:0] msi_track_count;
  ring_track_t                             track_push_entry;
  ring_track_t                             status_track_entry;
  ring_track_t                             msi_track_entry;

  // Each entry keeps a second copy of its ring, so an ack goes to its own
  // ring after one flipped bit and reports the error there.
  assign track_push_entry.copy     = make_ring_copy(track_ring);
  assign track_push_entry.poisoned = track_poisoned;
  assign track_push_entry.ring     = track_ring;

  rh_fifo #(
      .WIDTH ($bits(ring_track_t)),
      .DEPTH (RING_TRACK_DEPTH)
  ) u_status_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (status_track_push),
      .push_ready   (status_track_ready),
      .push_data    (track_push_entry),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (status_track_valid),
      .pop_ready    (status_b),
      .pop_data     (status_track_entry),
      .count        (status_track_count),
      .parity_error (status_track_parity_error)
  );

  rh_fifo #(
      .WIDTH ($bits(ring_track_t)),
      .DEPTH (RING_TRACK_DEPTH)
  ) u_msi_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (msi_track_push),
      .push_ready   (msi_track_ready),
      .push_data    (track_push_entry),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (msi_track_valid),
      .pop_ready    (msi_b),
      .pop_data     (msi_track_entry),
      .count        (msi_track_count),
      .parity_error (msi_track_parity_error)
  );

  always_comb begin
    status_track_head = recover_ring(status_track_entry.copy, status_track_entry.ring);
    msi_track_head    = recover_ring(msi_track_entry.copy, msi_track_entry.ring);
  end

  assign status_track_poisoned = status_track_entry.poisoned || status_track_parity_error;
  assign msi_track_poisoned    = msi_track_entry.poisoned || msi_track_parity_error;
  assign status_track_lost     = status_track_parity_error && ring_lost(status_track_entry.copy,
                                                                status_track_entry.ring);
  assign msi_track_lost        = msi_track_parity_error && ring_lost(msi_track_entry.copy,
                                                             msi_track_entry.ring);
  assign ring_track_lost       = status_track_lost || msi_track_lost;

  // DAMAGED W ENTRIES
  // A mark is taken by the next ack of its ring and kind. That can be the ack
  // of an older line of the ring, which raises the same ERROR flag.
  logic [NUM_RINGS-1:0] status_mark_q;
  logic [NUM_RINGS-1:0] msi_mark_q;
  logic                 status_marked;
  logic                 msi_marked;

  assign status_marked = status_mark_q[status_track_head];
  assign msi_marked    = msi_mark_q[msi_track_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_mark_q <= '0;
      msi_mark_q    <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (status_damaged[ring]) begin
          status_mark_q[ring] <= 1'b1;
        end else if (status_b && status_track_head == ring_t'(ring)) begin
          status_mark_q[ring] <= 1'b0;
        end
        if (msi_damaged[ring]) begin
          msi_mark_q[ring] <= 1'b1;
        end else if (msi_b && msi_track_head == ring_t'(ring)) begin
          msi_mark_q[ring] <= 1'b0;
        end
      end
    end
  end

  // ACKS
  // A dropped line is answered in a cycle with no B of its kind. A response
  // after a soft reset's answer, and a line dropped in its hold, are marked
  // so that they raise no flag.
  logic status_drop;
  logic msi_drop;

  assign status_drop_ready = !status_b;
  assign msi_drop_ready    = !msi_b;
  assign status_drop       = status_drop_valid && status_drop_ready;
  assign msi_drop          = msi_drop_valid && msi_drop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fe_ack_valid    <= 1'b0;
      wr_fe_ack          <= '0;
      wr_fe_ack_poisoned <= 1'b0;
      wr_irq_ack_valid   <= 1'b0;
      wr_irq_ack         <= '0;
    end else begin
      wr_fe_ack_valid    <= status_b || status_drop;
      wr_fe_ack.kind     <= WR_KIND_STATUS;
      wr_fe_ack.ring     <= status_b ? status_track_head : status_drop_ring;
      wr_fe_ack.error    <= b_error_q || !status_b;
      wr_fe_ack.soft_late <= status_b ? b_soft_late_q : hold;
      wr_fe_ack_poisoned <= status_b && (status_track_poisoned || status_marked);
      wr_irq_ack_valid   <= msi_b || msi_drop;
      wr_irq_ack.kind    <= WR_KIND_MSI;
      wr_irq_ack.ring    <= msi_b ? msi_track_head : msi_drop_ring;
      wr_irq_ack.error   <= b_error_q || msi_track_poisoned || msi_marked || !msi_b;
      wr_irq_ack.soft_late <= msi_b ? b_soft_late_q : hold;
    end
  end

  // Rings with a status or MSI write queued or outstanding
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_busy
    logic [RING_COUNT_W-1:0] count_q;
    logic                    add_status;
    logic                    add_msi;
    logic                    remove_status;
    logic                    remove_msi;

    assign add_status    = status_accept && status_accept_ring == ring_t'(ring);
    assign add_msi       = msi_accept && msi_accept_ring == ring_t'(ring);
    assign remove_status = (status_b && status_track_head == ring_t'(ring)) ||
        (status_drop && status_drop_ring == ring_t'(ring));
    assign remove_msi    = (msi_b && msi_track_head == ring_t'(ring)) ||
        (msi_drop && msi_drop_ring == ring_t'(ring));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + RING_COUNT_W'(add_status) + RING_COUNT_W'(add_msi) -
            RING_COUNT_W'(remove_status) - RING_COUNT_W'(remove_msi);
      end
    end

    assign wr_fe_ring_busy[ring] = count_q != '0;
  end

  assign b_valid = b_valid_q;
  assign b_id    = b_id_q;

  // Levels that only the checkers look at. EXOKAY is not expected on this
  // port, so only the upper response bit is decoded.
  logic unused_levels;
  assign unused_levels = ^{status_track_count, msi_track_count, m_axi_bresp[0],
                           track_read_word[TRACK_WORD_W-1:LINE_ADDR_W], unused_track_inject,
                           unused_track_scrub};

endmodule
