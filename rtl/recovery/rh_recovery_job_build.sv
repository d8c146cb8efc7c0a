// Descriptor and parameters of the next internal job of a recovery.
module rh_recovery_job_build
  import rh_pkg::*;
  import rh_frontend_pkg::*;
  import rh_recovery_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that shape the internal jobs are read.
    input  job_dispatch_t                                     probe,
    input  build_record_t                                     build,
    input  logic          [RCV_REGS-1:RCV_FIRST_STORED][63:0] work,
    // verilator lint_on UNUSEDSIGNAL
    input  rcv_job_e                                          job_kind,
    input  logic          [            RCV_LEVEL_W-1:0]       level,
    input  logic                                              fallback,
    input  logic          [            RCV_INDEX_W-1:0]       index,
    output job_dispatch_t                                     job_next,
    output rcv_field_t                                        field_next
);

  logic key1_enable;
  join_e join_type;
  logic reads_level;
  logic [5:0] gather_shift;

  assign key1_enable = probe.params.config_word.key1_enable;
  assign join_type   = probe.desc.control.join_type;

  job_config_t build_decode;

  // A build input is decoded as its own BUILD decoded it. Seed and KEY1_ENABLE
  // are the PROBE's, which must match by rule.
  always_comb begin
    build_decode                  = '0;
    build_decode.key1_enable      = key1_enable;
    build_decode.key0_signed      = build.config_word.key0_signed;
    build_decode.key1_signed      = build.config_word.key1_signed;
    build_decode.side_a_records   = build.config_word.side_a_records;
    build_decode.side_a_rowid_col = build.config_word.side_a_rowid_col;
    build_decode.side_a_nulls     = build.config_word.side_a_nulls;
  end
  assign reads_level  = (job_kind == JOB_BUILD) || (job_kind == JOB_PROBE)
                      || (job_kind == JOB_SPLIT_BUILD) || (job_kind == JOB_SPLIT_PROBE);

  // The gather splits on the field it filters on, so every kept row lands in
  // one partition and the copy keeps its order.
  assign gather_shift = 6'({level - 1'b1, 2'b00});

  function automatic column_t make_column(input logic [63:0] address, input logic [63:0] length);
    column_t column;
    column.address = address;
    column.length  = length;
    return column;
  endfunction

  function automatic buffer_t make_buffer(input logic [63:0] address, input logic [63:0] capacity);
    buffer_t buffer;
    buffer.address  = address;
    buffer.capacity = capacity;
    return buffer;
  endfunction

  always_comb begin
    buffer_t output0;

    job_next                                = '0;
    job_next.ring                           = probe.ring;
    job_next.job                            = probe.job;
    job_next.desc_address                   = probe.desc_address;
    job_next.desc.status.own                = 1'b1;
    job_next.desc.status.code               = CC_PENDING;
    job_next.desc.control.join_type         = join_type;
    job_next.params.hash_seed               = probe.params.hash_seed;
    job_next.params.config_word.key1_enable = key1_enable;
    job_next.params.config_word.key0_signed = probe.params.config_word.key0_signed;
    job_next.params.config_word.key1_signed = probe.params.config_word.key1_signed;
    output0                                 = probe.params.scratch;

    unique case (job_kind)
      // Row counts: one predicate that never holds selects nothing and writes nothing
      JOB_COUNT_BUILD, JOB_COUNT_PROBE: begin
        job_next.desc.control.opcode = OP_FILTER;
        if (job_kind == JOB_COUNT_BUILD) begin
          job_next.params.side_a_columns    = build.columns;
          job_next.params.side_a_rowid_base = build.rowid_base;
          job_next.params.config_word       = build_decode;
        end else begin
          job_next.params.side_a_columns               = probe.params.side_a_columns;
          job_next.params.side_a_rowid_base            = probe.params.side_a_rowid_base;
          job_next.params.config_word.side_a_records   = probe.params.config_word.side_a_records;
          job_next.params.config_word.side_a_rowid_col = probe.params.config_word.side_a_rowid_col;
          job_next.params.config_word.side_a_nulls     = probe.params.config_word.side_a_nulls;
        end
        job_next.params.predicates[0].enable = 1'b1;
        job_next.params.predicates[0].column = 2'd0;
        job_next.params.predicates[0].op     = PRED_SET;
        job_next.params.predicates[0].hi     = '0;
      end

      // Copies into one record stream per side, with null arrays
      JOB_COPY_BUILD: begin
        job_next.desc.control.opcode             = OP_FILTER;
        job_next.params.side_a_columns           = build.columns;
        job_next.params.side_a_rowid_base        = build.rowid_base;
        job_next.params.config_word              = build_decode;
        job_next.params.config_word.output_nulls = 1'b1;
        output0                                  = make_buffer(work[R_BRADDR], work[R_CRCAP]);
        job_next.params.output2                  = make_buffer(work[R_BNADDR], work[R_CNCAP]);
      end
      JOB_COPY_PROBE: begin
        job_next.desc.control.opcode                 = OP_FILTER;
        job_next.params.side_a_columns               = probe.params.side_a_columns;
        job_next.params.side_a_rowid_base            = probe.params.side_a_rowid_base;
        job_next.params.config_word.side_a_records   = probe.params.config_word.side_a_records;
        job_next.params.config_word.side_a_rowid_col = probe.params.config_word.side_a_rowid_col;
        job_next.params.config_word.side_a_nulls     = probe.params.config_word.side_a_nulls;
        job_next.params.config_word.output_nulls     = 1'b1;
        output0                                      = make_buffer(work[R_PRADDR], work[R_PR]);
        job_next.params.output2                      = make_buffer(work[R_PNADDR], work[R_PN]);
      end

      // Splits of a sub-partition into the level below
      JOB_SPLIT_BUILD, JOB_SPLIT_PROBE: begin
        job_next.desc.control.opcode               = OP_PARTITION;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.config_word.output_nulls   = 1'b1;
        job_next.params.config_word.fanout_log2    = 4'(RCV_FANOUT_LOG2);
        job_next.params.config_word.radix_shift    = fallback ? gather_shift : 6'({level, 2'b00});
        job_next.params.output1                    = make_buffer(work[R_SB1], 64'(RCV_TABLE_BYTES));
        if (job_kind == JOB_SPLIT_BUILD) begin
          job_next.params.side_a_columns[COL_KEY0] = make_column(work[R_BRADDR], work[R_BRLEN]);
          job_next.params.side_a_columns[COL_KEY1] = make_column(work[R_BNADDR], work[R_BNLEN]);
          output0 = make_buffer(work[R_SB0], work[R_BR]);
          job_next.params.output2 = make_buffer(work[R_SB2], work[R_BN]);
        end else begin
          job_next.params.side_a_columns[COL_KEY0] = make_column(work[R_PRADDR], work[R_PRLEN]);
          job_next.params.side_a_columns[COL_KEY1] = make_column(work[R_PNADDR], work[R_PNLEN]);
          output0 = make_buffer(work[R_SB0], work[R_PR]);
          job_next.params.output2 = make_buffer(work[R_SB2], work[R_PN]);
        end
      end

      // Join of one sub-partition
      JOB_BUILD: begin
        job_next.desc.control.opcode               = OP_BUILD;
        job_next.desc.control.new_table            = 1'b1;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_BRADDR], work[R_BRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_BNADDR], work[R_BNLEN]);
      end
      JOB_PROBE: begin
        job_next.desc.control.opcode               = OP_PROBE;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_PRADDR], work[R_PRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_PNADDR], work[R_PNLEN]);
        output0                                    = make_buffer(work[R_OADDR], work[R_OCAP]);
      end
      default: begin
        job_next.desc.control.opcode               = OP_SMJ;
        job_next.params.config_word.side_a_records = 1'b1;
        job_next.params.config_word.side_a_nulls   = 1'b1;
        job_next.params.config_word.side_b_records = 1'b1;
        job_next.params.config_word.side_b_nulls   = 1'b1;
        job_next.params.side_a_columns[COL_KEY0]   = make_column(work[R_PRADDR], work[R_PRLEN]);
        job_next.params.side_a_columns[COL_KEY1]   = make_column(work[R_PNADDR], work[R_PNLEN]);
        job_next.params.side_b_columns[COL_KEY0]   = make_column(work[R_BRADDR], work[R_BRLEN]);
        job_next.params.side_b_columns[COL_KEY1]   = make_column(work[R_BNADDR], work[R_BNLEN]);
        job_next.params.scratch                    = make_buffer(work[R_SMJB], work[R_SMJC]);
        output0                                    = make_buffer(work[R_OADDR], work[R_OCAP]);
      end
    endcase

    // A BUILD or PROBE ignores slot 3, so a copy must not take it as a filter column
    job_next.params.side_a_columns[COL_FILTER] = '0;

    // Internal jobs run in ring mode, so output 0 is BUFFER2 and word 20 both
    job_next.desc.buffer2                      = output0.address;
    job_next.params.output0                    = output0;

    field_next.enable                          = reads_level && (level != '0);
    field_next.shift                           = 6'({level - 1'b1, 2'b00});
    field_next.index                           = index;
  end

endmodule
