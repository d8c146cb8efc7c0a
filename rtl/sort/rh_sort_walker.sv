// Hands each leaf its runs for a merge pass or a join pass, and restarts side B on a join rewind.
module rh_sort_walker
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Pass
    input logic                        start,           // one-cycle pulse
    input logic                        join_pass,       // leaf 0 side A, leaf 1 side B
    input logic                        fan_in_16,       // else a copy pass through leaf 0
    input logic        [RUN_LOG_W-1:0] run_log,         // input runs hold 2^run_log records
    input store_t                      source,          // merge pass source, join side A
    input store_t                      source_b,        // join side B
    input logic                        records_zero,
    input count_t                      last_record,     // records - 1
    input logic                        records_zero_b,
    input count_t                      last_record_b,
    input block_line_t                 block_stride,

    // Join rewind of side B, once leaf 1 has been cleared
    input  logic        rewind_valid,
    output logic        rewind_ready,
    input  logic [39:0] rewind_index,
    input  logic [39:0] rewind_end,    // first record past the group

    // Leaves
    output logic      [NUM_LEAVES-1:0] run_push,
    input  logic      [NUM_LEAVES-1:0] run_ready,
    output leaf_run_t                  run,

    output logic done  // every run of the pass has been handed out
);

  localparam int unsigned HALF_W = LINE_ADDR_W / 2;

  typedef enum logic [3:0] {
    WALK_IDLE        = 4'd0,
    WALK_SETUP       = 4'd1,
    WALK_PUSH        = 4'd2,
    WALK_ADVANCE_LO  = 4'd3,
    WALK_ADVANCE_HI  = 4'd4,
    WALK_JOIN_A      = 4'd5,
    WALK_JOIN_B      = 4'd6,
    WALK_REWIND      = 4'd7,
    WALK_REWIND_ADD  = 4'd8,
    WALK_REWIND_PUSH = 4'd9
  } walk_state_e;

  walk_state_e state_q;

  // ==========================================================================
  // SPLIT ADDER
  // ==========================================================================
  // Wide sums take two cycles: the low half and its carry, then the high half.
  line_addr_t  sum_a_q;
  line_addr_t  sum_b_q;
  logic        sum_carry_q;  // carry into the low half, then into the high half
  line_addr_t  sum_low;
  logic        sum_low_carry;
  line_addr_t  sum_full;

  assign {sum_low_carry, sum_low[HALF_W-1:0]} = {1'b0, sum_a_q[HALF_W-1:0]} +
      {1'b0, sum_b_q[HALF_W-1:0]} + (HALF_W + 1)'(sum_carry_q);
  assign sum_low[LINE_ADDR_W-1:HALF_W] = sum_a_q[LINE_ADDR_W-1:HALF_W];
  assign sum_full = {
    sum_a_q[LINE_ADDR_W-1:HALF_W] + sum_b_q[LINE_ADDR_W-1:HALF_W] +
                     (LINE_ADDR_W - HALF_W)'(sum_carry_q),
    sum_a_q[HALF_W-1:0]
  };

  // ==========================================================================
  // MERGE PASS STATE
  // ==========================================================================
  logic        [RUN_LOG_W-1:0] block_log_q;  // run_log - 8
  blocks_t                     run_blocks;
  blocks_t                     last_run_blocks_q;
  count_t                      last_index_q;
  count_t                      run_index_q;
  leaf_t                       leaf_q;
  logic                        runs_done_q;
  line_addr_t                  line_q;
  line_addr_t                  flag_q;
  line_addr_t                  run_stride_q;
  logic                        fan_in_16_q;
  logic                        join_pass_q;
  block_slot_t                 last_records_q;
  logic                        real_run;
  logic                        last_run;
  logic                        runs_done_next;

  assign run_blocks = blocks_t'(1) << block_log_q;
  assign real_run = !runs_done_q && (fan_in_16_q || (leaf_q == '0));
  assign last_run = (run_index_q == last_index_q);
  assign runs_done_next = runs_done_q || (real_run && last_run);

  // ==========================================================================
  // REWIND STATE
  // ==========================================================================
  blocks_t                   rewind_block_q;
  blocks_t                   blocks_b_q;
  blocks_t                   rewind_blocks_q;
  logic        [BLOCK_W-1:0] rewind_skip_q;
  line_addr_t                rewind_line_q;
  logic        [        3:0] rewind_step_q;
  block_slot_t               last_records_b_q;
  blocks_t                   end_block_q;
  block_line_t               stop_lines_q;
  blocks_t                   stop_blocks_q;

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic                      push_now;
  leaf_t                     push_leaf;

  always_comb begin
    push_now = 1'b0;
    push_leaf = leaf_q;
    run = '0;
    unique case (state_q)
      WALK_PUSH: begin
        push_now = run_ready[leaf_q];
        run.empty = !real_run;
        run.block_line = line_q;
        run.flag_line = flag_q;
        run.blocks = last_run ? last_run_blocks_q : run_blocks;
        run.last_records = last_run ? last_records_q : block_slot_t'(BLOCK_RECORDS);
      end
      WALK_JOIN_A: begin
        push_leaf = leaf_t'(0);
        push_now = run_ready[0];
        run.empty = records_zero;
        run.block_line = source.record_line;
        run.flag_line = source.flag_line;
        run.blocks = last_run_blocks_q;
        run.last_records = last_records_q;
      end
      WALK_JOIN_B: begin
        push_leaf = leaf_t'(1);
        push_now = run_ready[1];
        run.empty = records_zero_b;
        run.block_line = source_b.record_line;
        run.flag_line = source_b.flag_line;
        run.blocks = blocks_b_q;
        run.last_records = last_records_b_q;
      end
      WALK_REWIND_PUSH: begin
        push_leaf = leaf_t'(1);
        push_now = run_ready[1];
        run.block_line = rewind_line_q;
        run.flag_line = source_b.flag_line;  // join sides are in the block layout
        run.blocks = rewind_blocks_q;
        run.last_records = last_records_b_q;
        run.skip = rewind_skip_q;
        run.limited = 1'b1;
        run.stop_blocks = stop_blocks_q;
        run.stop_lines = stop_lines_q;
      end
      default: ;
    endcase
  end

  always_comb begin
    run_push = '0;
    run_push[push_leaf] = push_now;
  end

  assign rewind_ready = (state_q == WALK_IDLE) && !abort && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      done    <= 1'b0;
    end else if (abort) begin
      state_q <= WALK_IDLE;
      done    <= 1'b0;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (start) begin
            state_q <= WALK_SETUP;
            done    <= 1'b0;
          end else if (rewind_valid) begin
            state_q <= WALK_REWIND;
          end
        end
        WALK_SETUP: begin
          if (join_pass_q) begin
            state_q <= WALK_JOIN_A;
          end else if (records_zero) begin
            state_q <= WALK_IDLE;
            done    <= 1'b1;
          end else begin
            state_q <= WALK_PUSH;
          end
        end
        WALK_PUSH: begin
          if (push_now) begin
            if ((leaf_q == leaf_t'(NUM_LEAVES - 1)) && runs_done_next) begin
              state_q <= WALK_IDLE;
              done    <= 1'b1;
            end else if (real_run) begin
              state_q <= WALK_ADVANCE_LO;
            end
          end
        end
        WALK_ADVANCE_LO: state_q <= WALK_ADVANCE_HI;
        WALK_ADVANCE_HI: state_q <= WALK_PUSH;
        WALK_JOIN_A: begin
          if (push_now) begin
            state_q <= WALK_JOIN_B;
          end
        end
        WALK_JOIN_B: begin
          if (push_now) begin
            state_q <= WALK_IDLE;
            done    <= 1'b1;
          end
        end
        WALK_REWIND: state_q <= WALK_REWIND_ADD;
        WALK_REWIND_ADD: begin
          if (rewind_step_q == 4'd9) begin
            state_q <= WALK_REWIND_PUSH;
          end
        end
        WALK_REWIND_PUSH: begin
          if (push_now) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // DATAPATH
  // ==========================================================================
  // A block stride is 64 or 96 lines, plus one in the block layout, so a
  // block index times the stride is a sum of shifted copies.
  line_addr_t rewind_times_64;
  line_addr_t rewind_times_32;
  line_addr_t rewind_times_1;

  assign rewind_times_64 = line_addr_t'(rewind_block_q) << 6;
  assign rewind_times_32 = block_stride[5] ? line_addr_t'(rewind_block_q) << 5 : '0;
  assign rewind_times_1  = block_stride[0] ? line_addr_t'(rewind_block_q) : '0;

  always_ff @(posedge clk) begin
    unique case (state_q)
      WALK_IDLE: begin
        if (start) begin
          block_log_q      <= run_log - RUN_LOG_W'(BLOCK_W);
          fan_in_16_q      <= fan_in_16;
          join_pass_q      <= join_pass;
          last_index_q     <= last_record >> run_log;
          last_records_q   <= block_slot_t'(last_record[BLOCK_W-1:0]) + 1'b1;
          last_records_b_q <= block_slot_t'(last_record_b[BLOCK_W-1:0]) + 1'b1;
          blocks_b_q       <= blocks_t'(last_record_b >> BLOCK_W) + 1'b1;
          line_q           <= source.record_line;
          flag_q           <= source.flag_line;
          run_stride_q     <= line_addr_t'(block_stride) << (run_log - RUN_LOG_W'(BLOCK_W));
          run_index_q      <= '0;
          leaf_q           <= '0;
          runs_done_q      <= 1'b0;
        end else if (rewind_valid) begin
          rewind_block_q <= blocks_t'(rewind_index >> BLOCK_W);
          rewind_skip_q <= rewind_index[BLOCK_W-1:0];
          rewind_step_q <= '0;
          end_block_q <= blocks_t'(rewind_end >> BLOCK_W);
          stop_lines_q <= record_lines(
              block_stride[5], block_slot_t'(rewind_end[BLOCK_W-1:0]) + 1'b1
          );
        end
      end
      WALK_SETUP: begin
        // Blocks of the last run: the low bits of its last block index, plus one
        last_run_blocks_q <= join_pass_q ? blocks_t'(last_record >> BLOCK_W) + 1'b1 :
            blocks_t'(((last_record >> BLOCK_W) & ((count_t'(1) << block_log_q) - 1'b1)) + 1'b1);
      end
      WALK_PUSH: begin
        if (push_now) begin
          leaf_q      <= leaf_q + 1'b1;
          runs_done_q <= runs_done_next;
          if (real_run) begin
            run_index_q <= run_index_q + 1'b1;
            sum_a_q     <= line_q;
            sum_b_q     <= run_stride_q;
            sum_carry_q <= 1'b0;
          end
        end
      end
      WALK_ADVANCE_LO: begin
        sum_a_q     <= sum_low;
        sum_carry_q <= sum_low_carry;
        flag_q      <= flag_q + line_addr_t'(run_blocks);
      end
      WALK_ADVANCE_HI: begin
        line_q <= sum_full;
      end
      WALK_REWIND: begin
        sum_a_q     <= rewind_times_64;
        sum_b_q     <= rewind_times_32;
        sum_carry_q <= 1'b0;
      end
      WALK_REWIND_ADD: begin
        rewind_step_q <= rewind_step_q + 1'b1;
        unique case (rewind_step_q)
          4'd0, 4'd2, 4'd4, 4'd6, 4'd8: begin
            sum_a_q     <= sum_low;
            sum_carry_q <= sum_low_carry;
          end
          4'd1: begin
            sum_a_q     <= sum_full;
            sum_b_q     <= rewind_times_1;
            sum_carry_q <= 1'b0;
          end
          4'd3: begin
            sum_a_q     <= sum_full;
            sum_b_q     <= source_b.record_line;
            sum_carry_q <= 1'b0;
          end
          4'd5: begin
            // Blocks left: all blocks minus the index, as a sum with the complement
            rewind_line_q <= sum_full;
            sum_a_q       <= line_addr_t'(blocks_b_q);
            sum_b_q       <= ~line_addr_t'(rewind_block_q);
            sum_carry_q   <= 1'b1;
          end
          4'd7: begin
            // Blocks left at the stop block, the same way
            rewind_blocks_q <= blocks_t'(sum_full);
            sum_a_q         <= line_addr_t'(blocks_b_q);
            sum_b_q         <= ~line_addr_t'(end_block_q);
            sum_carry_q     <= 1'b1;
          end
          default: stop_blocks_q <= blocks_t'(sum_full);
        endcase
      end
      default: ;
    endcase
  end

  // Layouts and capacities are the writer's and the leaf fills' concern
  logic unused_source;
  assign unused_source = ^{source.layout, source.record_capacity, source.flag_capacity,
                           source_b.layout, source_b.record_capacity, source_b.flag_capacity};

endmodule
