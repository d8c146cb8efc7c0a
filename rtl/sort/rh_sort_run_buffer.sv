// The 512 KB run buffer: sixteen leaf regions, each a banked SECDED RAM with its own pointers and credit.
module rh_sort_run_buffer
  import rh_pkg::*;
  import rh_sort_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input logic     clk,
    input logic     rst_n,
    input logic     abort,
    input job_tag_t job,
    input logic     accepting,  // a pass reads leaf lines of this job

    // Read engine data
    input  logic                    rd_data_valid,
    input  rd_data_t                rd_data,
    output logic [NUM_LEAVES-1:0]   rd_ready,

    // Run formation lines
    input logic  group_write_valid,
    input leaf_t group_write_leaf,
    input line_t group_write_data,

    // Credit and discard per leaf
    input  logic        [NUM_LEAVES-1:0]                 reserve_valid,
    input  logic        [NUM_LEAVES-1:0][CMD_LINE_W-1:0] reserve_lines,
    input  logic        [NUM_LEAVES-1:0]                 discard,  // drop the region and lines in flight
    output leaf_count_t [NUM_LEAVES-1:0]                 leaf_free,
    output leaf_count_t [NUM_LEAVES-1:0]                 leaf_lines,
    output logic        [NUM_LEAVES-1:0]                 leaf_settled,  // nothing in flight or dropping

    // Drain reads
    input  logic [NUM_LEAVES-1:0]                read_request,
    output logic [NUM_LEAVES-1:0]                read_valid,
    output logic [NUM_LEAVES-1:0][BUFFER_W-1:0]  read_data,
    output logic [NUM_LEAVES-1:0]                read_poison,

    // RAS
    input  ras_inject_t inject,
    output logic        inject_taken,
    output ras_event_t  ras_event,
    input  ras_scrub_t  scrub,
    output ras_event_t  [NUM_LEAVES-1:0] scrub_events,
    output logic        corrected
);

  // ==========================================================================
  // READ ENGINE BEATS
  // ==========================================================================
  // Every line of a leaf command has room by credit, so the leaves are always
  // ready; beats of another job or outside a pass are dropped.
  logic  bus_valid_q;
  leaf_t bus_leaf_q;
  line_t bus_data_q;
  logic  bus_poison_q;
  logic  bus_is_leaf;

  assign rd_ready = '1;

  // Command ends are known from the leaf's own line counts
  logic unused_last;
  assign unused_last = rd_data.last;
  assign bus_is_leaf = (rd_data.stream >= stream_t'(STREAM_LEAF)) &&
      (rd_data.stream < stream_t'(STREAM_LEAF + NUM_LEAVES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= 1'b0;
    end else begin
      bus_valid_q <= !abort && accepting && rd_data_valid && bus_is_leaf && (rd_data.job == job);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid) begin
      bus_leaf_q   <= leaf_t'(rd_data.stream - stream_t'(STREAM_LEAF));
      bus_data_q   <= rd_data.data;
      bus_poison_q <= rd_data.poison || rd_data.error;
    end
  end

  // ==========================================================================
  // LEAF POINTERS AND CREDIT
  // ==========================================================================
  logic [NUM_LEAVES-1:0] write_enable;
  leaf_addr_t [NUM_LEAVES-1:0] write_address;
  leaf_addr_t [NUM_LEAVES-1:0] read_address;
  logic [NUM_LEAVES-1:0] write_ready;
  logic [SIDE_W-1:0] write_side;
  line_t write_line;

  assign write_side = {{(SIDE_W - 1) {1'b0}}, group_write_valid ? 1'b0 : bus_poison_q};
  assign write_line = group_write_valid ? group_write_data : bus_data_q;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    leaf_addr_t  write_pointer_q;
    leaf_addr_t  read_pointer_q;
    leaf_count_t lines_q;
    leaf_count_t reserved_q;
    leaf_count_t drop_q;
    leaf_count_t free_q;
    logic        arrive;
    logic        drop;
    logic        keep;
    logic        group_write;
    leaf_count_t lines_next;
    leaf_count_t reserved_next;
    leaf_count_t drop_next;

    assign arrive = bus_valid_q && (bus_leaf_q == leaf_t'(leaf));
    assign drop = arrive && (drop_q != '0);
    assign keep = arrive && (drop_q == '0);
    assign group_write = group_write_valid && (group_write_leaf == leaf_t'(leaf));
    assign write_enable[leaf] = keep || group_write;
    assign write_address[leaf] = write_pointer_q;
    assign read_address[leaf] = read_pointer_q;

    always_comb begin
      lines_next = lines_q + leaf_count_t'(write_enable[leaf]) -
          leaf_count_t'(read_request[leaf]);
      reserved_next = reserved_q - leaf_count_t'(arrive) +
          (reserve_valid[leaf] ? leaf_count_t'(reserve_lines[leaf]) : '0);
      drop_next = drop_q - leaf_count_t'(drop);
      if (discard[leaf]) begin
        lines_next = '0;
        drop_next  = reserved_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        lines_q         <= '0;
        reserved_q      <= '0;
        drop_q          <= '0;
        free_q          <= leaf_count_t'(LEAF_LINES);
      end else if (abort) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        lines_q         <= '0;
        reserved_q      <= '0;
        drop_q          <= '0;
        free_q          <= leaf_count_t'(LEAF_LINES);
      end else begin
        if (write_enable[leaf]) begin
          write_pointer_q <= write_pointer_q + 1'b1;
        end
        if (discard[leaf]) begin
          read_pointer_q <= write_pointer_q + leaf_addr_t'(write_enable[leaf]);
        end else if (read_request[leaf]) begin
          read_pointer_q <= read_pointer_q + 1'b1;
        end
        lines_q    <= lines_next;
        reserved_q <= reserved_next;
        drop_q     <= drop_next;
        free_q     <= leaf_count_t'(LEAF_LINES) - lines_next - reserved_next;
      end
    end

    assign leaf_free[leaf] = free_q;
    assign leaf_lines[leaf] = lines_q;
    assign leaf_settled[leaf] = (reserved_q == '0) && (drop_q == '0);
  end

  // ==========================================================================
  // RAMS
  // ==========================================================================
  logic [NUM_LEAVES-1:0] leaf_inject_taken;
  logic [NUM_LEAVES-1:0] leaf_correctable;
  logic [NUM_LEAVES-1:0] leaf_uncorrectable;
  leaf_addr_t [NUM_LEAVES-1:0] read_address_s1;
  leaf_addr_t [NUM_LEAVES-1:0] read_address_s2;

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_ram
    logic [BUFFER_W-1:0] ram_read_data;
    ras_inject_t         leaf_inject;
    ras_event_t          scrub_event;

    assign leaf_inject = write_enable[leaf] ? inject : '0;

    rh_ram_banked #(
        .DATA_W    (BUFFER_W),
        .DEPTH     (LEAF_LINES),
        .BANKS     (BANKS),
        .SKID_DEPTH(2),
        .MEMORY    (MEM_RUN_BUFFER)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .read_enable       (read_request[leaf]),
        .read_address      (read_address[leaf]),
        .write_enable      (write_enable[leaf]),
        .write_ready       (write_ready[leaf]),
        .write_address     (write_address[leaf]),
        .write_data        ({write_side, write_line}),
        .inject            (leaf_inject),
        .inject_taken      (leaf_inject_taken[leaf]),
        .scrub             (scrub),
        .scrub_event       (scrub_event),
        .read_valid        (read_valid[leaf]),
        .read_data         (ram_read_data),
        .read_correctable  (leaf_correctable[leaf]),
        .read_uncorrectable(leaf_uncorrectable[leaf])
    );

    assign read_data[leaf] = ram_read_data;

    // Log the leaf and its line, as for a job's read
    always_comb begin
      scrub_events[leaf] = scrub_event;
      scrub_events[leaf].address = 24'({leaf_t'(leaf), leaf_addr_t'(scrub_event.address)});
    end
    assign read_poison[leaf] = leaf_uncorrectable[leaf] || ram_read_data[AXI_DATA_W+SIDE_POISON];

    always_ff @(posedge clk) begin
      if (read_request[leaf]) begin
        read_address_s1[leaf] <= read_address[leaf];
      end
      read_address_s2[leaf] <= read_address_s1[leaf];
    end
  end

  assign inject_taken = |leaf_inject_taken;

  // ==========================================================================
  // RAS EVENTS
  // ==========================================================================
  // Uncorrectable errors win; among leaves the lowest reports and the others
  // of the same cycle are only counted as corrected in FLAGS.
  logic  event_found;
  leaf_t event_leaf;
  logic  event_uncorrectable;

  always_comb begin
    event_found = 1'b0;
    event_leaf = '0;
    event_uncorrectable = 1'b0;
    for (int leaf = NUM_LEAVES - 1; leaf >= 0; leaf--) begin
      if (leaf_uncorrectable[leaf]) begin
        event_found = 1'b1;
        event_leaf = leaf_t'(leaf);
        event_uncorrectable = 1'b1;
      end
    end
    if (!event_uncorrectable) begin
      for (int leaf = NUM_LEAVES - 1; leaf >= 0; leaf--) begin
        if (leaf_correctable[leaf]) begin
          event_found = 1'b1;
          event_leaf = leaf_t'(leaf);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_event <= '0;
      corrected <= 1'b0;
    end else begin
      ras_event.valid <= event_found;
      ras_event.kind <= event_uncorrectable ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      ras_event.unit <= UNIT_SORT;
      ras_event.memory <= MEM_RUN_BUFFER;
      ras_event.address <= 24'({event_leaf, read_address_s2[event_leaf]});
      corrected <= |leaf_correctable;
    end
  end

  // Write ready is checked by the bound checker: writes and reads of a leaf
  // both walk its lines in order, so a bank skid never holds two lines.
  logic unused_write_ready;
  assign unused_write_ready = ^write_ready;

endmodule
