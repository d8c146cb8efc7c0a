// Predicate evaluation over eight row lanes, with every compare split over two stages.
module rh_filter_eval
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job settings, held from the job's start to its end
    input predicate_t [NUM_PREDICATES-1:0]      predicates,
    input logic       [NUM_SET_VALUES-1:0][63:0] set_values,

    // Decoder rows
    input  logic      in_valid,
    output logic      in_ready,
    input  row_beat_t in_beat,

    // Rows with their selection
    output logic                 out_valid,
    input  logic                 out_ready,
    output row_beat_t            out_beat,
    output logic [ROW_LANES-1:0] out_select
);

  localparam int unsigned NUM_FILTER_COLUMNS = 3;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned SET_COUNT_W = 5;

  // Halves of one 64-bit compare against a bound
  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
    logic low_equal;
  } split_compare_t;

  typedef struct packed {
    split_compare_t                            to_lo;
    split_compare_t                            to_hi;
    logic                                      is_null;
  } lane_compare_t;

  // ==========================================================================
  // SET PREDICATE MASKS
  // ==========================================================================
  // Set value i takes part when i is below the predicate's count.
  logic [NUM_PREDICATES-1:0][NUM_SET_VALUES-1:0] set_mask;

  always_comb begin
    for (int predicate = 0; predicate < NUM_PREDICATES; predicate++) begin
      for (int index = 0; index < NUM_SET_VALUES; index++) begin
        set_mask[predicate][index] =
            SET_COUNT_W'(index) < predicates[predicate].hi[SET_COUNT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // STAGE 1: HALF COMPARES AND SET EQUALITY
  // ==========================================================================
  logic                                                                         valid_s1_q;
  row_beat_t                                                                    beat_s1_q;
  lane_compare_t [ROW_LANES-1:0][NUM_PREDICATES-1:0]                            compare_s1_q;
  logic          [ROW_LANES-1:0][NUM_FILTER_COLUMNS-1:0][NUM_SET_VALUES-1:0]    set_equal_s1_q;
  logic                                                                         advance_s1;

  logic                                                                         valid_s2_q;
  logic                                                                         advance_s2;

  assign advance_s2 = valid_s1_q && (!valid_s2_q || out_ready);
  assign advance_s1 = in_valid && in_ready;
  assign in_ready   = !valid_s1_q || advance_s2;

  function automatic split_compare_t split_compare(logic [63:0] value, logic [63:0] bound);
    split_compare_t result;
    result.high_less  = value[63:HALF_W] < bound[63:HALF_W];
    result.high_equal = value[63:HALF_W] == bound[63:HALF_W];
    result.low_less   = value[HALF_W-1:0] < bound[HALF_W-1:0];
    result.low_equal  = value[HALF_W-1:0] == bound[HALF_W-1:0];
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Each helper reads only the fields of its own compare or column.
  function automatic logic [63:0] column_value(row_t row, logic [1:0] column);
    unique case (column)
      2'd0:    return row.key0;
      2'd1:    return row.key1;
      default: return row.filter_value;
    endcase
  endfunction

  function automatic logic column_null(row_t row, logic [1:0] column);
    unique case (column)
      2'd0:    return row.key0_null;
      2'd1:    return row.key1_null;
      default: return row.filter_null;
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else if (flush) begin
      valid_s1_q <= 1'b0;
    end else if (in_ready) begin
      valid_s1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s1) begin
      beat_s1_q <= in_beat;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        for (int predicate = 0; predicate < NUM_PREDICATES; predicate++) begin
          compare_s1_q[lane][predicate].to_lo <= split_compare(
              column_value(in_beat.rows[lane], predicates[predicate].column),
              predicates[predicate].lo);
          compare_s1_q[lane][predicate].to_hi <= split_compare(
              column_value(in_beat.rows[lane], predicates[predicate].column),
              predicates[predicate].hi);
          compare_s1_q[lane][predicate].is_null <= column_null(
              in_beat.rows[lane], predicates[predicate].column);
        end
        for (int column = 0; column < NUM_FILTER_COLUMNS; column++) begin
          for (int index = 0; index < NUM_SET_VALUES; index++) begin
            set_equal_s1_q[lane][column][index] <=
                column_value(in_beat.rows[lane], 2'(column)) == set_values[index];
          end
        end
      end
    end
  end

  // ==========================================================================
  // STAGE 2: PREDICATE RESULTS
  // ==========================================================================
  row_beat_t                 beat_s2_q;
  logic      [ROW_LANES-1:0] select_s2_q;
  logic      [ROW_LANES-1:0] select_s1;

  function automatic logic less_than(split_compare_t compare);
    return compare.high_less || (compare.high_equal && compare.low_less);
  endfunction

  function automatic logic equal_to(split_compare_t compare);
    return compare.high_equal && compare.low_equal;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A predicate on a null value never holds.
  always_comb begin
    for (int lane = 0; lane < ROW_LANES; lane++) begin
      select_s1[lane] = beat_s1_q.lane_valid[lane];
      for (int predicate = 0; predicate < NUM_PREDICATES; predicate++) begin
        logic holds;
        lane_compare_t compare;
        compare = compare_s1_q[lane][predicate];
        unique case (predicates[predicate].op)
          PRED_RANGE: begin
            holds = !less_than(compare.to_lo)
                && (less_than(compare.to_hi) || equal_to(compare.to_hi));
          end
          PRED_EQUAL: holds = equal_to(compare.to_lo);
          PRED_UNEQUAL: holds = !equal_to(compare.to_lo);
          default: begin
            holds = |(set_equal_s1_q[lane][predicates[predicate].column] & set_mask[predicate]);
          end
        endcase
        if (predicates[predicate].enable && (compare.is_null || !holds)) begin
          select_s1[lane] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else if (flush) begin
      valid_s2_q <= 1'b0;
    end else if (!valid_s2_q || out_ready) begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s2) begin
      beat_s2_q   <= beat_s1_q;
      select_s2_q <= select_s1;
    end
  end

  assign out_valid  = valid_s2_q;
  assign out_beat   = beat_s2_q;
  assign out_select = select_s2_q;

endmodule
