// Sizes, capacity checks and pass count of one side from its row count, one split add at a time.
module rh_sort_geometry
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic        start,          // one-cycle pulse, inputs held until done
    input logic [63:0] rows,
    input logic        wide,
    input logic        check_output,   // SORT: output 0 and output 2 must hold the rows
    input logic        output_nulls,
    input logic        check_scratch,  // the side uses its scratch region or part
    input logic [63:0] output0_capacity,
    input logic [63:0] output2_capacity,
    input logic [63:0] scratch_capacity,  // the region, or an SMJ part
    input line_addr_t  scratch_line,

    output logic       done,           // one-cycle pulse
    output logic       fits,
    output logic       rows_zero,
    output count_t     last_record,    // rows - 1
    output logic [3:0] merge_passes,
    output line_addr_t flag_area_line,  // past the block layout of these rows in scratch
    output blocks_t    total_blocks
);

  localparam int unsigned HALF_W = 32;

  typedef enum logic [3:0] {
    STEP_RECORD_BYTES = 4'd0,   // rows * 16 (+ rows * 8)
    STEP_PLUS_ROWS    = 4'd1,
    STEP_PLUS_SLACK   = 4'd2,   // + 128
    STEP_OUTPUT0      = 4'd3,   // capacity - bytes, borrow fails
    STEP_OUTPUT2      = 4'd4,
    STEP_SCRATCH      = 4'd5,
    STEP_LAST         = 4'd6,   // rows - 1
    STEP_BLOCK_64     = 4'd7,   // full blocks * (64 or 96)
    STEP_BLOCK_1      = 4'd8,   // + full blocks
    STEP_BASE         = 4'd9,   // + scratch line
    STEP_PARTIAL      = 4'd10,  // + lines of the partial block
    STEP_DONE         = 4'd11
  } step_e;

  logic busy_q;
  step_e step_q;
  logic half_q;  // 0: low half, 1: high half

  // ==========================================================================
  // SPLIT ADDER
  // ==========================================================================
  logic [63:0] operand_a;
  logic [63:0] operand_b;
  logic        carry_in;
  logic [HALF_W:0] low_sum;
  logic [HALF_W-1:0] low_q;
  logic        low_carry_q;
  logic [HALF_W:0] high_sum;
  logic [63:0] sum;
  logic        carry_out;

  assign low_sum = {1'b0, operand_a[HALF_W-1:0]} + {1'b0, operand_b[HALF_W-1:0]} +
      (HALF_W + 1)'(carry_in);
  assign high_sum = {1'b0, operand_a[63:HALF_W]} + {1'b0, operand_b[63:HALF_W]} +
      (HALF_W + 1)'(low_carry_q);
  assign sum = {high_sum[HALF_W-1:0], low_q};
  assign carry_out = high_sum[HALF_W];

  logic [63:0] record_bytes_q;
  logic [63:0] scratch_bytes_q;
  logic [63:0] running_q;
  logic [63:0] full_blocks;
  logic [BLOCK_W-1:0] partial_records;
  logic [63:0] partial_lines;

  assign full_blocks = rows >> BLOCK_W;
  assign partial_records = rows[BLOCK_W-1:0];
  assign partial_lines = (partial_records == '0) ? '0 :
      64'(record_lines(wide, block_slot_t'(partial_records))) + 64'd1;

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    carry_in = 1'b0;
    unique case (step_q)
      STEP_RECORD_BYTES: begin
        operand_a = rows << 4;
        operand_b = wide ? rows << 3 : '0;
      end
      STEP_PLUS_ROWS: begin
        operand_a = record_bytes_q;
        operand_b = rows;
      end
      STEP_PLUS_SLACK: begin
        operand_a = running_q;
        operand_b = 64'(SORT_SCRATCH_SLACK);
      end
      STEP_OUTPUT0: begin
        operand_a = output0_capacity;
        operand_b = ~record_bytes_q;
        carry_in = 1'b1;
      end
      STEP_OUTPUT2: begin
        operand_a = output2_capacity;
        operand_b = ~rows;
        carry_in = 1'b1;
      end
      STEP_SCRATCH: begin
        operand_a = scratch_capacity;
        operand_b = ~scratch_bytes_q;
        carry_in = 1'b1;
      end
      STEP_LAST: begin
        operand_a = rows;
        operand_b = '1;
      end
      STEP_BLOCK_64: begin
        operand_a = full_blocks << 6;
        operand_b = wide ? full_blocks << 5 : '0;
      end
      STEP_BLOCK_1: begin
        operand_a = running_q;
        operand_b = full_blocks;
      end
      STEP_BASE: begin
        operand_a = running_q;
        operand_b = 64'(scratch_line);
      end
      STEP_PARTIAL: begin
        operand_a = running_q;
        operand_b = partial_lines;
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // STEPS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= STEP_RECORD_BYTES;
      half_q <= 1'b0;
      done   <= 1'b0;
    end else if (abort) begin
      busy_q <= 1'b0;
      step_q <= STEP_RECORD_BYTES;
      half_q <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
        step_q <= STEP_RECORD_BYTES;
        half_q <= 1'b0;
      end else if (busy_q) begin
        half_q <= !half_q;
        if (half_q) begin
          step_q <= step_e'(step_q + 1'b1);
        end
        if (step_q == STEP_DONE) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
          half_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fits <= 1'b1;
    end else if (busy_q && !half_q) begin
      low_q       <= low_sum[HALF_W-1:0];
      low_carry_q <= low_sum[HALF_W];
    end else if (busy_q && half_q) begin
      unique case (step_q)
        STEP_RECORD_BYTES: record_bytes_q <= sum;
        STEP_PLUS_ROWS: running_q <= sum;
        STEP_PLUS_SLACK: scratch_bytes_q <= sum;
        STEP_OUTPUT0: begin
          if (check_output && !carry_out) begin
            fits <= 1'b0;
          end
        end
        STEP_OUTPUT2: begin
          if (check_output && output_nulls && !carry_out) begin
            fits <= 1'b0;
          end
        end
        STEP_SCRATCH: begin
          if (check_scratch && !carry_out) begin
            fits <= 1'b0;
          end
        end
        STEP_LAST: last_record <= count_t'(sum);
        STEP_BLOCK_64, STEP_BLOCK_1, STEP_BASE: running_q <= sum;
        STEP_PARTIAL: flag_area_line <= line_addr_t'(sum);
        default: ;
      endcase
    end
  end

  // Merge passes: one more for every factor of 16 past 256 rows
  always_ff @(posedge clk) begin
    if (start) begin
      rows_zero <= (rows == '0);
      total_blocks <= blocks_t'(full_blocks) + blocks_t'(partial_records != '0);
      merge_passes <= '0;
      for (int unsigned pass = 1; pass < 12; pass++) begin
        // rows > 2^(8 + 4 (pass - 1)) needs at least this many passes
        if ((rows >> (BLOCK_W + 4 * (pass - 1))) > 64'd1 ||
            (((rows >> (BLOCK_W + 4 * (pass - 1))) == 64'd1) &&
             ((rows & ((64'd1 << (BLOCK_W + 4 * (pass - 1))) - 1)) != '0))) begin
          merge_passes <= 4'(pass);
        end
      end
    end
  end

endmodule
