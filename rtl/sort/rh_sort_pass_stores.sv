// Where run formation, each merge pass and the join pass of the current side read and write.
module rh_sort_pass_stores
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input line_addr_t             scratch_line,
    input logic       [     63:0] scratch_capacity,
    input line_addr_t             output0_line,
    input logic       [     63:0] output0_capacity,
    input line_addr_t             output2_line,
    input logic       [     63:0] output2_capacity,
    input logic                   smj,
    input logic                   side,
    input logic                   side_records,      // the side is a record stream
    input logic                   output_nulls,
    input line_addr_t [      3:0] part_line,         // SMJ scratch parts
    input logic       [     63:0] part_capacity,
    input line_addr_t             flag_area,
    input blocks_t                total_blocks,
    input logic       [      3:0] pass,              // 1 to passes while merging
    input logic       [      3:0] passes,

    output store_t formation_store,
    output store_t source_store,
    output store_t pass_dest,
    output store_t join_store
);

  store_t scratch_store;
  store_t split_store;
  store_t final_store;
  store_t [3:0] part_store;

  always_comb begin
    scratch_store = '0;
    scratch_store.layout = LAYOUT_BLOCKS;
    scratch_store.record_line = scratch_line;
    scratch_store.record_capacity = scratch_capacity;

    split_store = '0;
    split_store.layout = LAYOUT_SPLIT;
    split_store.record_line = output0_line;
    split_store.flag_line = flag_area;
    split_store.record_capacity = output0_capacity;
    split_store.flag_capacity = 64'(total_blocks) << LINE_OFFSET_W;

    final_store = '0;
    final_store.layout = LAYOUT_FINAL;
    final_store.record_line = output0_line;
    final_store.flag_line = output2_line;
    final_store.record_capacity = output0_capacity;
    final_store.flag_capacity = output_nulls ? output2_capacity : '0;

    join_store = final_store;
    join_store.layout = LAYOUT_JOIN;
    join_store.flag_capacity = '0;

    for (int unsigned part = 0; part < 4; part++) begin
      part_store[part] = '0;
      part_store[part].layout = LAYOUT_BLOCKS;
      part_store[part].record_line = part_line[part];
      part_store[part].record_capacity = part_capacity;
    end
  end

  // Store written by pass k of the current side (0 is run formation)
  function automatic store_t pass_store(input logic [3:0] pass_index, input logic [3:0] pass_count,
                                        input logic smj_job, input logic side_index,
                                        input store_t scratch_area, input store_t split_area,
                                        input store_t final_area, input store_t [3:0] part_areas);
    if (smj_job) begin
      return part_areas[{side_index, pass_index[0]}];
    end
    if (pass_index == pass_count) begin
      return final_area;
    end
    return ((pass_count - pass_index) & 4'd1) != '0 ? scratch_area : split_area;
  endfunction

  always_comb begin
    source_store = pass_store(pass - 4'd1, passes, smj, side, scratch_store, split_store,
                              final_store, part_store);
    pass_dest = pass_store(pass, passes, smj, side, scratch_store, split_store, final_store,
                           part_store);
    formation_store = (!side_records && !smj) ? scratch_store :
        pass_store('0, passes, smj, side, scratch_store, split_store, final_store, part_store);
  end

endmodule
