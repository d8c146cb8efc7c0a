// Read commands of one leaf, block by block, each issued only when the leaf region can take it.
module rh_sort_leaf_fill
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned LEAF = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,  // drop the runs, keep a command already offered
    input logic         abort,  // drop everything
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

    // Region credit
    input  leaf_count_t free,
    input  logic        hold,   // leave the read engine to leaves the tree is draining
    output logic        wants,  // the leaf has commands left to issue
    output logic        reserve_valid,
    output logic [CMD_LINE_W-1:0] reserve_lines,

    // Read engine
    output logic    cmd_valid,
    input  logic    cmd_ready,
    output rd_cmd_t cmd,

    output logic idle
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
  logic        cmd_free;

  assign cmd_free = !cmd_valid || cmd_ready;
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
  block_line_t remaining;
  logic [CMD_LINE_W-1:0] record_burst;
  logic record_last;
  logic issue_flag;
  logic issue_records;
  line_addr_t flag_address;

  assign remaining = block_lines_q - offset_q;
  assign record_burst = (remaining > block_line_t'(CMD_MAX_LINES)) ? CMD_LINE_W'(CMD_MAX_LINES) :
      CMD_LINE_W'(remaining);
  assign record_last = (remaining <= block_line_t'(CMD_MAX_LINES));
  assign flag_address = config_leaf.split ? flag_line_q :
      block_line_q + line_addr_t'(block_lines_q);

  assign wants = (state_q != FILL_IDLE);
  assign issue_flag = !clear && !abort && !hold && (state_q == FILL_FLAG) && cmd_free &&
      (free != '0);
  assign issue_records = !clear && !abort && !hold && (state_q == FILL_RECORDS) && cmd_free &&
      (free >= leaf_count_t'(record_burst));

  assign reserve_valid = issue_flag || issue_records;
  assign reserve_lines = issue_flag ? CMD_LINE_W'(1) : record_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (abort) begin
      cmd_valid <= 1'b0;
    end else if (clear) begin
      cmd_valid <= cmd_valid && !cmd_ready;
    end else if (issue_flag || issue_records) begin
      cmd_valid <= 1'b1;
    end else if (cmd_ready) begin
      cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear && !abort && (issue_flag || issue_records)) begin
      cmd.stream  <= stream_t'(STREAM_LEAF + LEAF);
      cmd.job     <= job;
      cmd.address <= {(issue_flag ? flag_address : block_line_q + line_addr_t'(offset_q)),
                      {LINE_OFFSET_W{1'b0}}};
      cmd.lines   <= 32'(reserve_lines);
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
        end
      end
      FILL_BLOCK: begin
        block_lines_q <= record_lines(config_leaf.wide, block_records);
        offset_q      <= '0;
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

  assign idle = (state_q == FILL_IDLE) && !next_valid_q && !cmd_valid;

endmodule
