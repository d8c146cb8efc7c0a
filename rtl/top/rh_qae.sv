// Railhead-QAE top level: rings, datapath and host ports.
module rh_qae
  import rh_pkg::*;
#(
    parameter int unsigned READ_SLOTS = 32,
    parameter int unsigned READ_SLOT_LINES = 32,
    parameter int unsigned TABLE_BANKS = 16,
    parameter int unsigned TABLE_BUCKETS_PER_HALF = 256,
    parameter int unsigned TABLE_WAYS = 8,
    parameter int unsigned TABLE_OVERFLOW_CHUNKS = 512,
    parameter int unsigned TABLE_RETIRE_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // AXI4 manager write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output axi_id_t               m_axi_awid,
    output addr_t                 m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]  m_axi_awlen,
    output logic [2:0]            m_axi_awsize,
    output logic [1:0]            m_axi_awburst,

    // AXI4 manager write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output line_t                 m_axi_wdata,
    output strb_t                 m_axi_wstrb,
    output logic                  m_axi_wlast,

    // AXI4 manager write response
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  axi_id_t               m_axi_bid,
    input  logic [1:0]            m_axi_bresp,

    // AXI4 manager read address
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output axi_id_t               m_axi_arid,
    output addr_t                 m_axi_araddr,
    output logic [AXI_LEN_W-1:0]  m_axi_arlen,
    output logic [2:0]            m_axi_arsize,
    output logic [1:0]            m_axi_arburst,

    // AXI4 manager read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  axi_id_t               m_axi_rid,
    input  line_t                 m_axi_rdata,
    input  logic [1:0]            m_axi_rresp,
    input  logic                  m_axi_rlast,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,

    // Interrupts
    output logic [NUM_RINGS-1:0] irq_ring,
    output logic                 irq_ras
);

  localparam int unsigned NUM_RAS_SOURCES = 6;
  localparam int unsigned NUM_RAS_REPORTS = 4;
  localparam int unsigned NUM_COLLECT_SOURCES = NUM_COLUMNS + NUM_WR_STREAMS + NUM_FILTER_FIFOS + 3;
  localparam int unsigned NUM_MEMORIES = 13;

  // ==========================================================================
  // RESETS
  // ==========================================================================
  logic core_rst_n;
  logic unit_rst_n;
  logic unit_reset_in_n;
  logic fe_soft_reset;
  logic reg_wr_hold;
  logic reg_soft_answered;

  rh_reset_sync u_core_reset_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (core_rst_n)
  );

  // The soft reset comes from a flop in the front end, so it can drive the
  // asynchronous input of a second synchronizer without glitches.
  assign unit_reset_in_n = core_rst_n & ~fe_soft_reset;

  rh_reset_sync u_unit_reset_sync (
      .clk       (clk),
      .rst_n_in  (unit_reset_in_n),
      .rst_n_out (unit_rst_n)
  );

  // ==========================================================================
  // INTERCONNECT
  // ==========================================================================
  // Registers
  ring_cfg_t    [NUM_RINGS-1:0]           reg_fe_ring_cfg;
  global_cfg_t                            reg_fe_global_cfg;
  ras_cfg_t                               reg_ras_cfg;
  logic         [NUM_RINGS-1:0]           reg_fe_doorbell;
  logic         [NUM_RINGS-1:0]           reg_fe_abort;
  logic         [NUM_RINGS-1:0]           reg_fe_ring_reset;
  logic                                   reg_fe_soft_reset;
  logic         [NUM_RINGS-1:0][IRQ_FLAGS-1:0] reg_irq_clear;
  logic         [NUM_RINGS-1:0]                reg_irq_write;
  logic                                   reg_ras_clear;
  logic         [1:0]                     reg_ras_irq_clear;
  logic                                   reg_ras_inject_single;
  logic                                   reg_ras_inject_double;
  logic         [1:0]                     reg_ras_irq_mask;
  ring_status_t [NUM_RINGS-1:0]           fe_reg_ring_status;
  global_status_t                         fe_reg_global_status;
  logic         [NUM_RINGS-1:0][IRQ_FLAGS-1:0] irq_reg_flags;
  ras_status_t                            ras_reg_status;
  logic         [1:0]                     ras_reg_inject_armed;

  // Read engine
  logic     [NUM_STREAMS-1:0] unit_rd_cmd_valid;
  logic     [NUM_STREAMS-1:0] rd_unit_cmd_ready;
  rd_cmd_t  [NUM_STREAMS-1:0] unit_rd_cmd;
  logic     [NUM_STREAMS-1:0] unit_rd_ready;
  logic                       rd_unit_data_valid;
  rd_data_t                   rd_unit_data;
  logic                       rd_unit_data_corrected;
  logic                       rd_seq_fault_valid;
  rd_fault_t                  rd_seq_fault;
  logic                       seq_rd_abort_valid;
  job_tag_t                   seq_rd_abort_job;
  logic                       rd_seq_drained_valid;
  job_tag_t                   rd_seq_drained_job;
  logic     [NUM_JOB_TAGS-1:0] rd_seq_job_busy;
  logic                       rd_seq_corrected_valid;
  job_tag_t                   rd_seq_corrected_job;
  logic                       rd_fe_drained;

  // Front end
  logic          fe_rd_cmd_valid;
  rd_cmd_t       fe_rd_cmd;
  logic          fe_rd_ready;
  logic          fe_wr_line_valid;
  logic          wr_fe_line_ready;
  wr_line_t      fe_wr_line;
  logic          fe_seq_job_valid;
  logic          seq_fe_job_ready;
  job_dispatch_t fe_seq_job;
  logic          seq_fe_done_valid;
  job_done_t     seq_fe_done;
  logic          fe_seq_abort_valid;
  logic          fe_seq_abort_silent;
  logic          fe_irq_event_valid;
  irq_event_t    fe_irq_event;
  logic [NUM_RINGS-1:0] fe_irq_ring_reset;
  logic          fe_seq_table_held;
  ring_t         fe_seq_table_owner;
  logic          fe_seq_table_release_valid;
  logic          fe_seq_table_release_invalidate;
  logic          seq_fe_table_invalid;
  logic          seq_fe_table_recovery;

  // Recovery controller
  logic                                  rcv_seq_job_valid;
  logic                                  seq_rcv_job_ready;
  job_dispatch_t                         rcv_seq_job;
  logic                                  rcv_seq_job_internal;
  logic                                  seq_rcv_done_valid;
  job_done_t                             seq_rcv_done;
  logic                                  rcv_seq_abort_valid;
  logic                                  rcv_seq_abort_silent;
  logic                                  rcv_seq_table_invalidate;
  logic                                  rcv_seq_build_read_valid;
  logic [rh_frontend_pkg::BUILD_INDEX_W-1:0] rcv_seq_build_read_index;
  logic                                  seq_rcv_build_valid;
  rh_frontend_pkg::build_record_t        seq_rcv_build;
  logic                                  seq_rcv_build_uncorrectable;
  logic [rh_frontend_pkg::BUILD_COUNT_W-1:0] seq_rcv_build_count;
  rh_recovery_pkg::rcv_field_t           rcv_filter_field;
  logic                                  rcv_splice_track;
  logic                                  rcv_splice_clear;
  logic [NUM_WR_STREAMS-1:0]             rcv_splice_arm;
  logic                                  rcv_splice_flush;
  logic                                  part_rcv_start_valid;
  logic [rh_partition_pkg::PART_W:0]     part_rcv_start_index;
  logic [rh_partition_pkg::COUNT_W-1:0]  part_rcv_start_rows;
  logic                                  filter_hash_ready;
  logic                                  filter_unit_valid;
  hashed_beat_t                          filter_unit_beat;
  logic      [NUM_WR_STREAMS-1:0]        splice_wr_valid;
  logic      [NUM_WR_STREAMS-1:0]        wr_splice_ready;
  wr_bytes_t [NUM_WR_STREAMS-1:0]        splice_wr_bytes;

  // Decoder and hash unit
  logic                            seq_dec_cmd_valid;
  logic                            dec_seq_cmd_ready;
  dec_cmd_t                        seq_dec_cmd;
  logic                            seq_dec_abort;
  logic                            dec_seq_done_valid;
  unit_done_t                      dec_seq_done;
  logic      [NUM_DEC_PORTS-1:0]   dec_rd_cmd_valid;
  rd_cmd_t   [NUM_DEC_PORTS-1:0]   dec_rd_cmd;
  logic      [NUM_DEC_PORTS-1:0]   dec_rd_ready;
  logic                            dec_row_valid;
  logic                            row_dec_ready;
  row_beat_t                       dec_row_beat;
  key_t                            seq_hash_seed;
  logic                            seq_hash_key1_enable;
  logic                            seq_hash_abort;
  logic                            hash_ht_valid;
  logic                            ht_hash_ready;
  hashed_beat_t                    hash_ht_beat;

  // Hash table
  logic       seq_ht_cmd_valid;
  logic       ht_seq_cmd_ready;
  ht_cmd_t    seq_ht_cmd;
  logic       seq_ht_abort;
  logic       ht_seq_done_valid;
  unit_done_t ht_seq_done;
  logic       ht_wr_valid;
  logic       wr_ht_ready;
  wr_bytes_t  ht_wr_bytes;

  // Write engine
  logic        [NUM_WR_STREAMS-1:0]    seq_wr_open_valid;
  logic        [NUM_WR_STREAMS-1:0]    wr_seq_open_ready;
  wr_open_t    [NUM_WR_STREAMS-1:0]    seq_wr_open;
  logic        [NUM_WR_STREAMS-1:0]    unit_wr_valid;
  logic        [NUM_WR_STREAMS-1:0]    wr_unit_ready;
  wr_bytes_t   [NUM_WR_STREAMS-1:0]    unit_wr_bytes;
  logic        [NUM_WR_LINE_PORTS-1:0] unit_wr_line_valid;
  logic        [NUM_WR_LINE_PORTS-1:0] wr_unit_line_ready;
  wr_line_t    [NUM_WR_LINE_PORTS-1:0] unit_wr_line;
  logic                                seq_wr_job_valid;
  job_tag_t                            seq_wr_job_tag;
  buffer_t     [3:0]                   seq_wr_job_buffers;
  logic                                seq_wr_settle_valid;
  job_tag_t                            seq_wr_settle_job;
  logic                                wr_seq_settled_valid;
  wr_settled_t                         wr_seq_settled;
  logic                                seq_wr_abort_valid;
  job_tag_t                            seq_wr_abort_job;
  logic                                wr_seq_fault_valid;
  job_tag_t                            wr_seq_fault_job;
  addr_t                               wr_seq_fault_address;
  logic                                wr_fe_ack_valid;
  wr_ack_t                             wr_fe_ack;
  logic                                wr_fe_ack_poisoned;
  logic                                wr_irq_ack_valid;
  wr_ack_t                             wr_irq_ack;
  logic        [NUM_RINGS-1:0]         wr_fe_ring_busy;
  logic        [NUM_JOB_TAGS-1:0]      wr_fe_job_busy;
  logic                                seq_wr_open0_valid;
  logic                                wr_seq_open0_ready;
  wr_open_t                            seq_wr_open0;

  // Execution units
  exec_e      seq_exec_select;
  logic       seq_exec_job_valid;
  logic       exec_seq_job_ready;
  unit_job_t  seq_exec_job;
  logic       seq_exec_abort;
  logic       exec_seq_done_valid;
  unit_done_t exec_seq_done;
  logic       table_path;
  logic       filter_path;
  logic       part_path;
  logic       sort_path;
  logic       dec_cmd_valid;
  logic       dec_cmd_ready;
  dec_cmd_t   dec_cmd;
  logic       hash_row_ready;
  logic       hash_out_ready;

  // Filter unit
  logic                                   seq_filter_job_valid;
  logic                                   filter_seq_job_ready;
  logic                                   filter_seq_done_valid;
  unit_done_t                             filter_seq_done;
  logic                                   filter_dec_cmd_valid;
  dec_cmd_t                               filter_dec_cmd;
  logic                                   filter_row_ready;
  logic       [NUM_WR_STREAMS-1:0]        filter_wr_open_valid;
  wr_open_t   [NUM_WR_STREAMS-1:0]        filter_wr_open;
  logic       [NUM_WR_STREAMS-1:0]        filter_wr_valid;
  wr_bytes_t  [NUM_WR_STREAMS-1:0]        filter_wr_bytes;
  logic                                   filter_wr_line_valid;
  wr_line_t                               filter_wr_line;

  // Partitioner
  logic       seq_part_job_valid;
  logic       part_seq_job_ready;
  logic       part_seq_done_valid;
  unit_done_t part_seq_done;
  logic       part_dec_cmd_valid;
  dec_cmd_t   part_dec_cmd;
  logic       part_hash_ready;
  logic       part_wr_line_valid;
  wr_line_t   part_wr_line;
  ras_event_t part_ras_event;
  logic       part_ras_inject_taken;

  // Sort unit
  logic                                   seq_sort_job_valid;
  logic                                   sort_seq_job_ready;
  logic                                   sort_seq_done_valid;
  unit_done_t                             sort_seq_done;
  logic                                   sort_dec_cmd_valid;
  dec_cmd_t                               sort_dec_cmd;
  logic                                   sort_row_ready;
  logic       [NUM_LEAVES-1:0]            sort_rd_cmd_valid;
  rd_cmd_t    [NUM_LEAVES-1:0]            sort_rd_cmd;
  logic       [NUM_LEAVES-1:0]            sort_rd_ready;
  logic       [NUM_WR_STREAMS-1:0]        sort_wr_open_valid;
  wr_open_t   [NUM_WR_STREAMS-1:0]        sort_wr_open;
  logic       [NUM_WR_STREAMS-1:0]        sort_wr_valid;
  wr_bytes_t  [NUM_WR_STREAMS-1:0]        sort_wr_bytes;
  ras_report_t                            sort_ras_report;
  logic                                   sort_ras_inject_taken;
  logic                                   sort_rcv_join_active;

  // Interrupt controller
  logic                 irq_wr_line_valid;
  logic                 wr_irq_line_ready;
  wr_line_t             irq_wr_line;
  logic [NUM_RINGS-1:0] irq_fe_ring_busy;

  // RAS
  ras_event_t  [NUM_RAS_SOURCES-1:0] unit_ras_event;
  ras_inject_t [NUM_MEMORIES-1:0]    ras_mem_inject;
  logic        [NUM_MEMORIES-1:0]    mem_ras_inject_taken;
  ras_inject_t [NUM_MEMORIES-1:0]    ras_inject_arm;
  logic        [NUM_MEMORIES-1:0]    ras_inject_taken_s1;
  ras_event_t                        rd_ras_event;
  ras_event_t                        fe_ras_event;
  ras_event_t                        dec_ras_event;
  ras_report_t                       ht_ras_report;
  ras_event_t                        wr_ras_event;
  ras_event_t                        seq_ras_event;
  logic                              rd_ras_inject_taken;
  logic                              ht_ras_inject_taken_table;
  logic                              ht_ras_inject_taken_overflow;
  logic                              ht_ras_inject_taken_retire;
  logic                              wr_ras_inject_taken;
  logic                              dec_ras_inject_taken_bitmap;
  logic                              dec_ras_inject_taken_queue;
  logic                              fe_ras_inject_taken;
  logic                              seq_ras_inject_taken;
  logic                              sort_ras_inject_taken_group;
  logic                              sort_ras_inject_taken_tree;
  logic                              ras_scrub_tick;
  ras_scrub_t                        ras_scrub;
  ras_scrub_t                        ras_seq_scrub_s1;
  ras_scrub_t                        ras_rd_scrub_s1;
  ras_scrub_t                        ras_dec_scrub_s1;
  ras_scrub_t                        ras_ht_scrub_s1;
  ras_scrub_t                        ras_part_scrub_s1;
  ras_scrub_t                        ras_sort_scrub_s1;
  ras_scrub_t                        ras_wr_scrub_s1;
  ras_report_t [NUM_RAS_REPORTS-1:0] unit_ras_report;
  ras_report_t                       part_ras_scrub_report;
  ras_report_t                       misc_ras_report;
  ras_event_t                        rd_ras_scrub_event;
  ras_event_t [NUM_COLUMNS-1:0]      dec_ras_scrub_event;
  ras_event_t                        seq_ras_scrub_event;
  ras_event_t [NUM_FILTER_FIFOS-1:0] filter_ras_event;
  ras_event_t                        hash_ras_event;
  ras_event_t [NUM_WR_STREAMS-1:0]   wr_ras_scrub_event;

  // Register stages between units
  logic     filter_stage_ready;
  logic     part_stage_ready;
  logic     sort_stage_ready;
  logic     seq_filter_job_valid_s1;
  logic     seq_part_job_valid_s1;
  logic     seq_sort_job_valid_s1;
  logic     seq_filter_abort_s1;
  logic     seq_part_abort_s1;
  logic     seq_sort_abort_s1;
  logic     seq_dec_abort_s1;
  logic     seq_hash_abort_s1;
  logic     seq_ht_abort_s1;
  logic     seq_rd_abort_valid_s1;
  job_tag_t seq_rd_abort_job_s1;
  logic     seq_wr_abort_valid_s1;
  job_tag_t seq_wr_abort_job_s1;
  logic     seq_wr_settle_valid_s1;
  job_tag_t seq_wr_settle_job_s1;
  logic     seq_wr_job_valid_s1;
  job_tag_t seq_wr_job_tag_s1;
  logic     open0_stage_ready;
  logic     seq_wr_open0_valid_s1;
  wr_open_t seq_wr_open0_s1;
  logic     table_path_q;
  logic     filter_path_q;
  logic     part_path_q;
  logic     sort_path_q;

  // ==========================================================================
  // REGISTERS AND INTERRUPTS
  // ==========================================================================
  rh_registers u_registers (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .reg_fe_ring_cfg       (reg_fe_ring_cfg),
      .reg_fe_global_cfg     (reg_fe_global_cfg),
      .reg_ras_cfg           (reg_ras_cfg),
      .reg_fe_doorbell       (reg_fe_doorbell),
      .reg_fe_abort          (reg_fe_abort),
      .reg_fe_ring_reset     (reg_fe_ring_reset),
      .reg_fe_soft_reset     (reg_fe_soft_reset),
      .reg_wr_hold           (reg_wr_hold),
      .reg_soft_answered     (reg_soft_answered),
      .reg_irq_clear         (reg_irq_clear),
      .reg_irq_write         (reg_irq_write),
      .reg_ras_clear         (reg_ras_clear),
      .reg_ras_irq_clear     (reg_ras_irq_clear),
      .reg_ras_inject_single (reg_ras_inject_single),
      .reg_ras_inject_double (reg_ras_inject_double),
      .reg_ras_irq_mask      (reg_ras_irq_mask),
      .fe_reg_ring_status    (fe_reg_ring_status),
      .fe_reg_global_status  (fe_reg_global_status),
      .irq_reg_flags         (irq_reg_flags),
      .irq_ring              (irq_ring),
      .irq_ras               (irq_ras),
      .ras_reg_status        (ras_reg_status),
      .ras_reg_inject_armed  (ras_reg_inject_armed)
  );

  rh_irq_ctrl u_irq_ctrl (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .unit_rst_n         (unit_rst_n),
      .reg_fe_ring_cfg    (reg_fe_ring_cfg),
      .reg_irq_clear      (reg_irq_clear),
      .reg_irq_write      (reg_irq_write),
      .reg_fe_ring_reset  (reg_fe_ring_reset),
      .reg_irq_soft_hold  (reg_wr_hold),
      .fe_irq_event_valid (fe_irq_event_valid),
      .fe_irq_event       (fe_irq_event),
      .fe_irq_ring_reset  (fe_irq_ring_reset),
      .irq_wr_line_valid  (irq_wr_line_valid),
      .wr_irq_line_ready  (wr_irq_line_ready),
      .irq_wr_line        (irq_wr_line),
      .wr_irq_ack_valid   (wr_irq_ack_valid),
      .wr_irq_ack         (wr_irq_ack),
      .irq_fe_ring_busy   (irq_fe_ring_busy),
      .irq_reg_flags      (irq_reg_flags),
      .irq_ring           (irq_ring)
  );

  // ==========================================================================
  // JOB FRONT END AND SEQUENCER
  // ==========================================================================
  rh_job_frontend u_frontend (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .reg_fe_ring_cfg      (reg_fe_ring_cfg),
      .reg_fe_global_cfg    (reg_fe_global_cfg),
      .reg_fe_doorbell      (reg_fe_doorbell),
      .reg_fe_abort         (reg_fe_abort),
      .reg_fe_ring_reset    (reg_fe_ring_reset),
      .reg_fe_soft_reset    (reg_fe_soft_reset),
      .fe_reg_ring_status   (fe_reg_ring_status),
      .fe_reg_global_status (fe_reg_global_status),
      .fe_rd_cmd_valid      (fe_rd_cmd_valid),
      .rd_fe_cmd_ready      (rd_unit_cmd_ready[STREAM_FRONTEND]),
      .fe_rd_cmd            (fe_rd_cmd),
      .rd_fe_data_valid     (rd_unit_data_valid),
      .rd_fe_data           (rd_unit_data),
      .rd_fe_data_corrected (rd_unit_data_corrected),
      .fe_rd_ready          (fe_rd_ready),
      .rd_fe_drained        (rd_fe_drained),
      .fe_wr_line_valid     (fe_wr_line_valid),
      .wr_fe_line_ready     (wr_fe_line_ready),
      .fe_wr_line           (fe_wr_line),
      .wr_fe_ack_valid      (wr_fe_ack_valid),
      .wr_fe_ack            (wr_fe_ack),
      .wr_fe_ack_poisoned   (wr_fe_ack_poisoned),
      .wr_fe_ring_busy      (wr_fe_ring_busy),
      .rd_fe_job_busy       (rd_seq_job_busy),
      .wr_fe_job_busy       (wr_fe_job_busy),
      .fe_seq_job_valid     (fe_seq_job_valid),
      .seq_fe_job_ready     (seq_fe_job_ready),
      .fe_seq_job           (fe_seq_job),
      .seq_fe_done_valid    (seq_fe_done_valid),
      .seq_fe_done          (seq_fe_done),
      .fe_seq_abort_valid   (fe_seq_abort_valid),
      .fe_seq_abort_silent  (fe_seq_abort_silent),
      .fe_irq_event_valid   (fe_irq_event_valid),
      .fe_irq_event         (fe_irq_event),
      .fe_irq_ring_reset    (fe_irq_ring_reset),
      .irq_fe_ring_busy     (irq_fe_ring_busy),
      .fe_seq_table_held               (fe_seq_table_held),
      .fe_seq_table_owner              (fe_seq_table_owner),
      .fe_seq_table_release_valid      (fe_seq_table_release_valid),
      .fe_seq_table_release_invalidate (fe_seq_table_release_invalidate),
      .seq_fe_table_invalid            (seq_fe_table_invalid),
      .seq_fe_table_recovery           (seq_fe_table_recovery),
      .fe_soft_reset        (fe_soft_reset),
      .fe_ras_event         (fe_ras_event),
      .ras_fe_inject        (ras_mem_inject[MEM_FRONTEND]),
      .fe_ras_inject_taken  (fe_ras_inject_taken)
  );

  // Recovery sits between the front end and the sequencer. Ring jobs pass
  // through, and a PROBE on a table marked for recovery is run as internal jobs.
  rh_recovery_controller u_recovery (
      .clk                         (clk),
      .rst_n                       (unit_rst_n),
      .fe_rcv_job_valid            (fe_seq_job_valid),
      .rcv_fe_job_ready            (seq_fe_job_ready),
      .fe_rcv_job                  (fe_seq_job),
      .rcv_fe_done_valid           (seq_fe_done_valid),
      .rcv_fe_done                 (seq_fe_done),
      .fe_rcv_abort_valid          (fe_seq_abort_valid),
      .fe_rcv_abort_silent         (fe_seq_abort_silent),
      .fe_rcv_table_held           (fe_seq_table_held),
      .fe_rcv_table_owner          (fe_seq_table_owner),
      .rcv_seq_job_valid           (rcv_seq_job_valid),
      .seq_rcv_job_ready           (seq_rcv_job_ready),
      .rcv_seq_job                 (rcv_seq_job),
      .rcv_seq_job_internal        (rcv_seq_job_internal),
      .seq_rcv_done_valid          (seq_rcv_done_valid),
      .seq_rcv_done                (seq_rcv_done),
      .rcv_seq_abort_valid         (rcv_seq_abort_valid),
      .rcv_seq_abort_silent        (rcv_seq_abort_silent),
      .rcv_seq_table_invalidate    (rcv_seq_table_invalidate),
      .seq_rcv_table_invalid       (seq_fe_table_invalid),
      .seq_rcv_table_recovery      (seq_fe_table_recovery),
      .rcv_seq_build_read_valid    (rcv_seq_build_read_valid),
      .rcv_seq_build_read_index    (rcv_seq_build_read_index),
      .seq_rcv_build_valid         (seq_rcv_build_valid),
      .seq_rcv_build               (seq_rcv_build),
      .seq_rcv_build_uncorrectable (seq_rcv_build_uncorrectable),
      .seq_rcv_build_count         (seq_rcv_build_count),
      .part_rcv_start_valid        (part_rcv_start_valid),
      .part_rcv_start_index        (part_rcv_start_index),
      .part_rcv_start_rows         (part_rcv_start_rows),
      .sort_rcv_join_active        (sort_rcv_join_active),
      .rcv_filter_field            (rcv_filter_field),
      .rcv_splice_track            (rcv_splice_track),
      .rcv_splice_clear            (rcv_splice_clear),
      .rcv_splice_arm              (rcv_splice_arm),
      .rcv_splice_flush            (rcv_splice_flush)
  );

  rh_job_sequencer u_sequencer (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .fe_seq_job_valid      (rcv_seq_job_valid),
      .seq_fe_job_ready      (seq_rcv_job_ready),
      .fe_seq_job            (rcv_seq_job),
      .rcv_seq_job_internal  (rcv_seq_job_internal),
      .seq_fe_done_valid     (seq_rcv_done_valid),
      .seq_fe_done           (seq_rcv_done),
      .fe_seq_abort_valid    (rcv_seq_abort_valid),
      .fe_seq_abort_silent   (rcv_seq_abort_silent),
      .fe_seq_table_held               (fe_seq_table_held),
      .fe_seq_table_owner              (fe_seq_table_owner),
      .fe_seq_table_release_valid      (fe_seq_table_release_valid),
      .fe_seq_table_release_invalidate (fe_seq_table_release_invalidate),
      .seq_fe_table_invalid            (seq_fe_table_invalid),
      .seq_fe_table_recovery           (seq_fe_table_recovery),
      .rcv_seq_table_invalidate        (rcv_seq_table_invalidate),
      .rcv_seq_build_read_valid        (rcv_seq_build_read_valid),
      .rcv_seq_build_read_index        (rcv_seq_build_read_index),
      .seq_rcv_build_valid             (seq_rcv_build_valid),
      .seq_rcv_build                   (seq_rcv_build),
      .seq_rcv_build_uncorrectable     (seq_rcv_build_uncorrectable),
      .seq_rcv_build_count             (seq_rcv_build_count),
      .seq_ras_event                   (seq_ras_event),
      .ras_seq_scrub                   (ras_seq_scrub_s1),
      .seq_ras_scrub_event             (seq_ras_scrub_event),
      .ras_seq_inject                  (ras_mem_inject[MEM_BUILD_LIST]),
      .seq_ras_inject_taken            (seq_ras_inject_taken),
      .seq_dec_cmd_valid     (seq_dec_cmd_valid),
      .dec_seq_cmd_ready     (dec_seq_cmd_ready && table_path_q),
      .seq_dec_cmd           (seq_dec_cmd),
      .seq_dec_abort         (seq_dec_abort),
      .dec_seq_done_valid    (dec_seq_done_valid),
      .dec_seq_done          (dec_seq_done),
      .seq_hash_seed         (seq_hash_seed),
      .seq_hash_key1_enable  (seq_hash_key1_enable),
      .seq_hash_abort        (seq_hash_abort),
      .seq_ht_cmd_valid      (seq_ht_cmd_valid),
      .ht_seq_cmd_ready      (ht_seq_cmd_ready),
      .seq_ht_cmd            (seq_ht_cmd),
      .seq_ht_abort          (seq_ht_abort),
      .seq_exec_select       (seq_exec_select),
      .seq_exec_job_valid    (seq_exec_job_valid),
      .exec_seq_job_ready    (exec_seq_job_ready),
      .seq_exec_job          (seq_exec_job),
      .seq_exec_abort        (seq_exec_abort),
      .exec_seq_done_valid   (exec_seq_done_valid),
      .exec_seq_done         (exec_seq_done),
      .ht_seq_done_valid     (ht_seq_done_valid),
      .ht_seq_done           (ht_seq_done),
      .rd_seq_fault_valid    (rd_seq_fault_valid),
      .rd_seq_fault          (rd_seq_fault),
      .seq_rd_abort_valid    (seq_rd_abort_valid),
      .seq_rd_abort_job      (seq_rd_abort_job),
      .rd_seq_drained_valid  (rd_seq_drained_valid),
      .rd_seq_drained_job    (rd_seq_drained_job),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job  (rd_seq_corrected_job),
      .seq_wr_job_valid      (seq_wr_job_valid),
      .seq_wr_job_tag        (seq_wr_job_tag),
      .seq_wr_job_buffers    (seq_wr_job_buffers),
      .seq_wr_open_valid     (seq_wr_open0_valid),
      .wr_seq_open_ready     (open0_stage_ready),
      .seq_wr_open           (seq_wr_open0),
      .seq_wr_settle_valid   (seq_wr_settle_valid),
      .seq_wr_settle_job     (seq_wr_settle_job),
      .wr_seq_settled_valid  (wr_seq_settled_valid),
      .wr_seq_settled        (wr_seq_settled),
      .seq_wr_abort_valid    (seq_wr_abort_valid),
      .seq_wr_abort_job      (seq_wr_abort_job),
      .wr_seq_fault_valid    (wr_seq_fault_valid),
      .wr_seq_fault_job      (wr_seq_fault_job),
      .wr_seq_fault_address  (wr_seq_fault_address)
  );

  // ==========================================================================
  // SEQUENCER STAGES
  // ==========================================================================
  // Job starts, commands to the write engine and aborts reach each unit
  // through a register of its own, a cycle after the sequencer sends them, so
  // every abort stays in order behind the commands of its job and the settle
  // after an abort stays a cycle behind the abort.
  rh_job_stage u_filter_job_stage (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .seq_stage_job_valid  (seq_filter_job_valid),
      .stage_seq_job_ready  (filter_stage_ready),
      .seq_stage_abort      (seq_exec_abort),
      .stage_unit_job_valid (seq_filter_job_valid_s1),
      .unit_stage_job_ready (filter_seq_job_ready),
      .stage_unit_abort     (seq_filter_abort_s1)
  );

  rh_job_stage u_part_job_stage (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .seq_stage_job_valid  (seq_part_job_valid),
      .stage_seq_job_ready  (part_stage_ready),
      .seq_stage_abort      (seq_exec_abort),
      .stage_unit_job_valid (seq_part_job_valid_s1),
      .unit_stage_job_ready (part_seq_job_ready),
      .stage_unit_abort     (seq_part_abort_s1)
  );

  rh_job_stage u_sort_job_stage (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .seq_stage_job_valid  (seq_sort_job_valid),
      .stage_seq_job_ready  (sort_stage_ready),
      .seq_stage_abort      (seq_exec_abort),
      .stage_unit_job_valid (seq_sort_job_valid_s1),
      .unit_stage_job_ready (sort_seq_job_ready),
      .stage_unit_abort     (seq_sort_abort_s1)
  );

  rh_stage_register u_dec_abort_stage (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .source      (seq_dec_abort),
      .destination (seq_dec_abort_s1)
  );

  rh_stage_register u_hash_abort_stage (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .source      (seq_hash_abort),
      .destination (seq_hash_abort_s1)
  );

  rh_stage_register u_ht_abort_stage (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .source      (seq_ht_abort),
      .destination (seq_ht_abort_s1)
  );

  rh_stage_register #(
      .WIDTH ($bits(job_tag_t) + 1)
  ) u_rd_abort_stage (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .source      ({seq_rd_abort_valid, seq_rd_abort_job}),
      .destination ({seq_rd_abort_valid_s1, seq_rd_abort_job_s1})
  );

  rh_stage_register #(
      .WIDTH (3 * ($bits(job_tag_t) + 1))
  ) u_wr_command_stage (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .source      ({seq_wr_job_valid, seq_wr_job_tag, seq_wr_settle_valid, seq_wr_settle_job,
                     seq_wr_abort_valid, seq_wr_abort_job}),
      .destination ({seq_wr_job_valid_s1, seq_wr_job_tag_s1, seq_wr_settle_valid_s1,
                     seq_wr_settle_job_s1, seq_wr_abort_valid_s1, seq_wr_abort_job_s1})
  );

  // The open of a join's output stream follows its job start by a cycle at
  // least, as the write engine needs, and an abort drops it if the write
  // engine has not taken it.
  rh_handoff_stage #(
      .WIDTH ($bits(wr_open_t))
  ) u_open0_stage (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .flush     (seq_wr_abort_valid),
      .in_valid  (seq_wr_open0_valid),
      .in_ready  (open0_stage_ready),
      .in_data   (seq_wr_open0),
      .out_valid (seq_wr_open0_valid_s1),
      .out_ready (wr_seq_open0_ready),
      .out_data  (seq_wr_open0_s1)
  );

  // ==========================================================================
  // READ PATH
  // ==========================================================================
  // Stream 0 is the front end, 1 to 8 the decoder columns, 9 to 24 the sort leaves.
  always_comb begin
    unit_rd_cmd_valid = '0;
    unit_rd_cmd       = '0;
    unit_rd_ready     = '0;
    unit_rd_cmd_valid[STREAM_FRONTEND] = fe_rd_cmd_valid;
    unit_rd_cmd[STREAM_FRONTEND]       = fe_rd_cmd;
    unit_rd_ready[STREAM_FRONTEND]     = fe_rd_ready;
    for (int port = 0; port < NUM_DEC_PORTS; port++) begin
      unit_rd_cmd_valid[STREAM_SIDE_A+port] = dec_rd_cmd_valid[port];
      unit_rd_cmd[STREAM_SIDE_A+port]       = dec_rd_cmd[port];
      unit_rd_ready[STREAM_SIDE_A+port]     = dec_rd_ready[port];
    end
    for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      unit_rd_cmd_valid[STREAM_LEAF+leaf] = sort_rd_cmd_valid[leaf];
      unit_rd_cmd[STREAM_LEAF+leaf]       = sort_rd_cmd[leaf];
      unit_rd_ready[STREAM_LEAF+leaf]     = sort_rd_ready[leaf];
    end
  end

  rh_read_engine #(
      .SLOTS      (READ_SLOTS),
      .SLOT_LINES (READ_SLOT_LINES)
  ) u_read_engine (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .unit_rd_cmd_valid    (unit_rd_cmd_valid),
      .rd_unit_cmd_ready    (rd_unit_cmd_ready),
      .unit_rd_cmd          (unit_rd_cmd),
      .rd_unit_data_valid   (rd_unit_data_valid),
      .rd_unit_data         (rd_unit_data),
      .rd_unit_data_corrected(rd_unit_data_corrected),
      .unit_rd_ready        (unit_rd_ready),
      .rd_seq_fault_valid   (rd_seq_fault_valid),
      .rd_seq_fault         (rd_seq_fault),
      .seq_rd_abort_valid   (seq_rd_abort_valid_s1),
      .seq_rd_abort_job     (seq_rd_abort_job_s1),
      .rd_seq_drained_valid (rd_seq_drained_valid),
      .rd_seq_drained_job   (rd_seq_drained_job),
      .rd_seq_job_busy      (rd_seq_job_busy),
      .rd_seq_corrected_valid(rd_seq_corrected_valid),
      .rd_seq_corrected_job (rd_seq_corrected_job),
      .reg_rd_hold          (reg_wr_hold),
      .rd_fe_drained        (rd_fe_drained),
      .rd_ras_event         (rd_ras_event),
      .ras_rd_inject        (ras_mem_inject[MEM_REASSEMBLY]),
      .rd_ras_inject_taken  (rd_ras_inject_taken),
      .ras_rd_scrub         (ras_rd_scrub_s1),
      .rd_ras_scrub_event   (rd_ras_scrub_event)
  );

  // ==========================================================================
  // UNIT SELECTION
  // ==========================================================================
  // The sequencer holds the select from a job's check to its report, so every
  // mux below changes only between jobs.
  assign table_path  = seq_exec_select == EXEC_TABLE;
  assign filter_path = seq_exec_select == EXEC_FILTER;
  assign part_path   = seq_exec_select == EXEC_PARTITION;
  assign sort_path   = seq_exec_select == EXEC_SORT;

  // Registered copies gate the handshakes at the units' ports, which keeps
  // the select's fan-out to the muxes off those paths. They follow the
  // select a cycle late, and a job starts no unit in the cycle after its
  // check, when the select changes.
  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      table_path_q  <= 1'b1;
      filter_path_q <= 1'b0;
      part_path_q   <= 1'b0;
      sort_path_q   <= 1'b0;
    end else begin
      table_path_q  <= table_path;
      filter_path_q <= filter_path;
      part_path_q   <= part_path;
      sort_path_q   <= sort_path;
    end
  end

  assign seq_filter_job_valid = seq_exec_job_valid && filter_path;
  assign seq_part_job_valid   = seq_exec_job_valid && part_path;
  assign seq_sort_job_valid   = seq_exec_job_valid && sort_path;

  always_comb begin
    exec_seq_job_ready  = 1'b0;
    exec_seq_done_valid = 1'b0;
    exec_seq_done       = sort_seq_done;
    dec_cmd_valid       = seq_dec_cmd_valid;
    dec_cmd             = seq_dec_cmd;
    unique case (seq_exec_select)
      EXEC_FILTER: begin
        exec_seq_job_ready  = filter_stage_ready;
        exec_seq_done_valid = filter_seq_done_valid;
        exec_seq_done       = filter_seq_done;
        dec_cmd_valid       = filter_dec_cmd_valid;
        dec_cmd             = filter_dec_cmd;
      end
      EXEC_PARTITION: begin
        exec_seq_job_ready  = part_stage_ready;
        exec_seq_done_valid = part_seq_done_valid;
        exec_seq_done       = part_seq_done;
        dec_cmd_valid       = part_dec_cmd_valid;
        dec_cmd             = part_dec_cmd;
      end
      EXEC_SORT: begin
        exec_seq_job_ready  = sort_stage_ready;
        exec_seq_done_valid = sort_seq_done_valid;
        exec_seq_done       = sort_seq_done;
        dec_cmd_valid       = sort_dec_cmd_valid;
        dec_cmd             = sort_dec_cmd;
      end
      default: begin
      end
    endcase
  end

  assign dec_seq_cmd_ready = dec_cmd_ready;

  // Decoder rows go to the hash unit for joins and partitioning
  always_comb begin
    unique case (seq_exec_select)
      EXEC_FILTER: row_dec_ready = filter_row_ready;
      EXEC_SORT:   row_dec_ready = sort_row_ready;
      default:     row_dec_ready = hash_row_ready;
    endcase
  end

  assign hash_out_ready = part_path ? part_hash_ready : ht_hash_ready;

  // Rows read for a recovery sub-partition are narrowed to its hash field
  rh_recovery_row_filter u_recovery_row_filter (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .flush             (seq_hash_abort_s1),
      .rcv_filter_field  (rcv_filter_field),
      .hash_filter_valid (hash_ht_valid),
      .filter_hash_ready (filter_hash_ready),
      .hash_filter_beat  (hash_ht_beat),
      .filter_unit_valid (filter_unit_valid),
      .unit_filter_ready (hash_out_ready),
      .filter_unit_beat  (filter_unit_beat)
  );

  rh_page_decoder u_decoder (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .seq_dec_cmd_valid  (dec_cmd_valid),
      .dec_seq_cmd_ready  (dec_cmd_ready),
      .seq_dec_cmd        (dec_cmd),
      .seq_dec_abort      (seq_dec_abort_s1),
      .dec_seq_done_valid (dec_seq_done_valid),
      .dec_seq_done       (dec_seq_done),
      .dec_rd_cmd_valid   (dec_rd_cmd_valid),
      .rd_dec_cmd_ready   (rd_unit_cmd_ready[STREAM_SIDE_A+:NUM_DEC_PORTS]),
      .dec_rd_cmd         (dec_rd_cmd),
      .rd_dec_data_valid  (rd_unit_data_valid),
      .rd_dec_data        (rd_unit_data),
      .dec_rd_ready       (dec_rd_ready),
      .dec_row_valid      (dec_row_valid),
      .row_dec_ready      (row_dec_ready),
      .dec_row_beat       (dec_row_beat),
      .dec_ras_event      (dec_ras_event),
      .ras_dec_scrub      (ras_dec_scrub_s1),
      .dec_ras_scrub_event(dec_ras_scrub_event),
      .ras_dec_inject_bitmap      (ras_mem_inject[MEM_BITMAP]),
      .ras_dec_inject_queue       (ras_mem_inject[MEM_VALUE_QUEUE]),
      .dec_ras_inject_taken_bitmap(dec_ras_inject_taken_bitmap),
      .dec_ras_inject_taken_queue (dec_ras_inject_taken_queue)
  );

  // ==========================================================================
  // JOIN DATAPATH
  // ==========================================================================
  rh_hash_unit u_hash_unit (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .seq_hash_seed        (seq_hash_seed),
      .seq_hash_key1_enable (seq_hash_key1_enable),
      .seq_hash_abort       (seq_hash_abort_s1),
      .row_hash_valid       (dec_row_valid && (table_path_q || part_path_q)),
      .hash_row_ready       (hash_row_ready),
      .row_hash_beat        (dec_row_beat),
      .hash_ht_valid        (hash_ht_valid),
      .ht_hash_ready        (filter_hash_ready),
      .hash_ht_beat         (hash_ht_beat),
      .hash_ras_event       (hash_ras_event)
  );

  rh_hash_table #(
      .BANKS            (TABLE_BANKS),
      .BUCKETS_PER_HALF (TABLE_BUCKETS_PER_HALF),
      .WAYS             (TABLE_WAYS),
      .OVERFLOW_CHUNKS  (TABLE_OVERFLOW_CHUNKS),
      .RETIRE_DEPTH     (TABLE_RETIRE_DEPTH)
  ) u_hash_table (
      .clk                          (clk),
      .rst_n                        (unit_rst_n),
      .seq_ht_cmd_valid             (seq_ht_cmd_valid),
      .ht_seq_cmd_ready             (ht_seq_cmd_ready),
      .seq_ht_cmd                   (seq_ht_cmd),
      .seq_ht_abort                 (seq_ht_abort_s1),
      .hash_ht_valid                (filter_unit_valid && table_path_q),
      .ht_hash_ready                (ht_hash_ready),
      .hash_ht_beat                 (filter_unit_beat),
      .ht_wr_valid                  (ht_wr_valid),
      .wr_ht_ready                  (wr_ht_ready),
      .ht_wr_bytes                  (ht_wr_bytes),
      .ht_seq_done_valid            (ht_seq_done_valid),
      .ht_seq_done                  (ht_seq_done),
      .ht_ras_report                (ht_ras_report),
      .ras_ht_inject_table          (ras_mem_inject[MEM_TABLE]),
      .ras_ht_inject_overflow       (ras_mem_inject[MEM_OVERFLOW]),
      .ras_ht_scrub                 (ras_ht_scrub_s1),
      .ht_ras_inject_taken_table    (ht_ras_inject_taken_table),
      .ht_ras_inject_taken_overflow (ht_ras_inject_taken_overflow),
      .ras_ht_inject_retire         (ras_mem_inject[MEM_RETIRE]),
      .ht_ras_inject_taken_retire   (ht_ras_inject_taken_retire)
  );

  // ==========================================================================
  // EXECUTION UNITS
  // ==========================================================================
  rh_filter_unit u_filter_unit (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .seq_filter_job_valid  (seq_filter_job_valid_s1),
      .filter_seq_job_ready  (filter_seq_job_ready),
      .seq_filter_job        (seq_exec_job),
      .seq_filter_abort      (seq_filter_abort_s1),
      .filter_seq_done_valid (filter_seq_done_valid),
      .filter_seq_done       (filter_seq_done),
      .filter_dec_cmd_valid  (filter_dec_cmd_valid),
      .dec_filter_cmd_ready  (dec_cmd_ready && filter_path_q),
      .filter_dec_cmd        (filter_dec_cmd),
      .dec_filter_done_valid (dec_seq_done_valid && filter_path_q),
      .dec_filter_done       (dec_seq_done),
      .row_filter_valid      (dec_row_valid && filter_path_q),
      .filter_row_ready      (filter_row_ready),
      .row_filter_beat       (dec_row_beat),
      .filter_wr_open_valid  (filter_wr_open_valid),
      .wr_filter_open_ready  (wr_seq_open_ready & {NUM_WR_STREAMS{filter_path_q}}),
      .filter_wr_open        (filter_wr_open),
      .filter_wr_valid       (filter_wr_valid),
      .wr_filter_ready       (wr_unit_ready & {NUM_WR_STREAMS{filter_path_q}}),
      .filter_wr_bytes       (filter_wr_bytes),
      .filter_wr_line_valid  (filter_wr_line_valid),
      .wr_filter_line_ready  (wr_unit_line_ready[WR_PORT_DATA] && filter_path_q),
      .filter_wr_line        (filter_wr_line),
      .wr_filter_job_busy    (wr_fe_job_busy),
      .filter_ras_event      (filter_ras_event)
  );

  rh_partitioner u_partitioner (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .seq_part_job_valid    (seq_part_job_valid_s1),
      .part_seq_job_ready    (part_seq_job_ready),
      .seq_part_job          (seq_exec_job),
      .seq_part_abort        (seq_part_abort_s1),
      .part_seq_done_valid   (part_seq_done_valid),
      .part_seq_done         (part_seq_done),
      .part_dec_cmd_valid    (part_dec_cmd_valid),
      .dec_part_cmd_ready    (dec_cmd_ready && part_path_q),
      .part_dec_cmd          (part_dec_cmd),
      .dec_part_done_valid   (dec_seq_done_valid && part_path_q),
      .dec_part_done         (dec_seq_done),
      .hash_part_valid       (filter_unit_valid && part_path_q),
      .part_hash_ready       (part_hash_ready),
      .hash_part_beat        (filter_unit_beat),
      .part_wr_line_valid    (part_wr_line_valid),
      .wr_part_line_ready    (wr_unit_line_ready[WR_PORT_DATA] && part_path_q),
      .part_wr_line          (part_wr_line),
      .wr_part_job_busy      (wr_fe_job_busy),
      .part_ras_event        (part_ras_event),
      .ras_part_inject       (ras_mem_inject[MEM_PARTITION]),
      .part_ras_inject_taken (part_ras_inject_taken),
      .ras_part_scrub        (ras_part_scrub_s1),
      .part_ras_scrub_report (part_ras_scrub_report),
      .part_rcv_start_valid  (part_rcv_start_valid),
      .part_rcv_start_index  (part_rcv_start_index),
      .part_rcv_start_rows   (part_rcv_start_rows)
  );

  rh_sort_unit u_sort_unit (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .seq_sort_job_valid    (seq_sort_job_valid_s1),
      .sort_seq_job_ready    (sort_seq_job_ready),
      .seq_sort_job          (seq_exec_job),
      .seq_sort_abort        (seq_sort_abort_s1),
      .sort_seq_done_valid   (sort_seq_done_valid),
      .sort_seq_done         (sort_seq_done),
      .sort_dec_cmd_valid    (sort_dec_cmd_valid),
      .dec_sort_cmd_ready    (dec_cmd_ready && sort_path_q),
      .sort_dec_cmd          (sort_dec_cmd),
      .dec_sort_done_valid   (dec_seq_done_valid && sort_path_q),
      .dec_sort_done         (dec_seq_done),
      .row_sort_valid        (dec_row_valid && sort_path_q),
      .sort_row_ready        (sort_row_ready),
      .row_sort_beat         (dec_row_beat),
      .sort_rd_cmd_valid     (sort_rd_cmd_valid),
      .rd_sort_cmd_ready     (rd_unit_cmd_ready[STREAM_LEAF+:NUM_LEAVES]),
      .sort_rd_cmd           (sort_rd_cmd),
      .rd_sort_data_valid    (rd_unit_data_valid),
      .rd_sort_data          (rd_unit_data),
      .sort_rd_ready         (sort_rd_ready),
      .sort_wr_open_valid    (sort_wr_open_valid),
      .wr_sort_open_ready    (wr_seq_open_ready & {NUM_WR_STREAMS{sort_path_q}}),
      .sort_wr_open          (sort_wr_open),
      .sort_wr_valid         (sort_wr_valid),
      .wr_sort_ready         (wr_unit_ready & {NUM_WR_STREAMS{sort_path_q}}),
      .sort_wr_bytes         (sort_wr_bytes),
      .wr_sort_job_busy      (wr_fe_job_busy),
      .sort_ras_report       (sort_ras_report),
      .ras_sort_inject       (ras_mem_inject[MEM_RUN_BUFFER]),
      .sort_ras_inject_taken (sort_ras_inject_taken),
      .ras_sort_inject_group (ras_mem_inject[MEM_MERGE_GROUP]),
      .sort_ras_inject_taken_group (sort_ras_inject_taken_group),
      .ras_sort_inject_tree  (ras_mem_inject[MEM_MERGE_TREE]),
      .sort_ras_inject_taken_tree (sort_ras_inject_taken_tree),
      .sort_rcv_join_active  (sort_rcv_join_active),
      .ras_sort_scrub        (ras_sort_scrub_s1)
  );

  // ==========================================================================
  // WRITE PATH
  // ==========================================================================
  // Stream 0 carries join, filter and sort records, stream 1 null arrays and
  // the selection bitmap, and the data line port partition scatter writes.
  always_comb begin
    seq_wr_open_valid = '0;
    seq_wr_open       = '0;
    unit_wr_valid     = '0;
    unit_wr_bytes     = '0;
    unique case (seq_exec_select)
      EXEC_FILTER: begin
        seq_wr_open_valid = filter_wr_open_valid;
        seq_wr_open       = filter_wr_open;
        unit_wr_valid     = filter_wr_valid;
        unit_wr_bytes     = filter_wr_bytes;
      end
      EXEC_SORT: begin
        seq_wr_open_valid = sort_wr_open_valid;
        seq_wr_open       = sort_wr_open;
        unit_wr_valid     = sort_wr_valid;
        unit_wr_bytes     = sort_wr_bytes;
      end
      default: begin
        seq_wr_open_valid[0] = seq_wr_open0_valid_s1;
        seq_wr_open[0]       = seq_wr_open0_s1;
        unit_wr_valid[0]     = ht_wr_valid;
        unit_wr_bytes[0]     = ht_wr_bytes;
      end
    endcase

    unit_wr_line_valid                 = '0;
    unit_wr_line                       = '0;
    unit_wr_line_valid[WR_PORT_STATUS] = fe_wr_line_valid;
    unit_wr_line[WR_PORT_STATUS]       = fe_wr_line;
    unit_wr_line_valid[WR_PORT_MSI]    = irq_wr_line_valid;
    unit_wr_line[WR_PORT_MSI]          = irq_wr_line;
    unit_wr_line_valid[WR_PORT_DATA]   = part_path ? part_wr_line_valid : filter_wr_line_valid;
    unit_wr_line[WR_PORT_DATA]         = part_path ? part_wr_line : filter_wr_line;
  end

  assign wr_seq_open0_ready = wr_seq_open_ready[0] && table_path_q;
  assign wr_ht_ready        = wr_unit_ready[0] && table_path_q;
  assign wr_fe_line_ready   = wr_unit_line_ready[WR_PORT_STATUS];
  assign wr_irq_line_ready  = wr_unit_line_ready[WR_PORT_MSI];

  rh_recovery_splice u_recovery_splice (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .rcv_splice_track  (rcv_splice_track),
      .rcv_splice_clear  (rcv_splice_clear),
      .rcv_splice_arm    (rcv_splice_arm),
      .unit_splice_valid (unit_wr_valid),
      .splice_unit_ready (wr_unit_ready),
      .unit_splice_bytes (unit_wr_bytes),
      .splice_wr_valid   (splice_wr_valid),
      .wr_splice_ready   (wr_splice_ready),
      .splice_wr_bytes   (splice_wr_bytes)
  );

  // Stream beats reach the write engine through a skid stage, so its ready
  // and the units' data meet a register on the way. An abort empties the
  // stage in the cycle the write engine drops the job's unissued data, and a
  // failing recovery empties it in its report cycle.
  logic      [NUM_WR_STREAMS-1:0] skid_wr_valid;
  logic      [NUM_WR_STREAMS-1:0] wr_skid_ready;
  wr_bytes_t [NUM_WR_STREAMS-1:0] skid_wr_bytes;
  logic      [NUM_WR_STREAMS-1:0] skid_wr_poison;
  logic                           skid_flush;

  assign skid_flush = seq_wr_abort_valid_s1 || rcv_splice_flush;

  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_wr_skid
    rh_skid_stage #(
        .WIDTH ($bits(wr_bytes_t))
    ) u_wr_skid (
        .clk       (clk),
        .rst_n     (unit_rst_n),
        .flush     (skid_flush),
        .in_valid  (splice_wr_valid[stream]),
        .in_ready  (wr_splice_ready[stream]),
        .in_data   (splice_wr_bytes[stream]),
        .out_valid (skid_wr_valid[stream]),
        .out_ready (wr_skid_ready[stream]),
        .out_data  (skid_wr_bytes[stream]),
        .out_poison(skid_wr_poison[stream])
    );
  end

  rh_write_engine u_write_engine (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .fe_wr_hold           (reg_wr_hold),
      .fe_wr_soft_answered  (reg_soft_answered),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .seq_wr_open_valid    (seq_wr_open_valid),
      .wr_seq_open_ready    (wr_seq_open_ready),
      .seq_wr_open          (seq_wr_open),
      .unit_wr_valid        (skid_wr_valid),
      .wr_unit_ready        (wr_skid_ready),
      .unit_wr_bytes        (skid_wr_bytes),
      .unit_wr_poison       (skid_wr_poison),
      .unit_wr_line_valid   (unit_wr_line_valid),
      .wr_unit_line_ready   (wr_unit_line_ready),
      .unit_wr_line         (unit_wr_line),
      .seq_wr_job_valid     (seq_wr_job_valid_s1),
      .seq_wr_job_tag       (seq_wr_job_tag_s1),
      .seq_wr_job_buffers   (seq_wr_job_buffers),
      .seq_wr_settle_valid  (seq_wr_settle_valid_s1),
      .seq_wr_settle_job    (seq_wr_settle_job_s1),
      .wr_seq_settled_valid (wr_seq_settled_valid),
      .wr_seq_settled       (wr_seq_settled),
      .seq_wr_abort_valid   (seq_wr_abort_valid_s1),
      .seq_wr_abort_job     (seq_wr_abort_job_s1),
      .wr_seq_fault_valid   (wr_seq_fault_valid),
      .wr_seq_fault_job     (wr_seq_fault_job),
      .wr_seq_fault_address (wr_seq_fault_address),
      .wr_fe_ack_valid      (wr_fe_ack_valid),
      .wr_fe_ack            (wr_fe_ack),
      .wr_fe_ack_poisoned   (wr_fe_ack_poisoned),
      .wr_irq_ack_valid     (wr_irq_ack_valid),
      .wr_irq_ack           (wr_irq_ack),
      .wr_fe_ring_busy      (wr_fe_ring_busy),
      .wr_fe_job_busy       (wr_fe_job_busy),
      .wr_ras_event         (wr_ras_event),
      .ras_wr_scrub         (ras_wr_scrub_s1),
      .wr_ras_scrub_event   (wr_ras_scrub_event),
      .ras_wr_inject        (ras_mem_inject[MEM_FIFO]),
      .wr_ras_inject_taken  (wr_ras_inject_taken)
  );

  // ==========================================================================
  // RAS
  // ==========================================================================
  assign unit_ras_event = {
    seq_ras_event, fe_ras_event, part_ras_event, wr_ras_event, dec_ras_event, rd_ras_event
  };

  assign ras_scrub.enable  = reg_ras_cfg.scrub_enable;
  assign ras_scrub.request = ras_scrub_tick;

  // Scrub requests, a register for each unit
  rh_stage_register #(
      .WIDTH (7 * $bits(ras_scrub_t))
  ) u_scrub_stage (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .source      ({7{ras_scrub}}),
      .destination ({ras_seq_scrub_s1, ras_rd_scrub_s1, ras_dec_scrub_s1, ras_ht_scrub_s1,
                     ras_part_scrub_s1, ras_sort_scrub_s1, ras_wr_scrub_s1})
  );

  // Scrub findings, and the FIFO parity errors of the filter and hash units,
  // which have no report of their own
  rh_ras_collect #(
      .SOURCES(NUM_COLLECT_SOURCES)
  ) u_misc_collect (
      .clk   (clk),
      .rst_n (core_rst_n),
      .events({wr_ras_scrub_event, seq_ras_scrub_event, dec_ras_scrub_event, rd_ras_scrub_event,
               hash_ras_event, filter_ras_event}),
      .report(misc_ras_report)
  );

  assign unit_ras_report = {misc_ras_report, part_ras_scrub_report, sort_ras_report,
                            ht_ras_report};

  always_comb begin
    mem_ras_inject_taken                        = '0;
    mem_ras_inject_taken[int'(MEM_REASSEMBLY)]  = rd_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_TABLE)]       = ht_ras_inject_taken_table;
    mem_ras_inject_taken[int'(MEM_OVERFLOW)]    = ht_ras_inject_taken_overflow;
    mem_ras_inject_taken[int'(MEM_RUN_BUFFER)]  = sort_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_PARTITION)]   = part_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_FIFO)]        = wr_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_RETIRE)]      = ht_ras_inject_taken_retire;
    mem_ras_inject_taken[int'(MEM_BITMAP)]      = dec_ras_inject_taken_bitmap;
    mem_ras_inject_taken[int'(MEM_VALUE_QUEUE)] = dec_ras_inject_taken_queue;
    mem_ras_inject_taken[int'(MEM_FRONTEND)]    = fe_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_BUILD_LIST)]  = seq_ras_inject_taken;
    mem_ras_inject_taken[int'(MEM_MERGE_GROUP)] = sort_ras_inject_taken_group;
    mem_ras_inject_taken[int'(MEM_MERGE_TREE)]  = sort_ras_inject_taken_tree;
  end

  rh_ras #(
      .NUM_SOURCES  (NUM_RAS_SOURCES),
      .NUM_REPORTS  (NUM_RAS_REPORTS),
      .NUM_MEMORIES (NUM_MEMORIES)
  ) u_ras (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .events            (unit_ras_event),
      .reports           (unit_ras_report),
      .cfg               (reg_ras_cfg),
      .clear_log         (reg_ras_clear),
      .clear_counters    (reg_ras_clear),
      .clear_irq         (reg_ras_irq_clear),
      .irq_enable        (reg_ras_irq_mask),
      .inject_arm_single (reg_ras_inject_single),
      .inject_arm_double (reg_ras_inject_double),
      .inject_taken      (ras_inject_taken_s1),
      .status            (ras_reg_status),
      .irq_ras           (irq_ras),
      .scrub_tick        (ras_scrub_tick),
      .inject_arm        (ras_inject_arm),
      .inject_armed      (ras_reg_inject_armed)
  );

  // Each memory holds its armed flip in a stage of its own
  for (genvar memory = 0; memory < NUM_MEMORIES; memory++) begin : g_inject_stage
    rh_ras_inject_stage u_inject_stage (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .ras_stage_arm    (ras_inject_arm[memory]),
        .stage_mem_inject (ras_mem_inject[memory]),
        .mem_stage_taken  (mem_ras_inject_taken[memory]),
        .stage_ras_taken  (ras_inject_taken_s1[memory])
    );
  end

endmodule
