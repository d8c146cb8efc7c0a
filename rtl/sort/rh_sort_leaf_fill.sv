// Read commands of one leaf, block by block, each issued into a chunk that the read scheduler grants.
module rh_sort_leaf_fill
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned LEAF = 0,
    parameter int unsigned FIRST_LINES = 4  // first record command of a run
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,       // drop the runs, keep a command already offered
    input logic         abort,       // drop everything
    input job_tag_t     job,
    input leaf_config_t config_leaf,

    // Runs from the walker
    input  logic      run_valid,
    output logic      run_ready,
    input  leaf_run_t run,

    // Runs to the drain
    input  logic       drain_space,
    output logic       drain_push,
    output drain_run_t drain_run,

    // Read scheduling
    input  logic            pass_start,
    input  logic            group_release,  // the join is past the group, read on to the end
    input  logic            grant,          // issue the next command into its chunk
    output logic            wants,          // a command is ready and the port is free
    output logic            active,         // the present run has lines left to request
    output logic            first,          // no record lines of the present run requested yet
    output group_distance_t run_count,      // runs taken this pass, modulo 16
    output chunk_request_t  request,

    // Read engine
    output logic    cmd_valid,
    input  logic    cmd_ready,
    output rd_cmd_t cmd,

    output logic idle,
    output logic tail   // a limited run has requested its stop line
);

  typedef enum logic [2:0] {
    FILL_IDLE    = 3'd0,
    FILL_BLOCK   = 3'd1,
    FILL_FLAG    = 3'd2,
    FILL_RECORDS = 3'd3,
    FILL_NEXT    = 3'd4
  } fill_state_e;

  fill_state_e state_q;
  logic        next_valid_q;  // one run waits behind the active one
  leaf_run_t   next_q;
  line_addr_t  block_line_q;
  line_addr_t  flag_line_q;
  blocks_t     blocks_left_q;
  block_slot_t last_records_q;
  block_line_t block_lines_q;
  block_line_t offset_q;
  logic        first_block_q;
  block_line_t start_lines_q;  // lines of the first block left out by the skip
  logic        limited_q;
  blocks_t     stop_blocks_q;
  block_line_t stop_lines_q;
  logic        at_stop_q;  // the present block holds the stop line
  logic        past_stop_q;

  assign run_ready = !next_valid_q;

  // ==========================================================================
  // NEXT RUN
  // ==========================================================================
  logic take_run;

  assign take_run = !clear && !abort && (state_q == FILL_IDLE) && next_valid_q && drain_space;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (clear || abort) begin
      next_valid_q <= 1'b0;
    end else if (run_valid && run_ready) begin
      next_valid_q <= 1'b1;
    end else if (take_run) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (run_valid && run_ready) begin
      next_q <= run;
    end
  end

  always_comb begin
    drain_push = take_run;
    drain_run = '0;
    drain_run.empty = next_q.empty;
    drain_run.blocks = next_q.blocks;
    drain_run.last_records = next_q.last_records;
    drain_run.skip = next_q.skip;
  end

  // ==========================================================================
  // COMMANDS
  // ==========================================================================
  block_line_t                  remaining;
  logic        [CMD_LINE_W-1:0] record_burst;
  logic                         record_last;
  block_line_t                  base_limit;
  block_line_t                  burst_limit;
  logic                         issue_flag;
  logic                         issue_records;
  line_addr_t                   flag_address;
  logic        [CMD_LINE_W-1:0] issue_lines;
  logic                         requested_q;
  logic                         records_requested_q;

  // STOP LINE
  // A re-read of a join group stops at the line of the first record past the
  // group and waits there, since the join either rewinds or releases it.
  logic                         stop_block;
  logic                         stopped;
  block_line_t                  stop_remaining;

  assign stop_block = limited_q && at_stop_q;
  assign stop_remaining = stop_lines_q - offset_q;
  assign stopped = limited_q && (past_stop_q ||
      (at_stop_q && (state_q == FILL_RECORDS) && (offset_q >= stop_lines_q)));

  assign remaining = block_lines_q - offset_q;
  // The first record command of a run is short, so that the tree, which
  // needs a record from every leaf before it can start, starts one latency
  // after a pass begins and not after sixteen full bursts.
  assign base_limit = records_requested_q ? block_line_t'(CMD_MAX_LINES) :
      block_line_t'(FIRST_LINES);
  assign burst_limit = (stop_block && (stop_remaining < base_limit)) ? stop_remaining : base_limit;
  assign record_burst = (remaining > burst_limit) ? CMD_LINE_W'(burst_limit) :
      CMD_LINE_W'(remaining);
  assign record_last = (remaining <= burst_limit);
  assign flag_address = config_leaf.split ? flag_line_q :
      block_line_q + line_addr_t'(block_lines_q);

  assign active = (state_q != FILL_IDLE) && !stopped;
  // A block's flag line comes before its records, so first place lasts until
  // the first record lines are requested.
  assign first = active && !records_requested_q;
  assign wants = !clear && !abort && !cmd_valid && !stopped &&
      ((state_q == FILL_FLAG) || (state_q == FILL_RECORDS));
  assign issue_flag = wants && grant && (state_q == FILL_FLAG);
  assign issue_records = wants && grant && (state_q == FILL_RECORDS);
  assign issue_lines = (state_q == FILL_FLAG) ? CMD_LINE_W'(1) : record_burst;

  always_comb begin
    request = '0;
    request.lines = chunk_count_t'(issue_lines);
    request.flag = (state_q == FILL_FLAG);
    request.run_first = !requested_q;
    request.key_first = (state_q == FILL_RECORDS) && !records_requested_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid           <= 1'b0;
      requested_q         <= 1'b0;
      records_requested_q <= 1'b0;
      run_count           <= '0;
      limited_q           <= 1'b0;
    end else if (abort) begin
      cmd_valid           <= 1'b0;
      requested_q         <= 1'b0;
      records_requested_q <= 1'b0;
      run_count           <= '0;
      limited_q           <= 1'b0;
    end else begin
      if (clear) begin
        cmd_valid <= cmd_valid && !cmd_ready;
      end else if (issue_flag || issue_records) begin
        cmd_valid <= 1'b1;
      end else if (cmd_ready) begin
        cmd_valid <= 1'b0;
      end
      if (take_run) begin
        requested_q         <= 1'b0;
        records_requested_q <= 1'b0;
      end else begin
        if (issue_flag || issue_records) begin
          requested_q <= 1'b1;
        end
        if (issue_records) begin
          records_requested_q <= 1'b1;
        end
      end
      if (take_run) begin
        limited_q <= next_q.limited;
      end else if (group_release) begin
        limited_q <= 1'b0;
      end
      if (pass_start) begin
        run_count <= '0;
      end else if (take_run) begin
        run_count <= run_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_flag || issue_records) begin
      cmd.stream <= stream_t'(STREAM_LEAF + LEAF);
      cmd.job <= job;
      cmd.address <= {
        (issue_flag ? flag_address : block_line_q + line_addr_t'(offset_q)), {LINE_OFFSET_W{1'b0}}
      };
      cmd.lines <= 32'(issue_lines);
      cmd.chunk <= '0;
    end
  end

  // ==========================================================================
  // BLOCK WALK
  // ==========================================================================
  block_slot_t block_records;

  assign block_records = (blocks_left_q == blocks_t'(1)) ? last_records_q :
      block_slot_t'(BLOCK_RECORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FILL_IDLE;
    end else if (clear || abort) begin
      state_q <= FILL_IDLE;
    end else begin
      unique case (state_q)
        FILL_IDLE: begin
          if (take_run && !next_q.empty) begin
            state_q <= FILL_BLOCK;
          end
        end
        FILL_BLOCK: state_q <= FILL_FLAG;
        FILL_FLAG: begin
          if (issue_flag) begin
            state_q <= FILL_RECORDS;
          end
        end
        FILL_RECORDS: begin
          if (issue_records && record_last) begin
            state_q <= FILL_NEXT;
          end
        end
        FILL_NEXT: state_q <= (blocks_left_q == blocks_t'(1)) ? FILL_IDLE : FILL_BLOCK;
        default: state_q <= FILL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      FILL_IDLE: begin
        if (take_run) begin
          block_line_q   <= next_q.block_line;
          flag_line_q    <= next_q.flag_line;
          blocks_left_q  <= next_q.blocks;
          last_records_q <= next_q.last_records;
          first_block_q  <= 1'b1;
          start_lines_q  <= skip_lines(config_leaf.wide, next_q.skip);
          stop_blocks_q  <= next_q.stop_blocks;
          stop_lines_q   <= next_q.stop_lines;
        end
      end
      FILL_BLOCK: begin
        block_lines_q <= record_lines(config_leaf.wide, block_records);
        offset_q      <= first_block_q ? start_lines_q : '0;
        first_block_q <= 1'b0;
      end
      FILL_RECORDS: begin
        if (issue_records) begin
          offset_q <= offset_q + block_line_t'(record_burst);
        end
      end
      FILL_NEXT: begin
        blocks_left_q <= blocks_left_q - 1'b1;
        block_line_q  <= block_line_q + line_addr_t'(config_leaf.block_stride);
        flag_line_q   <= flag_line_q + 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_stop_q   <= 1'b0;
      past_stop_q <= 1'b0;
    end else if (take_run) begin
      at_stop_q   <= 1'b0;
      past_stop_q <= 1'b0;
    end else if (state_q == FILL_BLOCK) begin
      at_stop_q   <= (blocks_left_q == stop_blocks_q);
      past_stop_q <= past_stop_q || at_stop_q;
    end
  end

  assign idle = (state_q == FILL_IDLE) && !next_valid_q && !cmd_valid;
  assign tail = stopped;

endmodule
