// Job sequence of the sort unit: size checks, run formation, merge passes and the join pass.
module rh_sort_pass_control
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic       job_valid,
    output logic       job_ready,
    input  unit_job_t  job_in,
    input  logic       abort,
    output logic       done_valid,
    output unit_done_t done,

    // Decoder
    output logic       dec_cmd_valid,
    input  logic       dec_cmd_ready,
    output dec_cmd_t   dec_cmd,
    input  logic       dec_done_valid,
    input  logic [NUM_JOB_TAGS-1:0] job_busy,

    // Job fields for the datapath
    output job_tag_t   job,
    output logic       wide,
    output logic       output_nulls,
    output join_e      join_type,

    // Run formation
    output logic       formation,       // drains take their runs from the group fill
    output logic       formation_start,
    input  logic       input_ended,
    input  blocks_t    input_groups,
    input  logic [63:0] input_rows,
    input  logic       groups_done,

    // Merge and join passes
    output logic         reading,       // leaf lines of this job are expected
    output logic         join_mode,     // leaves 0 and 1 feed the join stage
    output leaf_config_t leaf_config,
    output logic         walker_start,
    output logic         walker_join,
    output logic         walker_fan_in_16,
    output logic [RUN_LOG_W-1:0] walker_run_log,
    output store_t       walker_source,
    output store_t       walker_source_b,
    output logic         walker_zero,
    output count_t       walker_last,
    output logic         walker_zero_b,
    output count_t       walker_last_b,

    // Writer
    output logic    writer_start,
    output store_t  writer_dest,
    output logic    writer_runs_known,
    output logic    writer_runs_zero,
    output blocks_t writer_last_run,
    input  logic    writer_done,
    input  logic    writer_poison,

    // Join stage
    output logic        join_start,
    input  logic        join_done,
    input  logic [63:0] join_rows_out,
    input  logic        join_poison,

    // Datapath error that ends the job at once
    input logic       fail,
    input logic [7:0] fail_code,

    input logic corrected,
    output logic idle
);

  typedef enum logic [4:0] {
    ST_IDLE        = 5'd0,
    ST_PARTS       = 5'd1,
    ST_PREPARE     = 5'd2,
    ST_DIVIDE      = 5'd3,
    ST_CHECK_START = 5'd4,
    ST_CHECK_WAIT  = 5'd5,
    ST_SIDE        = 5'd6,
    ST_FORM_CMD    = 5'd7,
    ST_FORM_RUN    = 5'd8,
    ST_FORM_CHECK  = 5'd9,
    ST_PLAN        = 5'd10,
    ST_SETTLE      = 5'd11,
    ST_PASS_START  = 5'd12,
    ST_PASS_RUN    = 5'd13,
    ST_SIDE_DONE   = 5'd14,
    ST_JOIN_SETTLE = 5'd15,
    ST_JOIN_START  = 5'd16,
    ST_JOIN_RUN    = 5'd17,
    ST_ROWS        = 5'd18,
    ST_DONE        = 5'd19,
    ST_FORM_SIZE   = 5'd20
  } state_e;

  state_e state_q;
  unit_job_t job_q;
  logic side_q;           // side being prepared or sorted
  logic smj;
  logic [1:0] settle_q;
  logic [7:0] code_q;
  logic corrected_q;

  assign smj = (job_q.opcode == OP_SMJ);
  assign job = job_q.job;
  assign wide = job_q.params.config_word.key1_enable;
  assign output_nulls = job_q.params.config_word.output_nulls;
  assign join_type = job_q.join_type;
  assign job_ready = (state_q == ST_IDLE);
  assign idle = (state_q == ST_IDLE);

  logic side_records;
  assign side_records = side_q ? job_q.params.config_word.side_b_records :
      job_q.params.config_word.side_a_records;

  // ==========================================================================
  // SPLIT ADDER FOR THE SCRATCH PARTS AND THE ROW TOTAL
  // ==========================================================================
  logic [63:0] add_a;
  logic [63:0] add_b;
  logic        add_high_q;
  logic [31:0] add_low_q;
  logic        add_carry_q;
  logic [32:0] add_low;
  logic [63:0] add_sum;
  logic [1:0]  part_step_q;

  assign add_low = {1'b0, add_a[31:0]} + {1'b0, add_b[31:0]};
  assign add_sum = {add_a[63:32] + add_b[63:32] + 32'(add_carry_q), add_low_q};

  // ==========================================================================
  // SIDES
  // ==========================================================================
  logic [63:0] part_capacity;
  logic [3:0][63:0] part_address_q;
  logic [1:0][63:0] rows_q;
  logic [1:0] rows_zero_q;
  logic [1:0][COUNT_W-1:0] last_record_q;
  logic [1:0][3:0] merge_passes_q;
  line_addr_t flag_area_q;
  blocks_t total_blocks_q;

  assign part_capacity = (job_q.params.scratch.capacity >> 2) & ~64'(LINE_BYTES - 1);

  always_comb begin
    add_a = '0;
    add_b = '0;
    if (state_q == ST_PARTS) begin
      unique case (part_step_q)
        2'd0: begin
          add_a = job_q.params.scratch.address;
          add_b = part_capacity;
        end
        2'd1: begin
          add_a = job_q.params.scratch.address;
          add_b = part_capacity << 1;
        end
        default: begin
          add_a = part_address_q[2];
          add_b = part_capacity;
        end
      endcase
    end else begin
      add_a = rows_q[0];
      add_b = smj ? rows_q[1] : '0;
    end
  end

  // ==========================================================================
  // ROWS OF A RECORD SIDE
  // ==========================================================================
  logic [63:0] side_length;
  logic        divide_done;
  logic [63:0] divide_quotient;

  assign side_length = side_q ? job_q.params.side_b_columns[COL_KEY0].length :
      job_q.params.side_a_columns[COL_KEY0].length;

  rh_sort_row_divide u_divide (
      .clk     (clk),
      .load    (state_q == ST_PREPARE),
      .step    (state_q == ST_DIVIDE),
      .wide    (wide),
      .length  (side_length),
      .done    (divide_done),
      .quotient(divide_quotient)
  );

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  logic geometry_start;
  logic geometry_done;
  logic geometry_fits;
  logic geometry_zero;
  count_t geometry_last;
  logic [3:0] geometry_passes;
  line_addr_t geometry_flag_area;
  blocks_t geometry_blocks;
  logic [63:0] geometry_rows;

  assign geometry_rows = rows_q[side_q];

  rh_sort_geometry u_geometry (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .start           (geometry_start),
      .rows            (geometry_rows),
      .wide            (wide),
      .check_output    (!smj),
      .output_nulls    (output_nulls),
      .check_scratch   (smj || !side_records || (geometry_rows > 64'(SORT_RUN))),
      .output0_capacity(job_q.output0.capacity),
      .output2_capacity(job_q.params.output2.capacity),
      .scratch_capacity(smj ? part_capacity : job_q.params.scratch.capacity),
      .scratch_line    (job_q.params.scratch.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .done            (geometry_done),
      .fits            (geometry_fits),
      .rows_zero       (geometry_zero),
      .last_record     (geometry_last),
      .merge_passes    (geometry_passes),
      .flag_area_line  (geometry_flag_area),
      .total_blocks    (geometry_blocks)
  );

  assign geometry_start = (state_q == ST_CHECK_START) || (state_q == ST_FORM_SIZE);

  // ==========================================================================
  // PASS PLAN
  // ==========================================================================
  // Passes alternate so that the last lands in output 0. Page input forms its
  // runs in scratch, so an even pass count gets a copy pass in front.
  logic [3:0] passes_q;      // merge passes of this side
  logic [3:0] pass_q;        // 1 to passes_q while merging
  logic       copy_first_q;
  logic [RUN_LOG_W-1:0] run_log_q;
  logic       fan_in_16;
  logic       plan_copy;
  logic [3:0] plan_passes;

  assign fan_in_16 = !(copy_first_q && (pass_q == 4'd1));
  assign plan_copy = !smj && !side_records && !merge_passes_q[side_q][0];
  assign plan_passes = rows_zero_q[side_q] ? '0 :
      merge_passes_q[side_q] + 4'(plan_copy);

  line_addr_t [3:0] part_line;
  store_t formation_store;
  store_t source_store;
  store_t pass_dest;
  store_t join_store;
  store_t [1:0] sorted_store_q;  // where each side's sorted run lies

  for (genvar part = 0; part < 4; part++) begin : g_part
    assign part_line[part] = part_address_q[part][AXI_ADDR_W-1:LINE_OFFSET_W];
  end

  rh_sort_pass_stores u_stores (
      .scratch_line    (job_q.params.scratch.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .scratch_capacity(job_q.params.scratch.capacity),
      .output0_line    (job_q.output0.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .output0_capacity(job_q.output0.capacity),
      .output2_line    (job_q.params.output2.address[AXI_ADDR_W-1:LINE_OFFSET_W]),
      .output2_capacity(job_q.params.output2.capacity),
      .smj             (smj),
      .side            (side_q),
      .side_records    (side_records),
      .output_nulls    (output_nulls),
      .part_line       (part_line),
      .part_capacity   (part_capacity),
      .flag_area       (flag_area_q),
      .total_blocks    (total_blocks_q),
      .pass            (pass_q),
      .passes          (passes_q),
      .formation_store (formation_store),
      .source_store    (source_store),
      .pass_dest       (pass_dest),
      .join_store      (join_store)
  );

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  logic form_finished;
  logic dec_done_q;
  logic writer_done_q;
  logic datapath_failed;

  // A failing merge tree or join side may never drain, so the job does not
  // wait for the writer
  assign datapath_failed = fail && ((state_q == ST_FORM_RUN) || (state_q == ST_PASS_START) ||
      (state_q == ST_PASS_RUN) || (state_q == ST_JOIN_START) || (state_q == ST_JOIN_RUN));

  assign form_finished = dec_done_q && groups_done && (writer_done || writer_done_q);

  // A failed join pass keeps its sides on the join until the abort that
  // follows the failure, or the next job, flushes them, so that no side beat
  // is withdrawn unflushed and none reaches the merge tree.
  logic join_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_failed_q <= 1'b0;
    end else if (abort || (job_valid && job_ready)) begin
      join_failed_q <= 1'b0;
    end else if (datapath_failed && ((state_q == ST_JOIN_START) || (state_q == ST_JOIN_RUN))) begin
      join_failed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      dec_cmd_valid <= 1'b0;
      done_valid    <= 1'b0;
      dec_done_q    <= 1'b0;
      writer_done_q <= 1'b0;
      corrected_q   <= 1'b0;
    end else if (abort) begin
      state_q       <= ST_IDLE;
      dec_cmd_valid <= 1'b0;
      done_valid    <= 1'b0;
      dec_done_q    <= 1'b0;
      writer_done_q <= 1'b0;
      corrected_q   <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (corrected) begin
        corrected_q <= 1'b1;
      end
      if (dec_done_valid) begin
        dec_done_q <= 1'b1;
      end
      if (writer_done) begin
        writer_done_q <= 1'b1;
      end
      if (dec_cmd_valid && dec_cmd_ready) begin
        dec_cmd_valid <= 1'b0;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (job_valid) begin
            state_q     <= (job_in.opcode == OP_SMJ) ? ST_PARTS : ST_PREPARE;
            corrected_q <= 1'b0;
          end
        end
        ST_PARTS: begin
          if (add_high_q && part_step_q == 2'd2) begin
            state_q <= ST_PREPARE;
          end
        end
        ST_PREPARE: state_q <= side_records ? ST_DIVIDE : ST_CHECK_WAIT;
        ST_DIVIDE: begin
          if (divide_done) begin
            state_q <= ST_CHECK_START;
          end
        end
        ST_CHECK_START: state_q <= ST_CHECK_WAIT;
        ST_CHECK_WAIT: begin
          if (!side_records) begin
            // Page sides are sized after run formation
            state_q <= (smj && !side_q) ? ST_PREPARE : ST_SIDE;
          end else if (geometry_done) begin
            if (!geometry_fits) begin
              state_q <= ST_DONE;
            end else begin
              state_q <= (smj && !side_q) ? ST_PREPARE : ST_SIDE;
            end
          end
        end
        ST_SIDE: begin
          // A record side known to be empty forms no runs
          if (side_records && rows_zero_q[side_q]) begin
            state_q <= ST_PLAN;
          end else begin
            state_q       <= ST_FORM_CMD;
            dec_cmd_valid <= 1'b1;
            dec_done_q    <= 1'b0;
            writer_done_q <= 1'b0;
          end
        end
        ST_FORM_CMD: begin
          if (dec_cmd_valid && dec_cmd_ready) begin
            state_q <= ST_FORM_RUN;
          end
        end
        ST_FORM_RUN: begin
          if (form_finished) begin
            if (writer_poison) begin
              state_q <= ST_DONE;
            end else begin
              state_q <= side_records ? ST_PLAN : ST_FORM_SIZE;
            end
          end
        end
        ST_FORM_SIZE: state_q <= ST_FORM_CHECK;
        ST_FORM_CHECK: begin
          if (geometry_done) begin
            state_q <= geometry_fits ? ST_PLAN : ST_DONE;
          end
        end
        ST_PLAN: begin
          state_q <= (plan_passes == '0) ? ST_SIDE_DONE : ST_SETTLE;
        end
        ST_SETTLE: begin
          if (settle_q == 2'd2 && !job_busy[job_q.job]) begin
            state_q <= ST_PASS_START;
          end
        end
        ST_PASS_START: begin
          state_q       <= ST_PASS_RUN;
          writer_done_q <= 1'b0;
        end
        ST_PASS_RUN: begin
          if (writer_done) begin
            if (writer_poison) begin
              state_q <= ST_DONE;
            end else if (pass_q == passes_q) begin
              state_q <= ST_SIDE_DONE;
            end else begin
              state_q <= ST_SETTLE;
            end
          end
        end
        ST_SIDE_DONE: begin
          if (smj && !side_q) begin
            state_q <= ST_SIDE;
          end else if (smj) begin
            state_q <= ST_JOIN_SETTLE;
          end else begin
            state_q <= ST_ROWS;
          end
        end
        ST_JOIN_SETTLE: begin
          if (settle_q == 2'd2 && !job_busy[job_q.job]) begin
            state_q <= ST_JOIN_START;
          end
        end
        ST_JOIN_START: begin
          state_q       <= ST_JOIN_RUN;
          writer_done_q <= 1'b0;
          dec_done_q    <= 1'b0;
        end
        ST_JOIN_RUN: begin
          // The join's done and the writer's close may come in either order
          if ((writer_done || writer_done_q) && (join_done || dec_done_q)) begin
            state_q <= join_poison ? ST_DONE : ST_ROWS;
          end
          if (join_done) begin
            dec_done_q <= 1'b1;
          end
        end
        ST_ROWS: begin
          if (add_high_q) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_q    <= ST_IDLE;
          done_valid <= 1'b1;
        end
        default: state_q <= ST_IDLE;
      endcase
      if (datapath_failed) begin
        state_q <= ST_DONE;
      end
    end
  end

  // ==========================================================================
  // DATA
  // ==========================================================================
  logic [63:0] rows_out_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      add_high_q <= 1'b0;
    end else if ((state_q == ST_PARTS) || (state_q == ST_ROWS)) begin
      add_high_q <= !add_high_q;
    end
    if (!add_high_q) begin
      add_low_q   <= add_low[31:0];
      add_carry_q <= add_low[32];
    end

    unique case (state_q)
      ST_IDLE: begin
        if (job_valid) begin
          job_q          <= job_in;
          side_q         <= 1'b0;
          part_step_q    <= '0;
          code_q         <= CC_SUCCESS;
          rows_q         <= '0;
          part_address_q <= '0;
          part_address_q[0] <= job_in.params.scratch.address;
        end
      end
      ST_PARTS: begin
        if (add_high_q) begin
          part_address_q[part_step_q+2'd1] <= add_sum;
          part_step_q <= part_step_q + 1'b1;
        end
      end
      ST_DIVIDE: begin
        if (divide_done) begin
          rows_q[side_q] <= divide_quotient;
        end
      end
      ST_CHECK_WAIT: begin
        if (!side_records || geometry_done) begin
          if (side_records) begin
            rows_zero_q[side_q]    <= geometry_zero;
            last_record_q[side_q]  <= geometry_last;
            merge_passes_q[side_q] <= geometry_passes;
            if (!smj) begin
              flag_area_q    <= geometry_flag_area;
              total_blocks_q <= geometry_blocks;
              passes_q       <= geometry_passes;
            end
          end
          if (side_records && !geometry_fits) begin
            code_q <= CC_OVERFLOW;
          end
          if (smj && !side_q) begin
            side_q <= 1'b1;
          end else begin
            side_q <= 1'b0;
          end
        end
      end
      ST_FORM_RUN: begin
        if (form_finished) begin
          if (!side_records) begin
            rows_q[side_q] <= input_rows;
          end
          if (writer_poison) begin
            code_q <= CC_ECC_ERROR;
          end
        end
      end
      ST_FORM_CHECK: begin
        if (geometry_done) begin
          rows_zero_q[side_q]    <= geometry_zero;
          last_record_q[side_q]  <= geometry_last;
          merge_passes_q[side_q] <= geometry_passes;
          if (!smj) begin
            flag_area_q    <= geometry_flag_area;
            total_blocks_q <= geometry_blocks;
          end
          if (!geometry_fits) begin
            code_q <= CC_OVERFLOW;
          end
        end
      end
      ST_PLAN: begin
        pass_q    <= 4'd1;
        run_log_q <= RUN_LOG_W'(BLOCK_W);
        copy_first_q <= plan_copy;
        passes_q  <= plan_passes;
        sorted_store_q[side_q] <= formation_store;
        settle_q <= '0;
      end
      ST_SETTLE, ST_JOIN_SETTLE: begin
        if (settle_q != 2'd2) begin
          settle_q <= settle_q + 1'b1;
        end
      end
      ST_PASS_RUN: begin
        if (writer_done) begin
          sorted_store_q[side_q] <= pass_dest;
          pass_q <= pass_q + 4'd1;
          if (fan_in_16) begin
            run_log_q <= run_log_q + RUN_LOG_W'(4);
          end
          settle_q <= '0;
          if (writer_poison) begin
            code_q <= CC_ECC_ERROR;
          end
        end
      end
      ST_SIDE_DONE: begin
        if (smj && !side_q) begin
          side_q <= 1'b1;
        end
        settle_q <= '0;
      end
      ST_JOIN_RUN: begin
        rows_out_q <= join_rows_out;
        if (join_poison && (join_done || dec_done_q)) begin
          code_q <= CC_ECC_ERROR;
        end
      end
      ST_ROWS: begin
        if (add_high_q) begin
          rows_q[0] <= add_sum;  // both sides for SMJ
        end
      end
      default: ;
    endcase
    if (datapath_failed) begin
      code_q <= fail_code;
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================
  assign formation = (state_q == ST_FORM_CMD) || (state_q == ST_FORM_RUN);
  assign formation_start = (state_q == ST_SIDE) && !(side_records && rows_zero_q[side_q]);
  assign reading = (state_q == ST_PASS_RUN) || (state_q == ST_PASS_START) ||
      (state_q == ST_JOIN_RUN) || (state_q == ST_JOIN_START);
  assign join_mode = (state_q == ST_JOIN_START) || (state_q == ST_JOIN_RUN) || join_failed_q;

  always_comb begin
    dec_cmd = '0;
    dec_cmd.side = side_q;
    dec_cmd.job = job_q.job;
    dec_cmd.opcode = job_q.opcode;
    dec_cmd.config_word = job_q.params.config_word;
    dec_cmd.columns = side_q ? job_q.params.side_b_columns : job_q.params.side_a_columns;
    dec_cmd.rowid_base = side_q ? job_q.params.side_b_rowid_base :
        job_q.params.side_a_rowid_base;
  end

  // Leaves read the source of the pass, or the sorted sides for the join
  store_t leaf_source;
  assign leaf_source = join_mode ? sorted_store_q[0] : source_store;

  always_comb begin
    leaf_config.wide = wide;
    leaf_config.split = (leaf_source.layout == LAYOUT_SPLIT);
    leaf_config.block_stride = (wide ? block_line_t'(LINES_24) : block_line_t'(LINES_16)) +
        block_line_t'(leaf_source.layout != LAYOUT_SPLIT);
  end

  assign walker_start = (state_q == ST_PASS_START) || (state_q == ST_JOIN_START);
  assign walker_join = (state_q == ST_JOIN_START);
  assign walker_fan_in_16 = fan_in_16;
  assign walker_run_log = run_log_q;
  assign walker_source = leaf_source;
  assign walker_source_b = sorted_store_q[1];
  assign walker_zero = join_mode ? rows_zero_q[0] : rows_zero_q[side_q];
  assign walker_last = join_mode ? last_record_q[0] : last_record_q[side_q];
  assign walker_zero_b = rows_zero_q[1];
  assign walker_last_b = last_record_q[1];

  // Writer: run formation ends with the input, a merge pass has a known run count
  blocks_t form_last_run_q;
  logic form_runs_known_q;

  always_ff @(posedge clk) begin
    form_last_run_q   <= (input_groups - 1'b1) >> 4;
    form_runs_known_q <= input_ended;
  end

  logic [RUN_LOG_W-1:0] out_log;
  assign out_log = run_log_q + (fan_in_16 ? RUN_LOG_W'(4) : '0);

  assign writer_start = formation_start || (state_q == ST_PASS_START) ||
      (state_q == ST_JOIN_START);
  assign writer_dest = (state_q == ST_JOIN_START) ? join_store :
      (state_q == ST_PASS_START) ? pass_dest : formation_store;
  assign writer_runs_known = formation ? (form_runs_known_q && input_ended) : 1'b1;
  assign writer_runs_zero = formation ? (input_groups == '0) : 1'b0;
  assign writer_last_run = formation ? form_last_run_q :
      blocks_t'(last_record_q[side_q] >> out_log);

  assign join_start = (state_q == ST_JOIN_START);

  always_comb begin
    done = '0;
    done.code = code_q;
    done.flags[FLAG_CORRECTED] = corrected_q || corrected;
    done.rows_in = rows_q[0];
    done.rows_out = smj ? rows_out_q : rows_q[0];
    done.error_address = '0;
  end

endmodule
