// Sort unit: run formation, merge passes through the run buffer and the merge-join pass of SMJ.
module rh_sort_unit
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic       seq_sort_job_valid,
    output logic       sort_seq_job_ready,
    input  unit_job_t  seq_sort_job,
    input  logic       seq_sort_abort,
    output logic       sort_seq_done_valid,
    output unit_done_t sort_seq_done,

    // Decoder
    output logic       sort_dec_cmd_valid,
    input  logic       dec_sort_cmd_ready,
    output dec_cmd_t   sort_dec_cmd,
    input  logic       dec_sort_done_valid,
    input  unit_done_t dec_sort_done,
    input  logic       row_sort_valid,
    output logic       sort_row_ready,
    input  row_beat_t  row_sort_beat,

    // Leaf reads
    output logic     [NUM_LEAVES-1:0] sort_rd_cmd_valid,
    input  logic     [NUM_LEAVES-1:0] rd_sort_cmd_ready,
    output rd_cmd_t  [NUM_LEAVES-1:0] sort_rd_cmd,
    input  logic                      rd_sort_data_valid,
    input  rd_data_t                  rd_sort_data,
    output logic     [NUM_LEAVES-1:0] sort_rd_ready,

    // Write streams
    output logic      [NUM_WR_STREAMS-1:0] sort_wr_open_valid,
    input  logic      [NUM_WR_STREAMS-1:0] wr_sort_open_ready,
    output wr_open_t  [NUM_WR_STREAMS-1:0] sort_wr_open,
    output logic      [NUM_WR_STREAMS-1:0] sort_wr_valid,
    input  logic      [NUM_WR_STREAMS-1:0] wr_sort_ready,
    output wr_bytes_t [NUM_WR_STREAMS-1:0] sort_wr_bytes,
    input  logic      [  NUM_JOB_TAGS-1:0] wr_sort_job_busy,

    // RAS
    output ras_report_t sort_ras_report,
    input  ras_inject_t ras_sort_inject,
    output logic        sort_ras_inject_taken,
    input  ras_inject_t ras_sort_inject_group,
    output logic        sort_ras_inject_taken_group,
    input  ras_inject_t ras_sort_inject_tree,
    output logic        sort_ras_inject_taken_tree,
    input  ras_scrub_t  ras_sort_scrub,

    // Recovery controller
    output logic sort_rcv_join_active
);

  // The datapath is cleared on an abort and again as each job is taken, so
  // that no count or pointer of one job can outlive it into the next.
  logic datapath_clear;
  assign datapath_clear = seq_sort_abort || (seq_sort_job_valid && sort_seq_job_ready);

  // Parity errors of the record queues, by FIFO number
  logic [SORT_QUEUES-1:0] queue_found;
  assign queue_found[SORT_QUEUES-1:QUEUE_FILL_PACKER+1] = '0;

  // ==========================================================================
  // PASS CONTROL
  // ==========================================================================
  job_tag_t job;
  logic wide;
  logic output_nulls;
  join_e join_type;
  logic formation;
  logic formation_start;
  logic input_ended;
  blocks_t input_groups;
  logic [63:0] input_rows;
  logic groups_done;
  logic reading;
  logic join_mode;
  leaf_config_t leaf_config;
  logic walker_start;
  logic walker_join;
  logic walker_fan_in_16;
  logic [RUN_LOG_W-1:0] walker_run_log;
  store_t walker_source;
  store_t walker_source_b;
  logic walker_zero;
  count_t walker_last;
  logic walker_zero_b;
  count_t walker_last_b;
  logic writer_start;
  store_t writer_dest;
  logic writer_runs_known;
  logic writer_runs_zero;
  blocks_t writer_last_run;
  logic writer_done;
  logic writer_poison;
  logic join_start;
  logic join_done;
  logic [63:0] join_rows_out;
  logic join_poison;
  logic corrected;
  logic join_corrected;
  logic control_idle;
  logic datapath_fail;
  logic [7:0] datapath_fail_code;

  rh_sort_pass_control u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (seq_sort_job_valid),
      .job_ready        (sort_seq_job_ready),
      .job_in           (seq_sort_job),
      .abort            (seq_sort_abort),
      .done_valid       (sort_seq_done_valid),
      .done             (sort_seq_done),
      .dec_cmd_valid    (sort_dec_cmd_valid),
      .dec_cmd_ready    (dec_sort_cmd_ready),
      .dec_cmd          (sort_dec_cmd),
      .dec_done_valid   (dec_sort_done_valid),
      .job_busy         (wr_sort_job_busy),
      .job              (job),
      .wide             (wide),
      .output_nulls     (output_nulls),
      .join_type        (join_type),
      .formation        (formation),
      .formation_start  (formation_start),
      .input_ended      (input_ended),
      .input_groups     (input_groups),
      .input_rows       (input_rows),
      .groups_done      (groups_done),
      .reading          (reading),
      .join_mode        (join_mode),
      .leaf_config      (leaf_config),
      .walker_start     (walker_start),
      .walker_join      (walker_join),
      .walker_fan_in_16 (walker_fan_in_16),
      .walker_run_log   (walker_run_log),
      .walker_source    (walker_source),
      .walker_source_b  (walker_source_b),
      .walker_zero      (walker_zero),
      .walker_last      (walker_last),
      .walker_zero_b    (walker_zero_b),
      .walker_last_b    (walker_last_b),
      .writer_start     (writer_start),
      .writer_dest      (writer_dest),
      .writer_runs_known(writer_runs_known),
      .writer_runs_zero (writer_runs_zero),
      .writer_last_run  (writer_last_run),
      .writer_done      (writer_done),
      .writer_poison    (writer_poison),
      .join_start       (join_start),
      .join_done        (join_done),
      .join_rows_out    (join_rows_out),
      .join_poison      (join_poison),
      .fail             (datapath_fail),
      .fail_code        (datapath_fail_code),
      .corrected        (corrected || join_corrected),
      .idle             (control_idle)
  );

  assign sort_rcv_join_active = join_mode;

  // ==========================================================================
  // RUN FORMATION
  // ==========================================================================
  logic                       bitonic_in_valid;
  logic                       bitonic_in_ready;
  sort_rec_t [SORT_LANES-1:0] bitonic_in_records;
  logic      [SORT_LANES-1:0] bitonic_in_lane_valid;
  logic                       bitonic_in_group_end;
  logic                       bitonic_out_valid;
  logic                       bitonic_out_ready;
  sort_rec_t [SORT_LANES-1:0] bitonic_out_records;
  logic      [SORT_LANES-1:0] bitonic_out_lane_valid;
  logic                       bitonic_out_group_end;

  rh_sort_record_in u_record_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (datapath_clear),
      .start         (formation_start),
      .key1_enable   (wide),
      .row_valid     (row_sort_valid),
      .row_ready     (sort_row_ready),
      .row_beat      (row_sort_beat),
      .out_valid     (bitonic_in_valid),
      .out_ready     (bitonic_in_ready),
      .out_records   (bitonic_in_records),
      .out_lane_valid(bitonic_in_lane_valid),
      .out_group_end (bitonic_in_group_end),
      .ended         (input_ended),
      .groups        (input_groups),
      .rows          (input_rows),
      .parity_error  (queue_found[QUEUE_RECORD_IN])
  );

  rh_sort_bitonic u_bitonic (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (datapath_clear),
      .in_valid      (bitonic_in_valid),
      .in_ready      (bitonic_in_ready),
      .in_records    (bitonic_in_records),
      .in_lane_valid (bitonic_in_lane_valid),
      .in_group_end  (bitonic_in_group_end),
      .out_valid     (bitonic_out_valid),
      .out_ready     (bitonic_out_ready),
      .out_records   (bitonic_out_records),
      .out_lane_valid(bitonic_out_lane_valid),
      .out_group_end (bitonic_out_group_end),
      .group_error   (queue_found[QUEUE_BITONIC_GROUPS]),
      .out_error     (queue_found[QUEUE_BITONIC_OUT]),
      .hold_error    (queue_found[QUEUE_BITONIC_HOLDS]),
      .upper_error   (queue_found[QUEUE_BITONIC_UPPER])
  );

  logic [NUM_LEAVES-1:0] leaf_room;
  leaf_count_t [NUM_LEAVES-1:0] leaf_lines;
  logic [NUM_LEAVES-1:0] drain_run_space;
  logic group_alloc_valid;
  leaf_t group_alloc_leaf;
  logic group_write_valid;
  leaf_t group_write_leaf;
  line_t group_write_data;
  logic group_write_end;
  logic [NUM_LEAVES-1:0] group_run_push;
  drain_run_t group_run;

  rh_sort_group_fill u_group_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (datapath_clear),
      .start         (formation_start),
      .wide          (wide),
      .in_valid      (bitonic_out_valid),
      .in_ready      (bitonic_out_ready),
      .in_records    (bitonic_out_records),
      .in_lane_valid (bitonic_out_lane_valid),
      .in_group_end  (bitonic_out_group_end),
      .input_ended   (input_ended),
      .input_groups  (input_groups),
      .leaf_room     (leaf_room),
      .leaf_run_space(drain_run_space),
      .alloc_valid   (group_alloc_valid),
      .alloc_leaf    (group_alloc_leaf),
      .write_valid   (group_write_valid),
      .write_leaf    (group_write_leaf),
      .write_data    (group_write_data),
      .write_end     (group_write_end),
      .run_push      (group_run_push),
      .run           (group_run),
      .done          (groups_done),
      .packer_error  (queue_found[QUEUE_FILL_PACKER])
  );

  // ==========================================================================
  // JOIN SIDE B
  // ==========================================================================
  logic join_rewind_valid;
  logic join_rewind_ready;
  logic [39:0] join_rewind_index;
  logic [39:0] join_rewind_end;
  logic join_release;
  logic join_again;
  logic walker_rewind_valid;
  logic walker_rewind_ready;
  logic [39:0] walker_rewind_index;
  logic [39:0] walker_rewind_end;
  logic [NUM_LEAVES-1:0] walker_push;
  logic [NUM_LEAVES-1:0] walker_run_ready;
  logic [NUM_LEAVES-1:0] fill_idle;
  logic [NUM_LEAVES-1:0] fill_tail;
  logic [NUM_LEAVES-1:0] fill_run_valid;
  logic [NUM_LEAVES-1:0] fill_run_ready;
  logic [NUM_LEAVES-1:0] fill_clear;
  logic [NUM_LEAVES-1:0] drain_clear;
  logic [NUM_LEAVES-1:0] leaf_discard;
  leaf_t b_leaf;

  rh_sort_side_b u_side_b (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (datapath_clear),
      .pass_start         (walker_start),
      .join_mode          (join_mode),
      .join_rewind_valid  (join_rewind_valid),
      .join_rewind_ready  (join_rewind_ready),
      .join_rewind_index  (join_rewind_index),
      .join_rewind_end    (join_rewind_end),
      .join_release       (join_release),
      .join_again         (join_again),
      .walker_rewind_valid(walker_rewind_valid),
      .walker_rewind_ready(walker_rewind_ready),
      .walker_rewind_index(walker_rewind_index),
      .walker_rewind_end  (walker_rewind_end),
      .walker_push        (walker_push),
      .walker_run_ready   (walker_run_ready),
      .fill_idle          (fill_idle),
      .fill_tail          (fill_tail),
      .cmd_valid          (sort_rd_cmd_valid),
      .cmd_ready          (rd_sort_cmd_ready),
      .fill_run_valid     (fill_run_valid),
      .fill_run_ready     (fill_run_ready),
      .fill_clear         (fill_clear),
      .drain_clear        (drain_clear),
      .leaf_discard       (leaf_discard),
      .b_leaf             (b_leaf)
  );

  // ==========================================================================
  // WALKER AND LEAF FILLS
  // ==========================================================================
  leaf_run_t walker_run;
  logic walker_done;

  rh_sort_walker u_walker (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (datapath_clear),
      .start         (walker_start),
      .join_pass     (walker_join),
      .fan_in_16     (walker_fan_in_16),
      .run_log       (walker_run_log),
      .source        (walker_source),
      .source_b      (walker_source_b),
      .records_zero  (walker_zero),
      .last_record   (walker_last),
      .records_zero_b(walker_zero_b),
      .last_record_b (walker_last_b),
      .block_stride  (leaf_config.block_stride),
      .rewind_valid  (walker_rewind_valid),
      .rewind_ready  (walker_rewind_ready),
      .rewind_index  (walker_rewind_index),
      .rewind_end    (walker_rewind_end),
      .run_push      (walker_push),
      .run_ready     (walker_run_ready),
      .run           (walker_run),
      .done          (walker_done)
  );

  // ==========================================================================
  // READ SCHEDULING
  // ==========================================================================
  logic [NUM_LEAVES-1:0] drain_valid;
  logic [NUM_LEAVES-1:0] drain_ready;
  logic [NUM_LEAVES-1:0] fill_wants;
  logic [NUM_LEAVES-1:0] fill_active;
  logic [NUM_LEAVES-1:0] fill_first;
  group_distance_t [NUM_LEAVES-1:0] fill_run_count;
  chunk_request_t [NUM_LEAVES-1:0] fill_request;
  logic flight_full;
  held_t [NUM_LEAVES-1:0] leaf_flight;
  last_key_t [NUM_LEAVES-1:0] leaf_key;
  logic [NUM_LEAVES-1:0] leaf_key_valid;
  logic tree_out_valid;
  logic tree_out_ready;
  logic tree_out_run_end;
  group_distance_t tree_group_q;
  group_distance_t [NUM_LEAVES-1:0] leaf_distance;
  logic [NUM_LEAVES-1:0] read_candidate;
  logic [NUM_LEAVES-1:0] read_ask;
  logic grant_valid;
  leaf_t grant_leaf;
  logic [NUM_LEAVES-1:0] fill_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_group_q <= '0;
    end else if (datapath_clear || walker_start) begin
      tree_group_q <= '0;
    end else if (tree_out_valid && tree_out_ready && tree_out_run_end) begin
      tree_group_q <= tree_group_q + 1'b1;
    end
  end

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_ask
    assign leaf_distance[leaf] = join_mode ? '0 : fill_run_count[leaf] - tree_group_q - 1'b1;
    assign read_candidate[leaf] = fill_active[leaf] && leaf_room[leaf];
    assign read_ask[leaf] = fill_wants[leaf] && leaf_room[leaf] && !flight_full && !formation;
  end

  rh_sort_read_schedule u_schedule (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (datapath_clear),
      .read_candidate(read_candidate),
      .read_ask      (read_ask),
      .leaf_distance (leaf_distance),
      .fill_first    (fill_first),
      .drain_taken   (drain_valid & drain_ready),
      .leaf_flight   (leaf_flight),
      .leaf_key      (leaf_key),
      .leaf_key_valid(leaf_key_valid),
      .grant_valid   (grant_valid),
      .grant_leaf    (grant_leaf),
      .fill_grant    (fill_grant)
  );

  logic alloc_valid;
  assign alloc_valid = formation ? group_alloc_valid : grant_valid;

  logic [NUM_LEAVES-1:0] fill_drain_push;
  drain_run_t [NUM_LEAVES-1:0] fill_drain_run;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_fill
    rh_sort_leaf_fill #(
        .LEAF(leaf)
    ) u_fill (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (fill_clear[leaf]),
        .abort        (datapath_clear),
        .job          (job),
        .config_leaf  (leaf_config),
        .run_valid    (fill_run_valid[leaf]),
        .run_ready    (fill_run_ready[leaf]),
        .run          (walker_run),
        .drain_space  (drain_run_space[leaf] && !formation),
        .drain_push   (fill_drain_push[leaf]),
        .drain_run    (fill_drain_run[leaf]),
        .pass_start   (walker_start),
        .group_release((leaf_t'(leaf) == b_leaf) && join_release),
        .grant        (fill_grant[leaf]),
        .wants        (fill_wants[leaf]),
        .active       (fill_active[leaf]),
        .first        (fill_first[leaf]),
        .run_count    (fill_run_count[leaf]),
        .request      (fill_request[leaf]),
        .cmd_valid    (sort_rd_cmd_valid[leaf]),
        .cmd_ready    (rd_sort_cmd_ready[leaf]),
        .cmd          (sort_rd_cmd[leaf]),
        .idle         (fill_idle[leaf]),
        .tail         (fill_tail[leaf])
    );
  end

  // ==========================================================================
  // RUN BUFFER
  // ==========================================================================
  logic [NUM_LEAVES-1:0] read_want;
  logic [NUM_LEAVES-1:0] read_grant;
  logic [NUM_LEAVES-1:0] read_valid;
  logic [NUM_LEAVES-1:0][BUFFER_W-1:0] read_data;
  logic [NUM_LEAVES-1:0] read_poison;
  ras_event_t run_ras_event;
  ras_event_t [SLICES-1:0] run_scrub_events;

  rh_sort_run_buffer u_run_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (datapath_clear),
      .job              (job),
      .accepting        (reading),
      .wide             (wide),
      .rd_data_valid    (rd_sort_data_valid),
      .rd_data          (rd_sort_data),
      .rd_ready         (sort_rd_ready),
      .group_write_valid(group_write_valid),
      .group_write_leaf (group_write_leaf),
      .group_write_data (group_write_data),
      .group_write_end  (group_write_end),
      .alloc_valid      (alloc_valid),
      .alloc_leaf       (formation ? group_alloc_leaf : grant_leaf),
      .alloc_request    (formation ? '0 : fill_request[grant_leaf]),
      .leaf_room        (leaf_room),
      .flight_full      (flight_full),
      .discard          (leaf_discard),
      .leaf_lines       (leaf_lines),
      .leaf_flight      (leaf_flight),
      .leaf_key         (leaf_key),
      .leaf_key_valid   (leaf_key_valid),
      .read_want        (read_want),
      .read_grant       (read_grant),
      .read_valid       (read_valid),
      .read_data        (read_data),
      .read_poison      (read_poison),
      .inject           (ras_sort_inject),
      .inject_taken     (sort_ras_inject_taken),
      .ras_event        (run_ras_event),
      .scrub            (ras_sort_scrub),
      .scrub_events     (run_scrub_events),
      .corrected        (corrected)
  );

  // ==========================================================================
  // LEAF DRAINS
  // ==========================================================================
  sort_rec_t [NUM_LEAVES-1:0][SORT_LANES-1:0] drain_records;
  logic      [NUM_LEAVES-1:0][SORT_LANES-1:0] drain_lane_valid;
  logic      [NUM_LEAVES-1:0]                 drain_run_end;
  logic      [NUM_LEAVES-1:0]                 drain_idle;
  logic      [NUM_LEAVES-1:0]                 drain_parity_error;
  logic      [NUM_LEAVES-1:0]                 drain_hold_error;

  // Every leaf's record hold reports under one FIFO number
  assign queue_found[QUEUE_DRAIN_HOLDS] = |drain_hold_error;
  logic      [NUM_LEAVES-1:0]                 tree_leaf_ready;
  logic                                       join_a_ready;
  logic                                       join_b_ready;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_drain
    logic       run_push;
    drain_run_t run_in;

    assign run_push = formation ? group_run_push[leaf] : fill_drain_push[leaf];
    assign run_in   = formation ? group_run : fill_drain_run[leaf];

    rh_sort_leaf_drain u_drain (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (drain_clear[leaf]),
        .wide          (wide),
        .side          (((leaf == 1) || (leaf == 2)) && join_mode),
        .run_push      (run_push),
        .run_in        (run_in),
        .run_space     (drain_run_space[leaf]),
        .region_lines  (leaf_lines[leaf]),
        .read_want     (read_want[leaf]),
        .read_grant    (read_grant[leaf]),
        .read_valid    (read_valid[leaf]),
        .read_data     (read_data[leaf]),
        .read_poison   (read_poison[leaf]),
        .out_valid     (drain_valid[leaf]),
        .out_ready     (drain_ready[leaf]),
        .out_records   (drain_records[leaf]),
        .out_lane_valid(drain_lane_valid[leaf]),
        .out_run_end   (drain_run_end[leaf]),
        .idle          (drain_idle[leaf]),
        .parity_error  (drain_parity_error[leaf]),
        .run_error     (queue_found[QUEUE_DRAIN_RUNS+leaf]),
        .hold_error    (drain_hold_error[leaf])
    );

    if (leaf == 0) begin : g_side_a
      assign drain_ready[leaf] = join_mode ? join_a_ready : tree_leaf_ready[leaf];
    end else if ((leaf == 1) || (leaf == 2)) begin : g_side_b
      assign drain_ready[leaf] = join_mode ? (join_b_ready && (b_leaf == leaf_t'(leaf))) :
          tree_leaf_ready[leaf];
    end else begin : g_tree_only
      assign drain_ready[leaf] = !join_mode && tree_leaf_ready[leaf];
    end
  end

  // ==========================================================================
  // MERGE TREE
  // ==========================================================================
  sort_rec_t  [SORT_LANES-1:0] tree_out_records;
  logic       [SORT_LANES-1:0] tree_out_lane_valid;
  logic                        tree_order_error;
  logic                        tree_order_poison;
  logic                        tree_parity_error;
  ras_event_t [NUM_LEAVES-2:0] tree_ras_events;

  rh_sort_merge_tree u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (datapath_clear),
      .leaf_valid     (drain_valid & {NUM_LEAVES{!join_mode}}),
      .leaf_ready     (tree_leaf_ready),
      .leaf_records   (drain_records),
      .leaf_lane_valid(drain_lane_valid),
      .leaf_run_end   (drain_run_end),
      .out_valid      (tree_out_valid),
      .out_ready      (tree_out_ready),
      .out_records    (tree_out_records),
      .out_lane_valid (tree_out_lane_valid),
      .out_run_end    (tree_out_run_end),
      .order_error    (tree_order_error),
      .order_poison   (tree_order_poison),
      .parity_error   (tree_parity_error),
      .inject         (ras_sort_inject_tree),
      .inject_taken   (sort_ras_inject_taken_tree),
      .ras_events     (tree_ras_events)
  );

  // ==========================================================================
  // JOIN STAGE
  // ==========================================================================
  ras_event_t join_ras_event;
  ras_event_t join_scrub_event;
  logic       join_order_error;
  logic       join_out_valid;
  logic       join_out_ready;
  wr_bytes_t  join_out_bytes;

  rh_sort_join u_join (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (datapath_clear),
      .start                (join_start),
      .join_type            (join_type),
      .key1_enable          (wide),
      .a_valid              (drain_valid[0] && join_mode),
      .a_ready              (join_a_ready),
      .a_records            (drain_records[0]),
      .a_lane_valid         (drain_lane_valid[0]),
      .a_end                (drain_run_end[0]),
      .b_valid              (drain_valid[b_leaf] && join_mode),
      .b_ready              (join_b_ready),
      .b_records            (drain_records[b_leaf]),
      .b_lane_valid         (drain_lane_valid[b_leaf]),
      .b_end                (drain_run_end[b_leaf]),
      .b_rewind_valid       (join_rewind_valid),
      .b_rewind_ready       (join_rewind_ready),
      .b_rewind_index       (join_rewind_index),
      .b_rewind_end         (join_rewind_end),
      .b_release            (join_release),
      .b_again              (join_again),
      .out_valid            (join_out_valid),
      .out_ready            (join_out_ready),
      .out_bytes            (join_out_bytes),
      .done_valid           (join_done),
      .done_rows_out        (join_rows_out),
      .done_poison          (join_poison),
      .order_error          (join_order_error),
      .corrected            (join_corrected),
      .join_ras_event       (join_ras_event),
      .ras_join_scrub       (ras_sort_scrub),
      .join_ras_scrub_event (join_scrub_event),
      .ras_join_inject      (ras_sort_inject_group),
      .join_ras_inject_taken(sort_ras_inject_taken_group)
  );

  // ==========================================================================
  // ERRORS AND RAS REPORT
  // ==========================================================================
  rh_sort_errors #(
      .QUEUES(SORT_QUEUES),
      .EVENTS(SLICES + NUM_LEAVES + 2)
  ) u_errors (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (datapath_clear),
      .tree_order_error (tree_order_error),
      .tree_order_poison(tree_order_poison),
      .tree_parity_error(tree_parity_error),
      .join_order_error (join_order_error),
      .join_poison      (join_poison),
      .queue_found      (queue_found),
      .fail             (datapath_fail),
      .fail_code        (datapath_fail_code),
      .events           ({tree_ras_events, join_scrub_event, run_scrub_events, join_ras_event,
                          run_ras_event}),
      .report           (sort_ras_report)
  );

  // ==========================================================================
  // WRITER
  // ==========================================================================
  logic writer_active;

  rh_sort_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (datapath_clear),
      .start        (writer_start),
      .job          (job),
      .dest         (writer_dest),
      .wide         (wide),
      .output_nulls (output_nulls),
      .runs_known   (writer_runs_known),
      .runs_zero    (writer_runs_zero),
      .last_run     (writer_last_run),
      .in_valid     (tree_out_valid),
      .in_ready     (tree_out_ready),
      .in_records   (tree_out_records),
      .in_lane_valid(tree_out_lane_valid),
      .in_run_end   (tree_out_run_end),
      .join_valid   (join_out_valid),
      .join_ready   (join_out_ready),
      .join_bytes   (join_out_bytes),
      .open_valid   (sort_wr_open_valid),
      .open_ready   (wr_sort_open_ready),
      .open_request (sort_wr_open),
      .bytes_valid  (sort_wr_valid),
      .bytes_ready  (wr_sort_ready),
      .bytes        (sort_wr_bytes),
      .done         (writer_done),
      .poison_seen  (writer_poison),
      .active       (writer_active),
      .hold_error   (queue_found[QUEUE_WRITER]),
      .beat_error   (queue_found[QUEUE_WRITER_BEAT]),
      .packer_error (queue_found[QUEUE_WRITER_PACKER])
  );

  // The decoder's own row count is not needed, because the unit counts the rows it takes. A
  // leaf drain's line parity error poisons the line it hit, so it needs no report of its own.
  logic unused_status;
  assign unused_status = ^{dec_sort_done, walker_done, drain_idle, drain_parity_error,
      writer_active, control_idle};

endmodule
