// Compares the job's output capacities with what the counted rows need.
module rh_partition_size_check
  import rh_partition_pkg::*;
(
    input  logic            clk,
    input  logic            enable,        // held for four cycles, the result is then valid
    input  logic [    63:0] rows,
    input  logic            key1_enable,
    input  logic            output_nulls,
    input  logic [PART_W:0] fanout,
    input  logic [    63:0] capacity0,
    input  logic [    63:0] capacity1,
    input  logic [    63:0] capacity2,
    output logic            too_small
);

  // Output 0 needs rows times the record size, output 1 the offset table and
  // output 2 a byte per row. The product and the compares take two steps each.
  localparam int unsigned NEED_W = 68;
  localparam int unsigned NEED_HALF_W = NEED_W / 2;
  localparam int unsigned TABLE_W = 13;

  logic [  NEED_HALF_W:0] need_low_q;
  logic [NEED_HALF_W-1:0] sixteen_high_q;
  logic [NEED_HALF_W-1:0] eight_high_q;
  logic [     NEED_W-1:0] need0_q;
  logic [     NEED_W-1:0] sixteen;
  logic [     NEED_W-1:0] eight;
  logic                   need0_above_high_q;
  logic                   need0_equal_high_q;
  logic                   need0_above_low_q;
  logic                   need2_above_high_q;
  logic                   need2_equal_high_q;
  logic                   need2_above_low_q;
  logic                   table_short_q;
  logic                   too_many_q;
  logic [    TABLE_W-1:0] table_bytes;

  assign sixteen = NEED_W'(rows) << 4;
  assign eight = key1_enable ? (NEED_W'(rows) << 3) : '0;
  assign table_bytes = TABLE_W'(fanout + 1'b1) << 3;

  always_ff @(posedge clk) begin
    if (enable) begin
      need_low_q <= {1'b0, sixteen[NEED_HALF_W-1:0]} + {1'b0, eight[NEED_HALF_W-1:0]};
      sixteen_high_q <= sixteen[NEED_W-1:NEED_HALF_W];
      eight_high_q <= eight[NEED_W-1:NEED_HALF_W];
      need0_q <= {
        sixteen_high_q + eight_high_q + NEED_HALF_W'(need_low_q[NEED_HALF_W]),
        need_low_q[NEED_HALF_W-1:0]
      };
      need0_above_high_q <= need0_q[NEED_W-1:32] > (NEED_W - 32)'(capacity0[63:32]);
      need0_equal_high_q <= need0_q[NEED_W-1:32] == (NEED_W - 32)'(capacity0[63:32]);
      need0_above_low_q <= need0_q[31:0] > capacity0[31:0];
      need2_above_high_q <= rows[63:32] > capacity2[63:32];
      need2_equal_high_q <= rows[63:32] == capacity2[63:32];
      need2_above_low_q <= rows[31:0] > capacity2[31:0];
      table_short_q <= (capacity1[63:TABLE_W] == '0) && (capacity1[TABLE_W-1:0] < table_bytes);
      too_many_q <= rows[63:COUNT_W] != '0;
    end
  end

  assign too_small = too_many_q || table_short_q || need0_above_high_q ||
      (need0_equal_high_q && need0_above_low_q) ||
      (output_nulls && (need2_above_high_q || (need2_equal_high_q && need2_above_low_q)));

endmodule
