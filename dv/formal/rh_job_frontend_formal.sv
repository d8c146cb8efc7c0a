// Formal harness of the front end's hash table ownership, every input free.
module rh_job_frontend_formal
  import rh_pkg::*;
  import rh_frontend_pkg::*;
#(
    parameter bit CHECK_STATUS = 1'b0  // status ownership, else table ownership
) (
    input logic clk,
    input logic reset_request,

    input ring_cfg_t [NUM_RINGS-1:0] reg_fe_ring_cfg,
    input global_cfg_t reg_fe_global_cfg,
    input logic [NUM_RINGS-1:0] reg_fe_doorbell,
    input logic [NUM_RINGS-1:0] reg_fe_abort,
    input logic [NUM_RINGS-1:0] reg_fe_ring_reset,
    input logic reg_fe_soft_reset,
    input logic rd_fe_cmd_ready,
    input logic rd_fe_data_valid,
    input rd_data_t rd_fe_data,
    input logic wr_fe_line_ready,
    input logic wr_fe_ack_valid,
    input wr_ack_t wr_fe_ack,
    input logic [NUM_RINGS-1:0] wr_fe_ring_busy,
    input logic [NUM_JOB_TAGS-1:0] rd_fe_job_busy,
    input logic [NUM_JOB_TAGS-1:0] wr_fe_job_busy,
    input logic seq_fe_job_ready,
    input logic seq_fe_done_valid,
    input job_done_t seq_fe_done,
    input logic seq_fe_table_invalid,
    input logic seq_fe_table_recovery,
    input logic [NUM_RINGS-1:0] irq_fe_ring_busy,
    input addr_t watched  // descriptor whose ownership is followed
);

  // RESET
  logic  started_q = 1'b0;
  addr_t watched_q;
  logic  rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  ring_status_t   [NUM_RINGS-1:0] fe_reg_ring_status;
  global_status_t                 fe_reg_global_status;
  logic                           fe_rd_cmd_valid;
  rd_cmd_t                        fe_rd_cmd;
  logic                           fe_rd_ready;
  logic                           fe_wr_line_valid;
  wr_line_t                       fe_wr_line;
  logic                           fe_seq_job_valid;
  job_dispatch_t                  fe_seq_job;
  logic                           fe_seq_abort_valid;
  logic                           fe_seq_abort_silent;
  logic                           fe_seq_table_held;
  ring_t                          fe_seq_table_owner;
  logic                           fe_seq_table_release_valid;
  logic                           fe_seq_table_release_invalidate;
  logic                           fe_irq_event_valid;
  irq_event_t                     fe_irq_event;
  logic                           fe_soft_reset;
  ras_event_t                     fe_ras_event;

  rh_job_frontend u_frontend (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .reg_fe_ring_cfg                (reg_fe_ring_cfg),
      .reg_fe_global_cfg              (reg_fe_global_cfg),
      .reg_fe_doorbell                (reg_fe_doorbell),
      .reg_fe_abort                   (reg_fe_abort),
      .reg_fe_ring_reset              (reg_fe_ring_reset),
      .reg_fe_soft_reset              (reg_fe_soft_reset),
      .fe_reg_ring_status             (fe_reg_ring_status),
      .fe_reg_global_status           (fe_reg_global_status),
      .fe_rd_cmd_valid                (fe_rd_cmd_valid),
      .rd_fe_cmd_ready                (rd_fe_cmd_ready),
      .fe_rd_cmd                      (fe_rd_cmd),
      .rd_fe_data_valid               (rd_fe_data_valid),
      .rd_fe_data                     (rd_fe_data),
      .fe_rd_ready                    (fe_rd_ready),
      .rd_fe_drained                  (1'b0),
      .fe_wr_line_valid               (fe_wr_line_valid),
      .wr_fe_line_ready               (wr_fe_line_ready),
      .fe_wr_line                     (fe_wr_line),
      .wr_fe_ack_valid                (wr_fe_ack_valid),
      .wr_fe_ack                      (wr_fe_ack),
      .wr_fe_ring_busy                (wr_fe_ring_busy),
      .rd_fe_job_busy                 (rd_fe_job_busy),
      .wr_fe_job_busy                 (wr_fe_job_busy),
      .fe_seq_job_valid               (fe_seq_job_valid),
      .seq_fe_job_ready               (seq_fe_job_ready),
      .fe_seq_job                     (fe_seq_job),
      .seq_fe_done_valid              (seq_fe_done_valid),
      .seq_fe_done                    (seq_fe_done),
      .fe_seq_abort_valid             (fe_seq_abort_valid),
      .fe_seq_abort_silent            (fe_seq_abort_silent),
      .fe_seq_table_held              (fe_seq_table_held),
      .fe_seq_table_owner             (fe_seq_table_owner),
      .fe_seq_table_release_valid     (fe_seq_table_release_valid),
      .fe_seq_table_release_invalidate(fe_seq_table_release_invalidate),
      .seq_fe_table_invalid           (seq_fe_table_invalid),
      .seq_fe_table_recovery          (seq_fe_table_recovery),
      .fe_irq_event_valid             (fe_irq_event_valid),
      .fe_irq_event                   (fe_irq_event),
      .irq_fe_ring_busy               (irq_fe_ring_busy),
      .fe_soft_reset                  (fe_soft_reset),
      .fe_ras_event                   (fe_ras_event),
      .ras_fe_inject                  ('0),
      .fe_ras_inject_taken            ()
  );

  // SEQUENCER
  // The sequencer runs one job at a time. It takes a job only when idle and reports a done
  // only for the job it runs, so the two never meet in one cycle.
  logic     running_q;
  ring_t    running_ring_q;
  job_tag_t running_job_q;
  logic     dispatch;

  assign dispatch = fe_seq_job_valid && seq_fe_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      running_ring_q <= '0;
      running_job_q  <= '0;
    end else if (!u_frontend.local_rst_n) begin
      running_q <= 1'b0;
    end else if (dispatch) begin
      running_q      <= 1'b1;
      running_ring_q <= fe_seq_job.ring;
      running_job_q  <= fe_seq_job.job;
    end else if (seq_fe_done_valid) begin
      running_q <= 1'b0;
    end
  end

  assume property (@(posedge clk) !seq_fe_job_ready || !running_q);

  assume property (@(posedge clk) !seq_fe_done_valid || (running_q
      && seq_fe_done.ring == running_ring_q && seq_fe_done.job == running_job_q));

  // WRITE ENGINE
  // A response comes only for a status or MSI line of its ring that is still out.
  localparam int unsigned KINDS = 2;
  localparam int unsigned OUT_W = 4;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      logic [OUT_W-1:0] out_q;
      logic             sent;
      logic             answered;

      assign sent = fe_wr_line_valid && wr_fe_line_ready && fe_wr_line.ring == ring_t'(ring)
          && fe_wr_line.kind == ((kind == 0) ? WR_KIND_STATUS : WR_KIND_MSI);
      assign answered = wr_fe_ack_valid && wr_fe_ack.ring == ring_t'(ring)
          && wr_fe_ack.kind == ((kind == 0) ? WR_KIND_STATUS : WR_KIND_MSI);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_q <= '0;
        end else begin
          out_q <= out_q + OUT_W'(sent) - OUT_W'(answered);
        end
      end

      assume property (@(posedge clk) !answered || out_q != '0);
    end
  end

  assume property (@(posedge clk) !wr_fe_ack_valid || wr_fe_ack.kind == WR_KIND_STATUS
      || wr_fe_ack.kind == WR_KIND_MSI);

  // READ ENGINE STREAM 0
  // Lines return in command order with the last line of each command marked, as the read
  // engine's reassembly delivers them. A small queue of commands models that order.
  localparam int unsigned COMMANDS = 4;
  localparam int unsigned COMMAND_W = $clog2(COMMANDS);
  localparam int unsigned LINES_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic [   COMMANDS-1:0][LINE_ADDR_W-1:0] command_line_q;
  logic [   COMMANDS-1:0][    LINES_W-1:0] command_lines_q;
  logic [  COMMAND_W-1:0]                  command_head_q;
  logic [  COMMAND_W-1:0]                  command_tail_q;
  logic [    COMMAND_W:0]                  command_count_q;
  logic [    LINES_W-1:0]                  line_offset_q;
  logic                                    command_push;
  logic                                    beat;
  logic                                    beat_last;
  logic [LINE_ADDR_W-1:0]                  beat_line;

  assign command_push = fe_rd_cmd_valid && rd_fe_cmd_ready;
  assign beat = rd_fe_data_valid && fe_rd_ready;
  assign beat_last = line_offset_q + 1'b1 == command_lines_q[command_head_q];
  assign beat_line = command_line_q[command_head_q] + LINE_ADDR_W'(line_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_head_q  <= '0;
      command_tail_q  <= '0;
      command_count_q <= '0;
      line_offset_q   <= '0;
    end else begin
      if (command_push) begin
        command_tail_q <= command_tail_q + 1'b1;
      end
      if (beat) begin
        line_offset_q <= beat_last ? '0 : line_offset_q + 1'b1;
        if (beat_last) begin
          command_head_q <= command_head_q + 1'b1;
        end
      end
      command_count_q <= command_count_q + (COMMAND_W + 1)'(command_push)
          - (COMMAND_W + 1)'(beat && beat_last);
    end
  end

  always_ff @(posedge clk) begin
    if (command_push) begin
      command_line_q[command_tail_q]  <= fe_rd_cmd.address[AXI_ADDR_W-1:LINE_OFFSET_W];
      command_lines_q[command_tail_q] <= LINES_W'(fe_rd_cmd.lines);
    end
  end

  assume property (@(posedge clk) !command_push || command_count_q != (COMMAND_W + 1)'(COMMANDS));

  assume property (@(posedge clk) !rd_fe_data_valid || (command_count_q != '0
      && rd_fe_data.stream == stream_t'(STREAM_FRONTEND) && rd_fe_data.last == beat_last));

  a_command_lines :
  assert property (@(posedge clk) !rst_n || !fe_rd_cmd_valid
      || (fe_rd_cmd.lines != '0 && fe_rd_cmd.lines <= 32'(MAX_BURST_BEATS)));

  // DESCRIPTOR OWNERSHIP
  // Every status write to the watched descriptor answers an earlier read of it with OWN set. The
  // reads are counted rather than flagged, because a ring reset or a second ring on the same
  // memory may read it again before its status is written.
  localparam int unsigned OWNED_W = 4;

  logic [OWNED_W-1:0] owned_q;
  logic               owned_read;
  logic               status_write;

  assume property (@(posedge clk) !started_q || watched[LINE_OFFSET_W-1:0] == '0);

  always_ff @(posedge clk) begin
    watched_q <= watched;
  end

  assume property (@(posedge clk) !started_q || watched == watched_q);

  assign owned_read = beat && beat_line == watched[AXI_ADDR_W-1:LINE_OFFSET_W]
      && rd_fe_data.data[31] && !rd_fe_data.error && !rd_fe_data.poison;
  assign status_write = fe_wr_line_valid && wr_fe_line_ready
      && fe_wr_line.kind == WR_KIND_STATUS && fe_wr_line.address == watched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_q + OWNED_W'(owned_read) - OWNED_W'(status_write);
    end
  end

  assume property (@(posedge clk) owned_q != '1);

  if (CHECK_STATUS) begin : g_status
    a_status_owned :
    assert property (@(posedge clk) !rst_n || !status_write || owned_q != '0);
  end

  // TABLE OWNERSHIP
  logic  take;
  logic  take_q;
  ring_t taker_q;

  assign take = u_frontend.take_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q  <= 1'b0;
      taker_q <= '0;
    end else begin
      take_q  <= take && !u_frontend.release_reset && !u_frontend.soft_active;
      taker_q <= u_frontend.pb_ring_q;
    end
  end

  if (!CHECK_STATUS) begin : g_table
    // A BUILD with NEW is dispatched only while no other ring holds the table
    a_table_exclusive :
    assert property (@(posedge clk) !rst_n || !take || !u_frontend.table_held_q
        || u_frontend.table_owner_q == u_frontend.pb_ring_q);

    // and its ring holds the table from then on, unless an abort or reset took the table back
    a_take_kept :
    assert property (@(posedge clk) !rst_n || !u_frontend.local_rst_n || !take_q
        || (u_frontend.table_held_q && u_frontend.table_owner_q == taker_q));
  end

endmodule
