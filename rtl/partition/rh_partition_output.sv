// Merges the offset table, buffer lines and null lines onto the write engine's data line port.
module rh_partition_output
  import rh_pkg::*;
  import rh_partition_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       abort,
    input  job_tag_t   job,
    input  logic       offset_valid,
    output logic       offset_ready,
    input  part_line_t offset_line,
    input  logic       data_valid,
    output logic       data_ready,
    input  part_line_t data_line,
    input  logic       nulls_valid,
    output logic       nulls_ready,
    input  part_line_t nulls_line,
    output logic       part_wr_line_valid,
    input  logic       wr_part_line_ready,
    output wr_line_t   part_wr_line,
    output logic       busy                 // a line waits for the write engine
);

  // The offset table goes first. Buffer lines and null lines then take turns.
  logic       out_valid_q;
  part_line_t out_line_q;
  logic       out_load;
  logic       null_turn_q;
  logic       take_offset;
  logic       take_data;
  logic       take_nulls;

  assign out_load = !out_valid_q || wr_part_line_ready;
  assign take_offset = out_load && offset_valid;
  assign take_data = out_load && !offset_valid && data_valid && (!nulls_valid || !null_turn_q);
  assign take_nulls = out_load && !offset_valid && nulls_valid && (!data_valid || null_turn_q);
  assign offset_ready = take_offset;
  assign data_ready = take_data;
  assign nulls_ready = take_nulls;
  assign busy = out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      null_turn_q <= 1'b0;
    end else if (abort) begin
      out_valid_q <= 1'b0;
      null_turn_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= take_offset || take_data || take_nulls;
      end
      if (take_data) begin
        null_turn_q <= 1'b1;
      end else if (take_nulls) begin
        null_turn_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_offset) begin
      out_line_q <= offset_line;
    end else if (take_data) begin
      out_line_q <= data_line;
    end else if (take_nulls) begin
      out_line_q <= nulls_line;
    end
  end

  always_comb begin
    part_wr_line_valid = out_valid_q;
    part_wr_line.kind = WR_KIND_DATA;
    part_wr_line.job = job;
    part_wr_line.ring = '0;
    part_wr_line.address = {out_line_q.line, LINE_OFFSET_W'(0)};
    part_wr_line.data = out_line_q.data;
    part_wr_line.strobe = out_line_q.strobe;
  end

endmodule
