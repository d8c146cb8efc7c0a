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
    output logic       busy,                // a line waits for the write engine
    output logic       parity_error         // a line was dropped on its parity last cycle
);

  // The offset table goes first. Buffer lines and null lines then take turns.
  // A second register takes the line offered while the write engine stalls,
  // so the ready outputs come from flops and the write engine's ready goes
  // no further than this module.
  logic       out_valid_q;
  part_line_t out_line_q;
  logic       out_parity_q;
  logic       skid_valid_q;
  part_line_t skid_line_q;
  logic       skid_parity_q;
  logic       out_bad;
  logic       out_send;
  logic       parity_error_q;
  logic       accept;
  logic       out_take;
  logic       null_turn_q;
  logic       take_offset;
  logic       take_data;
  logic       take_nulls;
  part_line_t take_line;

  // PARITY
  // The parity moves with its line from the skid to the output register, so
  // one check at the output covers both. A damaged line is dropped there and
  // never offered to the write engine.
  logic       take_parity;

  assign take_parity = ^take_line;
  assign out_bad = out_parity_q ^ (^out_line_q);
  assign out_send = out_valid_q && !out_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= out_valid_q && out_bad && !abort;
    end
  end

  assign parity_error = parity_error_q;

  assign accept = !skid_valid_q;
  assign out_take = out_valid_q && (wr_part_line_ready || out_bad);
  assign take_offset = accept && offset_valid;
  assign take_data = accept && !offset_valid && data_valid && (!nulls_valid || !null_turn_q);
  assign take_nulls = accept && !offset_valid && nulls_valid && (!data_valid || null_turn_q);
  assign offset_ready = take_offset;
  assign data_ready = take_data;
  assign nulls_ready = take_nulls;
  assign busy = out_valid_q || skid_valid_q;

  always_comb begin
    take_line = nulls_line;
    if (take_offset) begin
      take_line = offset_line;
    end else if (take_data) begin
      take_line = data_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      null_turn_q  <= 1'b0;
    end else if (abort) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      null_turn_q  <= 1'b0;
    end else begin
      if (!out_valid_q || out_take) begin
        out_valid_q <= skid_valid_q || take_offset || take_data || take_nulls;
      end
      if (out_valid_q && !out_take && !skid_valid_q) begin
        skid_valid_q <= take_offset || take_data || take_nulls;
      end else if (out_take) begin
        skid_valid_q <= 1'b0;
      end
      if (take_data) begin
        null_turn_q <= 1'b1;
      end else if (take_nulls) begin
        null_turn_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!out_valid_q || out_take) begin
      out_line_q   <= skid_valid_q ? skid_line_q : take_line;
      out_parity_q <= skid_valid_q ? skid_parity_q : take_parity;
    end
    if (accept && (out_valid_q && !out_take)) begin
      skid_line_q   <= take_line;
      skid_parity_q <= take_parity;
    end
  end

  always_comb begin
    part_wr_line_valid = out_send;
    part_wr_line.kind = WR_KIND_DATA;
    part_wr_line.job = job;
    part_wr_line.ring = '0;
    part_wr_line.address = {out_line_q.line, LINE_OFFSET_W'(0)};
    part_wr_line.data = out_line_q.data;
    part_wr_line.strobe = out_line_q.strobe;
  end

endmodule
