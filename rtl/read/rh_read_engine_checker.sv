// Protocol and slot accounting assertions for the read engine.
// The disable iff terms sample the asynchronous reset, which is fine in a checker that is never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_read_engine_checker
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS        = 32,
    parameter  int unsigned SLOT_LINES   = 32,
    localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned COUNT_W      = $clog2(SLOT_LINES) + 1
) (
    input logic clk,
    input logic rst_n,

    // AXI
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input axi_id_t                 m_axi_arid,
    input addr_t                   m_axi_araddr,
    input logic    [AXI_LEN_W-1:0] m_axi_arlen,
    input logic    [          2:0] m_axi_arsize,
    input logic    [          1:0] m_axi_arburst,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input axi_id_t                 m_axi_rid,
    input logic                    m_axi_rlast,

    // Commands and data
    input logic     [NUM_STREAMS-1:0] unit_rd_cmd_valid,
    input logic     [NUM_STREAMS-1:0] rd_unit_cmd_ready,
    input rd_cmd_t  [NUM_STREAMS-1:0] unit_rd_cmd,
    input logic                       rd_unit_data_valid,
    input stream_t                    rd_unit_data_stream,
    input job_tag_t                   rd_unit_data_job,

    // Abort
    input logic                        seq_rd_abort_valid,
    input job_tag_t                    seq_rd_abort_job,
    input logic                        rd_seq_drained_valid,
    input job_tag_t                    rd_seq_drained_job,
    input logic     [NUM_JOB_TAGS-1:0] rd_seq_job_busy,

    // Soft reset
    input logic reg_rd_hold,
    input logic rd_fe_drained,

    // Internal state
    input logic                                         active_q,
    input logic    [       SLOTS-1:0]                   slot_valid_q,
    input stream_t [       SLOTS-1:0]                   slot_stream_q,
    input logic    [       SLOTS-1:0]                   slot_stream_head_q,
    input logic    [       SLOTS-1:0][     COUNT_W-1:0] slot_lines_q,
    input logic    [       SLOTS-1:0][     COUNT_W-1:0] slot_received_q,
    input logic    [       SLOTS-1:0][     COUNT_W-1:0] slot_drained_q,
    input logic    [ NUM_STREAMS-1:0]                   stream_listed_q,
    input logic    [ NUM_STREAMS-1:0][SLOT_COUNT_W-1:0] stream_slots_q,
    input logic    [NUM_JOB_TAGS-1:0][SLOT_COUNT_W-1:0] job_slots_q,
    input logic    [SLOT_COUNT_W-1:0]                   free_slots_q,
    input logic                                         free_count_q,
    input logic                                         append_orphan,
    input logic    [ NUM_STREAMS-1:0]                   command_valid_q,
    input logic                                         issue_valid_q,
    input stream_t                                      issue_stream_q,
    input logic                                         beat_valid,
    input logic                                         beat_hit,
    input logic                                         deliver_valid_d3_q,
    input logic                                         ram_read_valid
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned PAGE_BYTES = PAGE_4K_LINES * (1 << LINE_OFFSET_W);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // AR CHANNEL
  // ==========================================================================
  logic [12:0] ar_end_offset;
  assign ar_end_offset = {1'b0, m_axi_araddr[11:0]} +
      13'(({5'b0, m_axi_arlen} + 13'd1) << LINE_OFFSET_W);

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("read checker: AR changed while stalled");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_arvalid |->
      (ar_end_offset <= 13'(PAGE_BYTES)))
  else $error("read checker: burst at %h crosses 4 KB", m_axi_araddr);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_arvalid |->
      (m_axi_arlen < AXI_LEN_W'(SLOT_LINES)))
  else $error("read checker: burst of %0d beats is longer than a slot", m_axi_arlen + 1);

  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_arvalid |->
      (m_axi_arsize == 3'(LINE_OFFSET_W)) && (m_axi_arburst == 2'b01) &&
      (m_axi_araddr[LINE_OFFSET_W-1:0] == '0))
  else $error("read checker: burst size, type or alignment is wrong");

  a_ar_idle_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !active_q |-> !m_axi_arvalid && !m_axi_rready &&
      (rd_unit_cmd_ready == '0))
  else $error("read checker: a port is open in the first cycle after reset");

  // ==========================================================================
  // R CHANNEL
  // ==========================================================================
  // Beats expected per ID, counted from the AR handshakes
  int unsigned id_lengths     [NUM_IDS]                                   [SLOTS];
  int unsigned id_head        [NUM_IDS];
  int unsigned id_count       [NUM_IDS];
  int unsigned id_beat        [NUM_IDS];  // beats taken of the head burst
  logic        r_expect_last;
  logic        r_expect_burst;

  assign r_expect_burst = (id_count[m_axi_rid] != 0);
  assign r_expect_last = r_expect_burst &&
      (id_beat[m_axi_rid] + 1 == id_lengths[m_axi_rid][id_head[m_axi_rid]]);

  logic r_take;
  logic ar_take;

  assign r_take  = m_axi_rvalid && m_axi_rready && r_expect_burst;
  assign ar_take = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        id_head[id]  <= 0;
        id_count[id] <= 0;
        id_beat[id]  <= 0;
      end
    end else begin
      if (r_take) begin
        id_beat[m_axi_rid] <= r_expect_last ? 0 : id_beat[m_axi_rid] + 1;
        if (r_expect_last) begin
          id_head[m_axi_rid] <= (id_head[m_axi_rid] + 1) % SLOTS;
        end
      end
      if (ar_take) begin
        id_lengths[m_axi_arid][(id_head[m_axi_arid]+id_count[m_axi_arid])%SLOTS] <=
            int'(m_axi_arlen) + 1;
      end
      if (ar_take && r_take && r_expect_last && (m_axi_arid == m_axi_rid)) begin
        id_count[m_axi_rid] <= id_count[m_axi_rid];
      end else begin
        if (ar_take) begin
          id_count[m_axi_arid] <= id_count[m_axi_arid] + 1;
        end
        if (r_take && r_expect_last) begin
          id_count[m_axi_rid] <= id_count[m_axi_rid] - 1;
        end
      end
    end
  end

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rlast
  ))
  else $error("read checker: R changed while stalled");

  a_r_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_rvalid && m_axi_rready |->
      r_expect_burst)
  else $error("read checker: beat on ID %0d with no burst outstanding", m_axi_rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_rvalid && m_axi_rready |->
      (m_axi_rlast == r_expect_last))
  else $error("read checker: rlast does not match the burst length");

  a_beat_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> beat_hit)
  else $error("read checker: beat with no slot at the head of its ID");

  // ==========================================================================
  // COMMANDS
  // ==========================================================================
  // A stalled command is copied in the first cycle of its stall, and the wide compares run
  // only while a command is offered, so the assertions sample single bits
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_command
    logic    stalled;
    logic    stalled_q;
    rd_cmd_t command_q;
    logic    command_changed;
    logic    command_malformed;

    // A command offered under the hold is never taken, so it may be withdrawn
    assign stalled = unit_rd_cmd_valid[stream] && !rd_unit_cmd_ready[stream] &&
        !seq_rd_abort_valid && !reg_rd_hold;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= stalled;
      end
    end

    always_ff @(posedge clk) begin
      if (stalled && !stalled_q) begin
        command_q <= unit_rd_cmd[stream];
      end
    end

    always_comb begin
      command_changed   = 1'b0;
      command_malformed = 1'b0;
      if (unit_rd_cmd_valid[stream]) begin
        command_changed = stalled_q && (unit_rd_cmd[stream] != command_q);
        command_malformed = (unit_rd_cmd[stream].lines == '0) ||
            (unit_rd_cmd[stream].address[LINE_OFFSET_W-1:0] != '0);
      end
    end

    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        stalled_q |-> unit_rd_cmd_valid[stream] && !command_changed)
    else $error("read checker: command on stream %0d changed while stalled", stream);

    a_cmd_format :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        unit_rd_cmd_valid[stream] |-> !command_malformed)
    else $error("read checker: command on stream %0d is empty or unaligned", stream);
  end

  // ==========================================================================
  // SLOT ACCOUNTING
  // ==========================================================================
  int unsigned slots_used;
  int unsigned stream_slot_sum;
  int unsigned job_slot_sum;
  int unsigned shared_slots;
  int unsigned heads;
  int unsigned listed;

  always_comb begin
    slots_used      = $countones(slot_valid_q);
    stream_slot_sum = 0;
    job_slot_sum    = 0;
    shared_slots    = 0;
    heads           = $countones(slot_valid_q & slot_stream_head_q);
    listed          = $countones(stream_listed_q);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      stream_slot_sum += int'(stream_slots_q[stream]);
      if (stream != STREAM_FRONTEND) begin
        shared_slots += int'(stream_slots_q[stream]);
      end
    end
    for (int job = 0; job < NUM_JOB_TAGS; job++) begin
      job_slot_sum += int'(job_slots_q[job]);
    end
  end

  // A slot freed in the last cycle is still in the counts, and a stream
  // appended behind a leaving tail gets its head a cycle late
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (int'(free_slots_q) + slots_used + int'(free_count_q) == SLOTS))
  else
    $error(
        "read checker: free count %0d disagrees with %0d slots in use", free_slots_q, slots_used
    );

  a_stream_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stream_slot_sum == slots_used + int'(free_count_q))
  else $error("read checker: per-stream slot counts do not add up");

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) job_slot_sum == shared_slots)
  else $error("read checker: per-job slot counts do not add up");

  a_frontend_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) shared_slots < SLOTS)
  else $error("read checker: streams other than the front end hold every slot");

  a_one_head_per_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) heads + int'(append_orphan) == listed)
  else $error("read checker: %0d list heads for %0d listed streams", heads, listed);

  // Decoder column cap, recomputed here from the columns in use
  int unsigned                   active_columns;
  int unsigned                   column_share;
  logic                          issue_decoder;
  logic        [NUM_STREAMS-1:0] column_room_q;

  always_comb begin
    active_columns = 0;
    for (int stream = STREAM_SIDE_A; stream < STREAM_LEAF; stream++) begin
      if (command_valid_q[stream] || (stream_slots_q[stream] != '0)) begin
        active_columns++;
      end
    end
    column_share = (SLOTS - 1) / ((active_columns == 0) ? 1 : active_columns);
  end

  assign issue_decoder = (issue_stream_q >= stream_t'(STREAM_SIDE_A)) &&
      (issue_stream_q < stream_t'(STREAM_LEAF));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_room_q <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        column_room_q[stream] <= int'(stream_slots_q[stream]) < column_share;
      end
    end
  end

  // A burst is picked a cycle before its slot is allocated.
  a_column_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue_valid_q && issue_decoder |->
      column_room_q[issue_stream_q])
  else $error("read checker: decoder stream %0d took a slot over its share", issue_stream_q);


  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_slot_counts :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_valid_q[slot] |->
        (slot_drained_q[slot] <= slot_received_q[slot]) &&
        (slot_received_q[slot] <= slot_lines_q[slot]) && (slot_lines_q[slot] != '0))
    else $error("read checker: slot %0d counts out of order", slot);

    a_slot_stream :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_valid_q[slot] |->
        (slot_stream_q[slot] < stream_t'(NUM_STREAMS)))
    else $error("read checker: slot %0d has no stream", slot);
  end

  // ==========================================================================
  // DELIVERY AND ABORT
  // ==========================================================================
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) deliver_valid_d3_q |-> ram_read_valid)
  else $error("read checker: line delivered without a buffer read");

  a_abort_stops_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_rd_abort_valid |=>
      !(rd_unit_data_valid && (rd_unit_data_stream != stream_t'(STREAM_FRONTEND)) &&
      (rd_unit_data_job == $past(
      seq_rd_abort_job
  ))))
  else $error("read checker: aborted job still delivers data");

  a_drained_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_seq_drained_valid |->
      !rd_seq_job_busy[rd_seq_drained_job])
  else $error("read checker: drained reported while the job is busy");

  // ==========================================================================
  // SOFT RESET HOLD
  // ==========================================================================
  // The specification lets a read already requested be presented up to four cycles after the
  // answer, and the hold starts at or before the answer. The engine is stricter: from the
  // second cycle of the hold only an address already waiting on ARREADY is presented.
  logic ar_waiting_q;
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid && !m_axi_arready;
      hold_q       <= reg_rd_hold;
    end
  end

  a_hold_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reg_rd_hold |-> (rd_unit_cmd_ready == '0))
  else $error("read checker: a command port is ready under the soft reset hold");

  a_hold_gives_up :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold_q |-> (command_valid_q == '0))
  else $error("read checker: command lines kept after the soft reset hold");

  a_hold_no_new_address :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold_q && m_axi_arvalid |-> ar_waiting_q)
  else $error("read checker: read address %h first presented under the soft reset hold",
              m_axi_araddr);

  a_frontend_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_fe_drained |->
      reg_rd_hold && !command_valid_q[STREAM_FRONTEND] &&
      (stream_slots_q[STREAM_FRONTEND] == '0) &&
      !(issue_valid_q && (issue_stream_q == stream_t'(STREAM_FRONTEND))))
  else $error("read checker: front end drained reported with a front end read in the engine");

  // ==========================================================================
  // STREAM ORDER
  // ==========================================================================
  // The bind above connects only the ports of this module, so the picked slot, its burst
  // address and the delivered last flag are reached by upward names.
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PICK_STAGES = 3;  // drain pick to delivery

  typedef logic [LINE_ADDR_W-1:0] line_address_t;

  typedef struct {
    job_tag_t      job;
    line_address_t line;
    longint        lines;
    bit            cut;  // lines given up by the hold, so its end carries no last flag
  } order_cmd_t;

  // Memory line of each pick, shifted along with the drain pipeline
  line_address_t [PICK_STAGES-1:0] picked_line_q;

  always_ff @(posedge clk) begin
    line_address_t picked_line;
    picked_line = '0;
    if (rh_read_engine.drain_grant != '0) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (rh_read_engine.drain_grant[slot]) begin
          picked_line = rh_read_engine.slot_address_q[slot] + line_address_t'(slot_drained_q[slot]);
        end
      end
    end
    picked_line_q <= {picked_line_q[PICK_STAGES-2:0], picked_line};
  end

  // Lines each stream was asked for, oldest command first
  order_cmd_t    order_queue    [NUM_STREAMS] [$];
  longint        order_offset   [NUM_STREAMS];
  logic          order_expected;
  line_address_t order_line;
  logic          order_last;

  always_comb begin
    order_expected = 1'b0;
    order_line = '0;
    order_last = 1'b0;
    if (rd_unit_data_valid && (order_queue[rd_unit_data_stream].size() != 0)) begin
      order_expected = 1'b1;
      order_line = order_queue[rd_unit_data_stream][0].line +
          line_address_t'(order_offset[rd_unit_data_stream]);
      order_last = (order_offset[rd_unit_data_stream] + 1 ==
                    order_queue[rd_unit_data_stream][0].lines) &&
          !order_queue[rd_unit_data_stream][0].cut;
    end
  end

  // Data of each memory line as it arrived on R, kept until every read of it is delivered.
  // A line of an aborted job is never delivered, and stays until it is read again.
  typedef struct {
    line_t       data;
    int unsigned reads;
  } arrived_t;

  longint        order_issued [   NUM_STREAMS];  // lines of the newest command in bursts
  line_address_t order_ar_line[       NUM_IDS] [$];
  int unsigned   order_beat   [       NUM_IDS];
  arrived_t      order_data   [line_address_t];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        order_queue[stream].delete();
        order_offset[stream] = 0;
        order_issued[stream] = 0;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        order_ar_line[id].delete();
        order_beat[id] = 0;
      end
      order_data.delete();
    end else begin
      // Delivery first, then the hold's and an abort's cuts, then new commands
      if (rd_unit_data_valid && (order_queue[rd_unit_data_stream].size() != 0)) begin
        automatic
        line_address_t
        delivered = order_queue[rd_unit_data_stream][0].line +
            line_address_t'(order_offset[rd_unit_data_stream]);
        if (order_data.exists(delivered)) begin
          if (order_data[delivered].reads <= 1) begin
            order_data.delete(delivered);
          end else begin
            order_data[delivered].reads--;
          end
        end
        if (order_offset[rd_unit_data_stream] + 1 == order_queue[rd_unit_data_stream][0].lines)
        begin
          void'(order_queue[rd_unit_data_stream].pop_front());
          order_offset[rd_unit_data_stream] = 0;
        end else begin
          order_offset[rd_unit_data_stream]++;
        end
      end

      // The hold keeps the bursts picked before it, the one in the issue stage included
      if (issue_valid_q) begin
        order_issued[issue_stream_q] += longint'(rh_read_engine.ar_burst_q);
      end
      if (reg_rd_hold) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          automatic int newest = order_queue[stream].size() - 1;
          if (command_valid_q[stream] && (newest >= 0) &&
              (order_issued[stream] < order_queue[stream][newest].lines)) begin
            if (order_issued[stream] == 0) begin
              order_queue[stream].delete(newest);
            end else if ((newest == 0) && (order_offset[stream] >= order_issued[stream])) begin
              order_queue[stream].delete(newest);
              order_offset[stream] = 0;
            end else begin
              order_queue[stream][newest].lines = order_issued[stream];
              order_queue[stream][newest].cut   = 1'b1;
            end
          end
        end
      end

      if (seq_rd_abort_valid) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if ((stream != STREAM_FRONTEND) && (order_queue[stream].size() != 0) &&
              (order_queue[stream][0].job == seq_rd_abort_job)) begin
            order_offset[stream] = 0;
          end
          for (int entry = order_queue[stream].size() - 1; entry >= 0; entry--) begin
            if ((stream != STREAM_FRONTEND) &&
                (order_queue[stream][entry].job == seq_rd_abort_job)) begin
              order_queue[stream].delete(entry);
            end
          end
        end
      end

      // The engine drops a command whose job is aborted in the cycle it is offered
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (unit_rd_cmd_valid[stream] && rd_unit_cmd_ready[stream] &&
            (unit_rd_cmd[stream].lines != '0) &&
            !(seq_rd_abort_valid && (stream != STREAM_FRONTEND) &&
              (unit_rd_cmd[stream].job == seq_rd_abort_job))) begin
          order_queue[stream].push_back(
              '{job: unit_rd_cmd[stream].job,
              line: unit_rd_cmd[stream].address[AXI_ADDR_W-1:LINE_OFFSET_W],
              lines: longint'(unit_rd_cmd[stream].lines),
              cut: 1'b0});
          order_issued[stream] = 0;
        end
      end

      if (m_axi_rvalid && m_axi_rready && (order_ar_line[m_axi_rid].size() != 0)) begin
        automatic
        line_address_t
        arrived = order_ar_line[m_axi_rid][0] + line_address_t'(order_beat[m_axi_rid]);
        order_data[arrived] = '{
            data: rh_read_engine.m_axi_rdata,
            reads: order_data.exists(arrived) ? order_data[arrived].reads + 1 : 1
        };
        if (m_axi_rlast) begin
          void'(order_ar_line[m_axi_rid].pop_front());
          order_beat[m_axi_rid] = 0;
        end else begin
          order_beat[m_axi_rid]++;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        order_ar_line[m_axi_arid].push_back(m_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W]);
      end
    end
  end

  logic order_data_match;

  always_comb begin
    order_data_match = 1'b0;
    if (order_expected && order_data.exists(order_line)) begin
      order_data_match = (order_data[order_line].data == rh_read_engine.rd_unit_data.data);
    end
  end

  // Error and poisoned lines carry no data to compare
  a_stream_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_unit_data_valid &&
      !rh_read_engine.rd_unit_data.error && !rh_read_engine.rd_unit_data.poison |->
      order_data_match)
  else
    $error(
        "read checker: stream %0d line %h delivered with data other than it arrived with",
        rd_unit_data_stream,
        order_line
    );

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_unit_data_valid |->
      order_expected && (picked_line_q[PICK_STAGES-1] == order_line) &&
      (rh_read_engine.rd_unit_data.last == order_last))
  else
    $error(
        "read checker: stream %0d delivered line %h, expected line %h%s",
        rd_unit_data_stream,
        picked_line_q[PICK_STAGES-1],
        order_line,
        order_expected ? "" : " (no command outstanding)"
    );

endmodule

bind rh_read_engine rh_read_engine_checker #(
    .SLOTS     (SLOTS),
    .SLOT_LINES(SLOT_LINES)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .unit_rd_cmd_valid   (unit_rd_cmd_valid),
    .rd_unit_cmd_ready   (rd_unit_cmd_ready),
    .unit_rd_cmd         (unit_rd_cmd),
    .rd_unit_data_valid  (rd_unit_data_valid),
    .rd_unit_data_stream (rd_unit_data.stream),
    .rd_unit_data_job    (rd_unit_data.job),
    .seq_rd_abort_valid  (seq_rd_abort_valid),
    .seq_rd_abort_job    (seq_rd_abort_job),
    .rd_seq_drained_valid(rd_seq_drained_valid),
    .rd_seq_drained_job  (rd_seq_drained_job),
    .rd_seq_job_busy     (rd_seq_job_busy),
    .reg_rd_hold         (reg_rd_hold),
    .rd_fe_drained       (rd_fe_drained),
    .active_q            (active_q),
    .slot_valid_q        (slot_valid_q),
    .slot_stream_q       (slot_stream_q),
    .slot_stream_head_q  (slot_stream_head_q),
    .slot_lines_q        (slot_lines_q),
    .slot_received_q     (slot_received_q),
    .slot_drained_q      (slot_drained_q),
    .stream_listed_q     (stream_listed_q),
    .stream_slots_q      (stream_slots_q),
    .job_slots_q         (job_slots_q),
    .free_slots_q        (free_slots_q),
    .free_count_q        (free_count_q),
    .append_orphan       (append_orphan),
    .command_valid_q     (command_valid_q),
    .issue_valid_q       (issue_valid_q),
    .issue_stream_q      (issue_stream_q),
    .beat_valid          (beat_valid),
    .beat_hit            (beat_hit),
    .deliver_valid_d3_q  (deliver_valid_d3_q),
    .ram_read_valid      (ram_read_valid)
);

/* verilator coverage_on */
