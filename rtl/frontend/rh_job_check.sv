// Descriptor and parameter checks of a dispatched job, and the unit that runs it.
module rh_job_check
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Ring, tag and the software fields of the descriptor are not checked here.
    input  job_dispatch_t                     job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              holder,       // the job's ring holds the table
    input  table_state_e                      table_state,
    input  logic          [BUILD_COUNT_W-1:0] build_count,
    output logic          [              7:0] check_code,   // CC_PENDING when the job may run
    output logic          [              7:0] check_detail,
    output logic                              check_invalidate,
    output logic                              is_build,
    output logic                              is_probe,
    output logic                              takes_table,
    output exec_e                             exec_select,
    output buffer_t                           output0
);

  localparam int unsigned SET_COUNT_W = 5;
  localparam int unsigned RADIX_FIELD_W = 32;
  localparam int unsigned FANOUT_MIN = 4;
  localparam int unsigned FANOUT_MAX = 8;

  // verilator lint_off UNUSEDSIGNAL
  // The checks read the control word, the buffers, the columns and the unit options.
  descriptor_t  desc;
  param_block_t params;
  // verilator lint_on UNUSEDSIGNAL
  opcode_e      opcode;
  logic         front_failed;
  logic         opcode_bad;
  logic         join_bad;
  logic         misaligned;
  logic         predicate_bad;
  logic         fanout_bad;

  assign desc         = job.desc;
  assign params       = job.params;
  assign opcode       = desc.control.opcode;
  assign is_build     = opcode == OP_BUILD;
  assign is_probe     = opcode == OP_PROBE;
  assign takes_table  = is_build && desc.control.new_table;
  assign front_failed = desc.status.code != CC_PENDING;
  assign opcode_bad   = (opcode < OP_FILTER) || (opcode > OP_SMJ);
  assign join_bad     = ((opcode == OP_PROBE) || (opcode == OP_SMJ))
                      && (desc.control.join_type == join_e'(2'd3));

  always_comb begin
    unique case (opcode)
      OP_FILTER:          exec_select = EXEC_FILTER;
      OP_PARTITION:       exec_select = EXEC_PARTITION;
      OP_SORT, OP_SMJ:    exec_select = EXEC_SORT;
      default:            exec_select = EXEC_TABLE;
    endcase
  end

  always_comb begin
    output0.capacity = params.output0.capacity;
    output0.address  = desc.control.chain ? params.output0.address : desc.buffer2;
  end

  // ==========================================================================
  // ALIGNMENT
  // ==========================================================================
  // Absent columns and buffers (zero length or capacity) are not checked.
  always_comb begin
    misaligned = (output0.address[LINE_OFFSET_W-1:0] != '0) && (output0.capacity != '0);
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if ((params.side_a_columns[column].length != '0)
          && (params.side_a_columns[column].address[LINE_OFFSET_W-1:0] != '0)) begin
        misaligned = 1'b1;
      end
      if ((params.side_b_columns[column].length != '0)
          && (params.side_b_columns[column].address[LINE_OFFSET_W-1:0] != '0)) begin
        misaligned = 1'b1;
      end
    end
    if ((params.output1.capacity != '0) && (params.output1.address[LINE_OFFSET_W-1:0] != '0)) begin
      misaligned = 1'b1;
    end
    if ((params.output2.capacity != '0) && (params.output2.address[LINE_OFFSET_W-1:0] != '0)) begin
      misaligned = 1'b1;
    end
    if ((params.scratch.capacity != '0) && (params.scratch.address[LINE_OFFSET_W-1:0] != '0)) begin
      misaligned = 1'b1;
    end
  end

  // ==========================================================================
  // FILTER PREDICATES AND PARTITION FIELD
  // ==========================================================================
  always_comb begin
    predicate_bad = 1'b0;
    for (int index = 0; index < NUM_PREDICATES; index++) begin
      if (params.predicates[index].enable) begin
        if (params.predicates[index].column == 2'd3) begin
          predicate_bad = 1'b1;
        end
        if ((params.predicates[index].column == 2'd1) && !params.config_word.key1_enable) begin
          predicate_bad = 1'b1;
        end
        if ((params.predicates[index].column == 2'd2)
            && (params.side_a_columns[COL_FILTER].length == '0)) begin
          predicate_bad = 1'b1;
        end
        if ((params.predicates[index].op == PRED_SET)
            && (params.predicates[index].hi[SET_COUNT_W-1:0] > SET_COUNT_W'(NUM_SET_VALUES))) begin
          predicate_bad = 1'b1;
        end
      end
    end
  end

  assign fanout_bad = (params.config_word.fanout_log2 < 4'(FANOUT_MIN))
                    || (params.config_word.fanout_log2 > 4'(FANOUT_MAX))
                    || ((7'(params.config_word.radix_shift) + 7'(params.config_word.fanout_log2))
                        > 7'(RADIX_FIELD_W));

  // ==========================================================================
  // OUTCOME
  // ==========================================================================
  always_comb begin
    check_code   = CC_PENDING;
    check_detail = 8'(UNIT_SEQUENCER);
    if (front_failed) begin
      check_code   = desc.status.code;
      check_detail = desc.status.detail;
    end else if (opcode_bad || join_bad || misaligned) begin
      check_code = CC_DESC_ERROR;
    end else if ((opcode == OP_FILTER) && predicate_bad) begin
      check_code = CC_DESC_ERROR;
    end else if ((opcode == OP_PARTITION) && fanout_bad) begin
      check_code = CC_DESC_ERROR;
    end else if (is_build && !takes_table) begin
      // A marked table goes before the build count, so a ninth BUILD on it
      // leaves the table marked rather than invalid.
      if (!holder || (table_state == TABLE_INVALID)) begin
        check_code = CC_TABLE_ERROR;
      end else if (table_state == TABLE_RECOVERY) begin
        check_code = CC_UNSUPPORTED;
      end else if (build_count == BUILD_COUNT_W'(MAX_BUILDS)) begin
        check_code = CC_TABLE_ERROR;
      end
    end else if (is_probe) begin
      if (!holder || (table_state == TABLE_INVALID)) begin
        check_code = CC_TABLE_ERROR;
      end else if (table_state == TABLE_RECOVERY) begin
        check_code = CC_UNSUPPORTED;
      end
    end
  end

  // A BUILD that fails its checks leaves the table it took or held invalid.
  // The one exception waits for the recovery controller and leaves it alone.
  assign check_invalidate = (check_code != CC_PENDING) && (check_code != CC_UNSUPPORTED)
                          && is_build && (takes_table || holder);

endmodule
