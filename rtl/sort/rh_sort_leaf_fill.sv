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
    input  logic            flag_space,     // the drain can queue another flag command
    output logic            wants,          // a command is ready and the port is free
    output logic            active,         // the present run has lines left to request
    output logic            first,          // no record lines of the present run requested yet
    output group_distance_t run_count,      // runs taken this pass, modulo 16
    output chunk_request_t  request,

    // Read engine
    output logic    cmd_valid,
    input  logic    cmd_ready,
    output rd_cmd_t cmd,

    output logic idle
);

  typedef enum logic {
    FILL_IDLE = 1'b0,
    FILL_RUN  = 1'b1
  } fill_state_e;

  localparam int unsigned EDGE_W = 11;  // signed line distance to the first block without flags

  fill_state_e              state_q;
  logic                     next_valid_q;  // one run waits behind the active one
  leaf_run_t                next_q;
  line_addr_t               record_line_q;  // next record line to request
  line_addr_t               flag_line_q;  // next flag line to request
  blocks_t                  blocks_left_q;  // blocks with record lines left, this one included
  blocks_t                  flags_left_q;  // flag lines left to request
  block_line_t              offset_q;  // next record line within its block
  block_line_t              last_lines_q;  // record lines of the last block
  logic        [EDGE_W-1:0] edge_q;
  logic                     limited_q;
  blocks_t                  stop_blocks_q;
  blocks_t                  stop_next_q;  // stop_blocks_q + 1
  block_line_t              stop_lines_q;
  logic                     requested_q;
  logic                     records_requested_q;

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
  // COMMAND SIZE
  // ==========================================================================
  // Record commands run through the blocks of a run and end at 2 KB address
  // boundaries, so a burst is a whole chunk and never meets a 4 KB page edge.
  // The flag lines of the next blocks are requested, several to a command,
  // ahead of the first record command that reaches a block without them.
  localparam int unsigned LEN_W = CHUNK_COUNT_W;

  block_line_t             block_total;
  block_line_t             block_rem;
  logic                    one_left;
  logic                    two_left;
  logic        [LEN_W-1:0] align_room;
  logic        [LEN_W-1:0] base_limit;
  logic        [      8:0] run_rem;
  logic        [      8:0] stop_rem;
  logic                    stopped;
  logic        [LEN_W-1:0] record_burst;
  logic        [LEN_W-1:0] flag_room;
  logic        [LEN_W-1:0] flag_burst;
  logic                    flag_due;
  logic                    run_finish;
  logic                    block_cross;
  logic        [      7:0] stop_offset;

  assign one_left = (blocks_left_q == blocks_t'(1));
  assign two_left = (blocks_left_q == blocks_t'(2));
  assign block_total = one_left ? last_lines_q : config_leaf.block_stride;
  assign block_rem = block_total - offset_q;

  // Lines left in the run, exact when under a burst
  always_comb begin
    if (one_left) begin
      run_rem = 9'(block_rem);
    end else if (two_left) begin
      run_rem = 9'(block_rem) + 9'(last_lines_q);
    end else begin
      run_rem = 9'(CMD_MAX_LINES);
    end
  end

  // STOP LINE
  // A re-read of a join group stops at the line of the first record past the
  // group and waits there, since the join either rewinds or releases it.
  assign stop_offset = {1'b0, stop_lines_q} - {1'b0, offset_q};

  always_comb begin
    stop_rem = 9'(CMD_MAX_LINES);
    if (limited_q && (blocks_left_q == stop_blocks_q)) begin
      stop_rem = stop_offset[7] ? '0 : 9'(stop_offset);
    end else if (limited_q && (blocks_left_q == stop_next_q)) begin
      stop_rem = 9'(block_rem) + 9'(stop_lines_q);
    end
  end

  assign stopped = (stop_rem == '0);

  // The first record command of a run is short, so that the tree, which
  // needs a record from every leaf before it can start, starts one latency
  // after a pass begins and not after sixteen full bursts.
  assign align_room = LEN_W'(CMD_MAX_LINES) - LEN_W'(record_line_q[CHUNK_LINE_W-1:0]);
  assign base_limit = records_requested_q ? LEN_W'(CMD_MAX_LINES) : LEN_W'(FIRST_LINES);

  always_comb begin
    record_burst = align_room;
    if (base_limit < record_burst) begin
      record_burst = base_limit;
    end
    if (run_rem < 9'(record_burst)) begin
      record_burst = LEN_W'(run_rem);
    end
    if (stop_rem < 9'(record_burst)) begin
      record_burst = LEN_W'(stop_rem);
    end
  end

  assign flag_due  = (flags_left_q != '0) && ($signed(edge_q) < $signed(EDGE_W'(record_burst)));
  assign flag_room = LEN_W'(CMD_MAX_LINES) - LEN_W'(flag_line_q[CHUNK_LINE_W-1:0]);

  always_comb begin
    flag_burst = config_leaf.wide ? LEN_W'(FLAG_BURST_WIDE) : LEN_W'(FLAG_BURST);
    if (flags_left_q < blocks_t'(flag_burst)) begin
      flag_burst = LEN_W'(flags_left_q);
    end
    if (flag_room < flag_burst) begin
      flag_burst = flag_room;
    end
  end

  assign block_cross = (7'(record_burst) >= block_rem);
  assign run_finish  = (one_left || two_left) && (9'(record_burst) == run_rem);

  // ==========================================================================
  // COMMANDS
  // ==========================================================================
  logic                  issue_flag;
  logic                  issue_records;
  logic [CMD_LINE_W-1:0] issue_lines;

  assign active = (state_q == FILL_RUN) && !stopped && !(flag_due && !flag_space);
  // Flag lines come before the records, so first place lasts until the first
  // record lines are requested.
  assign first = active && !records_requested_q;
  assign wants = !clear && !abort && !cmd_valid && active;
  assign issue_flag = wants && grant && flag_due;
  assign issue_records = wants && grant && !flag_due;
  assign issue_lines = flag_due ? CMD_LINE_W'(flag_burst) : CMD_LINE_W'(record_burst);

  always_comb begin
    request = '0;
    request.lines = chunk_count_t'(issue_lines);
    request.flag = flag_due;
    request.run_first = !requested_q;
    request.key_first = !flag_due && !records_requested_q;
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
      cmd.address <= {(issue_flag ? flag_line_q : record_line_q), {LINE_OFFSET_W{1'b0}}};
      cmd.lines <= 32'(issue_lines);
    end
  end

  // ==========================================================================
  // RUN WALK
  // ==========================================================================
  block_line_t start_lines;
  logic [EDGE_W-1:0] flag_edge_lines;

  assign start_lines = skip_lines(config_leaf.wide, next_q.skip);
  assign flag_edge_lines = config_leaf.wide ? (EDGE_W'(flag_burst) << 6) + (EDGE_W'(flag_burst) << 5) :
      EDGE_W'(flag_burst) << 6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FILL_IDLE;
    end else if (clear || abort) begin
      state_q <= FILL_IDLE;
    end else begin
      unique case (state_q)
        FILL_IDLE: begin
          if (take_run && !next_q.empty) begin
            state_q <= FILL_RUN;
          end
        end
        FILL_RUN: begin
          if (issue_records && run_finish) begin
            state_q <= FILL_IDLE;
          end
        end
        default: state_q <= FILL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      FILL_IDLE: begin
        if (take_run) begin
          record_line_q <= next_q.block_line + line_addr_t'(start_lines);
          flag_line_q   <= next_q.flag_line;
          blocks_left_q <= next_q.blocks;
          flags_left_q  <= next_q.blocks;
          offset_q      <= start_lines;
          edge_q        <= EDGE_W'(0) - EDGE_W'(start_lines);
          last_lines_q  <= record_lines(config_leaf.wide, next_q.last_records);
          stop_blocks_q <= next_q.stop_blocks;
          stop_next_q   <= next_q.stop_blocks + 1'b1;
          stop_lines_q  <= next_q.stop_lines;
        end
      end
      FILL_RUN: begin
        if (issue_flag) begin
          flag_line_q  <= flag_line_q + line_addr_t'(flag_burst);
          flags_left_q <= flags_left_q - blocks_t'(flag_burst);
          edge_q       <= edge_q + flag_edge_lines;
        end
        if (issue_records) begin
          record_line_q <= record_line_q + line_addr_t'(record_burst);
          edge_q        <= edge_q - EDGE_W'(record_burst);
          if (block_cross) begin
            blocks_left_q <= blocks_left_q - 1'b1;
            offset_q      <= 7'(record_burst) - block_rem;
          end else begin
            offset_q <= offset_q + 7'(record_burst);
          end
        end
      end
      default: ;
    endcase
  end

  assign idle = (state_q == FILL_IDLE) && !next_valid_q && !cmd_valid;

endmodule
