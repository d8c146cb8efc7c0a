// Row offsets of the splits on the recovery walk, and the range of the split being worked on.
module rh_recovery_offsets
  import rh_pkg::*;
  import rh_recovery_pkg::*;
#(
    parameter int unsigned PART_INDEX_W = 9,
    parameter int unsigned PART_ROWS_W  = 44
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [ RCV_LEVEL_W-1:0]                 level,
    input  logic [ RCV_INDEX_W-1:0]                 index,                 // taken at this level
    input  logic [  RCV_ROWS_W-1:0]                 build_rows,
    input  logic [  RCV_ROWS_W-1:0]                 probe_rows,
    input  logic                                    capture,
    input  logic                                    capture_side,
    input  logic [PART_INDEX_W-1:0]                 part_rcv_start_index,
    input  logic [ PART_ROWS_W-1:0]                 part_rcv_start_rows,
    output logic [             1:0][RCV_ROWS_W-1:0] range_first_q,
    output logic [             1:0][RCV_ROWS_W-1:0] range_after_q
);

  localparam int unsigned SIDE_BUILD = 0;

  logic [RCV_LEVELS:1][           1:0][RCV_ENTRIES-1:0][RCV_ROWS_W-1:0] offsets_q;
  logic [         1:0][RCV_ROWS_W-1:0]                                  range_first;
  logic [         1:0][RCV_ROWS_W-1:0]                                  range_after;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      if (level == '0) begin
        range_first[side] = '0;
        range_after[side] = (side == SIDE_BUILD) ? build_rows : probe_rows;
      end else begin
        range_first[side] = offsets_q[level][side][index];
        range_after[side] = offsets_q[level][side][RCV_ENTRY_W'(index)+1'b1];
      end
    end
  end

  // The offset lookup is registered, so a step of the walk passes through
  // RCV_SEEK before its range is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_first_q <= '0;
      range_after_q <= '0;
    end else begin
      range_first_q <= range_first;
      range_after_q <= range_after;
    end
  end

  always_ff @(posedge clk) begin
    if (capture && (part_rcv_start_index <= PART_INDEX_W'(RCV_FANOUT))) begin
      offsets_q[level+1'b1][capture_side][part_rcv_start_index[RCV_ENTRY_W-1:0]] <=
          RCV_ROWS_W'(part_rcv_start_rows);
    end
  end

endmodule
