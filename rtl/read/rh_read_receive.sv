// R channel intake, beat to slot matching and bus fault reports of the read engine.
module rh_read_receive
  import rh_pkg::*;
#(
    parameter  int unsigned SLOTS       = 32,
    parameter  int unsigned SLOT_LINES  = 32,
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned LINE_W      = $clog2(SLOT_LINES),
    localparam int unsigned COUNT_W     = LINE_W + 1,
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input logic clk,
    input logic rst_n,
    input logic active_q,

    // AXI read data
    input  logic    m_axi_rvalid,
    output logic    m_axi_rready,
    input  axi_id_t m_axi_rid,
    input  line_t   m_axi_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // OKAY and EXOKAY are both good data, so rresp[0] is not decoded.
    input  logic    [1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL

    // Slot table
    input logic     [SLOTS-1:0]                  slot_valid_q,
    input logic     [SLOTS-1:0]                  slot_id_head_q,
    input axi_id_t  [SLOTS-1:0]                  slot_id_q,
    input logic     [SLOTS-1:0][    COUNT_W-1:0] slot_received_q,
    input logic     [SLOTS-1:0][    COUNT_W-1:0] slot_lines_q,
    input logic     [SLOTS-1:0]                  slot_discard_q,
    input stream_t  [SLOTS-1:0]                  slot_stream_q,
    input job_tag_t [SLOTS-1:0]                  slot_job_q,
    input logic     [SLOTS-1:0][LINE_ADDR_W-1:0] slot_address_q,

    input logic     abort_valid,
    input job_tag_t abort_job,
    input logic     ram_write_ready,

    // Drain pick, for the poison of each delivered line
    input  logic                          drain_pick,
    input  logic [SLOTS-1:0]              drain_grant,
    input  logic [SLOTS-1:0][COUNT_W-1:0] slot_drained_q,
    output logic                          deliver_poison_d3_q,

    // Head beat and its slot
    output logic                        beat_valid,
    output logic    [        SLOTS-1:0] beat_onehot,
    output logic                        beat_hit,
    output logic    [       SLOT_W-1:0] beat_slot,
    output logic    [SLOT_W+LINE_W-1:0] beat_buffer_address,
    output logic                        beat_final,
    output logic                        beat_accept,
    output logic                        beat_write,
    output axi_id_t                     beat_head_id,
    output line_t                       beat_head_data,
    output logic                        beat_head_error,

    // Bus faults
    output logic      rd_seq_fault_valid,
    output rd_fault_t rd_seq_fault,

    // RAS
    input  ras_event_t buffer_ras_event,
    output ras_event_t rd_ras_event
);

  localparam int unsigned PAGE_LINE_W = $clog2(PAGE_4K_LINES);
  localparam int unsigned BEAT_ENTRIES = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LINE_ADDR_W-1:0] line_address_t;

  // The ID routes the beat to its burst, so it is held twice, each copy with
  // a parity bit of its own, and a single flip still finds the right burst.
  typedef struct packed {
    axi_id_t id;
    logic    id_parity;
    axi_id_t id_copy;
    logic    id_copy_parity;
    line_t   data;
    logic    error;
    logic    parity;  // over data and error
  } beat_t;

  // ==========================================================================
  // R CHANNEL INPUT
  // ==========================================================================
  beat_t [BEAT_ENTRIES-1:0] beat_entry;
  logic                     beat_write_index_q;
  logic                     beat_read_index_q;
  logic  [             1:0] beat_count_q;
  logic  [             1:0] beat_count_d;
  logic                     rready_q;
  logic                     beat_push;
  logic                     beat_pop;
  beat_t                    beat_in;

  assign m_axi_rready = rready_q;
  assign beat_push = m_axi_rvalid && rready_q;

  // Parity is taken from the R channel as it arrives, because the entry is
  // its first register. The channel's inputs come with four fifths of the
  // cycle left.
  always_comb begin
    beat_in.id             = m_axi_rid;
    beat_in.id_parity      = ^m_axi_rid;
    beat_in.id_copy        = m_axi_rid;
    beat_in.id_copy_parity = ^m_axi_rid;
    beat_in.data           = m_axi_rdata;
    beat_in.error          = m_axi_rresp[1];
    beat_in.parity         = ^{m_axi_rdata, m_axi_rresp[1]};
  end

  always_comb begin
    beat_count_d = beat_count_q;
    if (beat_push && !beat_pop) begin
      beat_count_d = beat_count_q + 2'd1;
    end else if (!beat_push && beat_pop) begin
      beat_count_d = beat_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_index_q <= 1'b0;
      beat_read_index_q  <= 1'b0;
      beat_count_q       <= '0;
      rready_q           <= 1'b0;
    end else begin
      if (beat_push) begin
        beat_write_index_q <= !beat_write_index_q;
      end
      if (beat_pop) begin
        beat_read_index_q <= !beat_read_index_q;
      end
      beat_count_q <= beat_count_d;
      rready_q     <= active_q && (beat_count_d < 2'(BEAT_ENTRIES));
    end
  end

  for (genvar entry = 0; entry < BEAT_ENTRIES; entry++) begin : g_beat_entry
    beat_t entry_q;

    always_ff @(posedge clk) begin
      if (beat_push && (beat_write_index_q == 1'(entry))) begin
        entry_q <= beat_in;
      end
    end

    assign beat_entry[entry] = entry_q;
  end

  // ==========================================================================
  // ENTRY CHECK
  // ==========================================================================
  // Each entry is checked from its own flops and the read index picks the
  // result, to keep the parity trees off the index.
  logic [BEAT_ENTRIES-1:0] id_bad;
  logic [BEAT_ENTRIES-1:0] data_bad;
  logic [BEAT_ENTRIES-1:0] entry_bad;
  axi_id_t [BEAT_ENTRIES-1:0] entry_id;

  for (genvar entry = 0; entry < BEAT_ENTRIES; entry++) begin : g_entry_check
    logic id_copy_bad;
    assign id_bad[entry] = ^{beat_entry[entry].id, beat_entry[entry].id_parity};
    assign id_copy_bad = ^{beat_entry[entry].id_copy, beat_entry[entry].id_copy_parity};
    assign data_bad[entry] = ^{
      beat_entry[entry].data, beat_entry[entry].error, beat_entry[entry].parity
    };
    assign entry_bad[entry] = id_bad[entry] || id_copy_bad || data_bad[entry];
    assign entry_id[entry] = id_bad[entry] ? beat_entry[entry].id_copy : beat_entry[entry].id;
  end

  logic beat_bad;

  // A damaged entry's bus error flag is not trusted, and its line is poisoned instead
  assign beat_bad        = entry_bad[beat_read_index_q];
  assign beat_head_id    = entry_id[beat_read_index_q];
  assign beat_head_data  = beat_entry[beat_read_index_q].data;
  assign beat_head_error = beat_entry[beat_read_index_q].error && !data_bad[beat_read_index_q];

  // ==========================================================================
  // BEAT WRITE
  // ==========================================================================
  count_t        beat_line;
  count_t        beat_lines;
  logic          beat_discard;
  stream_t       beat_stream;
  job_tag_t      beat_job;
  line_address_t beat_base;

  assign beat_valid = (beat_count_q != '0);

  // Both entries are matched and the read index picks one at the end, because
  // the index also steers the wide data mux and arrives late.
  logic [BEAT_ENTRIES-1:0][SLOTS-1:0] entry_onehot;

  // Each ID copy is matched, and the copy's parity check picks one
  for (genvar entry = 0; entry < BEAT_ENTRIES; entry++) begin : g_entry_match
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      logic id_hit;
      logic id_copy_hit;
      assign id_hit = slot_id_q[slot] == beat_entry[entry].id;
      assign id_copy_hit = slot_id_q[slot] == beat_entry[entry].id_copy;
      assign entry_onehot[entry][slot] = slot_valid_q[slot] && slot_id_head_q[slot] &&
          (id_bad[entry] ? id_copy_hit : id_hit);
    end
  end

  assign beat_onehot = entry_onehot[beat_read_index_q];

  // The match is one-hot, so its fields are selected by AND-OR rather than by
  // a priority chain
  always_comb begin
    beat_slot    = '0;
    beat_line    = '0;
    beat_lines   = '0;
    beat_discard = 1'b0;
    beat_stream  = '0;
    beat_job     = '0;
    beat_base    = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      beat_slot    = beat_slot | ({SLOT_W{beat_onehot[slot]}} & slot_t'(slot));
      beat_line    = beat_line | ({COUNT_W{beat_onehot[slot]}} & slot_received_q[slot]);
      beat_lines   = beat_lines | ({COUNT_W{beat_onehot[slot]}} & slot_lines_q[slot]);
      beat_discard = beat_discard | (beat_onehot[slot] & slot_discard_q[slot]);
      beat_stream  = beat_stream | ({STREAM_W{beat_onehot[slot]}} & slot_stream_q[slot]);
      beat_job     = beat_job | ({JOB_TAG_W{beat_onehot[slot]}} & slot_job_q[slot]);
      beat_base    = beat_base | ({LINE_ADDR_W{beat_onehot[slot]}} & slot_address_q[slot]);
    end
  end

  // A beat with no outstanding burst on its ID is dropped so the channel
  // cannot hang; the checker flags it.
  assign beat_hit    = (beat_onehot != '0);
  assign beat_final  = (beat_line + count_t'(1) == beat_lines);
  assign beat_write  = beat_valid && beat_hit && !beat_discard;
  assign beat_accept = beat_valid && (!beat_hit || beat_discard || ram_write_ready);
  assign beat_pop    = beat_accept;

  assign beat_buffer_address = {beat_slot, beat_line[LINE_W-1:0]};

  // ==========================================================================
  // BUS FAULT REPORT
  // ==========================================================================
  logic          [NUM_JOB_TAGS-1:0] job_fault_sent_q;
  logic                             fault_valid_q;
  job_tag_t                         fault_job_q;
  line_address_t                    fault_base_q;
  logic          [      LINE_W-1:0] fault_line_q;
  logic                             fault_raise;
  // A stream 0 read belongs to no job. Its error goes to the front end with
  // the line, and no job fault is raised for it.
  assign fault_raise = beat_accept && beat_hit && !beat_discard && beat_head_error &&
      (beat_stream != stream_t'(STREAM_FRONTEND)) && !job_fault_sent_q[beat_job] &&
      !(abort_valid && (abort_job == beat_job));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_fault_sent_q <= '0;
      fault_valid_q    <= 1'b0;
      fault_job_q      <= '0;
      fault_base_q     <= '0;
      fault_line_q     <= '0;
    end else begin
      for (int unsigned job = 0; job < NUM_JOB_TAGS; job++) begin
        if (abort_valid && (abort_job == job_tag_t'(job))) begin
          job_fault_sent_q[job] <= 1'b0;
        end else if (fault_raise && (beat_job == job_tag_t'(job))) begin
          job_fault_sent_q[job] <= 1'b1;
        end
      end
      fault_valid_q <= fault_raise;
      if (fault_raise) begin
        fault_job_q  <= beat_job;
        fault_base_q <= beat_base;
        fault_line_q <= beat_line[LINE_W-1:0];
      end
    end
  end

  // The beat's line is added to the burst base after the register. A burst
  // never crosses a page, so the add stays within the page.
  assign rd_seq_fault_valid = fault_valid_q;
  assign rd_seq_fault.job = fault_job_q;
  assign rd_seq_fault.address = {
    fault_base_q[LINE_ADDR_W-1:PAGE_LINE_W],
    fault_base_q[PAGE_LINE_W-1:0] + PAGE_LINE_W'(fault_line_q),
    {LINE_OFFSET_W{1'b0}}
  };

  // ==========================================================================
  // LINE POISON
  // ==========================================================================
  // A line written from a damaged entry is poisoned when it is delivered. The
  // flag is read at the drain's buffer read and follows its three-stage pipeline.
  localparam int unsigned BUFFER_LINES = SLOTS * SLOT_LINES;

  typedef logic [SLOT_W+LINE_W-1:0] buffer_address_t;

  logic            [BUFFER_LINES-1:0] line_poison_q;
  buffer_address_t                    pick_address;
  buffer_address_t                    pick_address_d1_q;
  logic                               poison_d2_q;

  always_ff @(posedge clk) begin
    if (beat_write) begin
      line_poison_q[beat_buffer_address] <= beat_bad;
    end
  end

  always_comb begin
    pick_address = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      pick_address = pick_address | ({(SLOT_W + LINE_W) {drain_grant[slot]}} &
          {slot_t'(slot), slot_drained_q[slot][LINE_W-1:0]});
    end
  end

  always_ff @(posedge clk) begin
    if (drain_pick) begin
      pick_address_d1_q <= pick_address;
    end
    poison_d2_q         <= line_poison_q[pick_address_d1_q];
    deliver_poison_d3_q <= poison_d2_q;
  end

  // ==========================================================================
  // RAS EVENT
  // ==========================================================================
  // The buffer's own event goes out first. Every beat parity event is alike,
  // so those that wait behind it are only counted.
  localparam int unsigned PENDING_W = 4;
  localparam int unsigned BEAT_FIFO = 0;

  logic       [PENDING_W-1:0] parity_pending_q;
  logic                       parity_found_q;
  logic                       parity_send;
  ras_event_t                 parity_event;

  assign parity_send = !buffer_ras_event.valid && (parity_found_q || (parity_pending_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_found_q   <= 1'b0;
      parity_pending_q <= '0;
    end else begin
      parity_found_q <= beat_pop && beat_bad;
      if (parity_found_q && !parity_send && (parity_pending_q != '1)) begin
        parity_pending_q <= parity_pending_q + 1'b1;
      end else if (!parity_found_q && parity_send) begin
        parity_pending_q <= parity_pending_q - 1'b1;
      end
    end
  end

  always_comb begin
    parity_event         = '0;
    parity_event.valid   = parity_send;
    parity_event.kind    = RAS_PARITY;
    parity_event.unit    = UNIT_READ;
    parity_event.memory  = MEM_FIFO;
    parity_event.address = 24'(BEAT_FIFO);
  end

  assign rd_ras_event = buffer_ras_event.valid ? buffer_ras_event : parity_event;

endmodule
