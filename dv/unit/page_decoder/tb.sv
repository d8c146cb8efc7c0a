module tb;
  import rh_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  // Read model delivery: a pick, two pipe stages and the bus register, so at
  // most four lines reach the decoder after it drops ready.
  localparam int PIPE_DEPTH = 2;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           seq_dec_cmd_valid;
  logic                           dec_seq_cmd_ready;
  dec_cmd_t                       seq_dec_cmd;
  logic                           seq_dec_abort;
  logic                           dec_seq_done_valid;
  unit_done_t                     dec_seq_done;
  logic       [NUM_DEC_PORTS-1:0] dec_rd_cmd_valid;
  logic       [NUM_DEC_PORTS-1:0] rd_dec_cmd_ready;
  rd_cmd_t    [NUM_DEC_PORTS-1:0] dec_rd_cmd;
  logic                           rd_dec_data_valid;
  rd_data_t                       rd_dec_data;
  logic       [NUM_DEC_PORTS-1:0] dec_rd_ready;
  logic                           dec_row_valid;
  logic                           row_dec_ready;
  row_beat_t                      dec_row_beat;
  ras_event_t                     dec_ras_event;
  ras_scrub_t                     ras_scrub = '0;
  ras_event_t [NUM_COLUMNS-1:0]   scrub_events;

  always #1 clk = !clk;

  rh_page_decoder u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_dec_cmd_valid (seq_dec_cmd_valid),
      .dec_seq_cmd_ready (dec_seq_cmd_ready),
      .seq_dec_cmd       (seq_dec_cmd),
      .seq_dec_abort     (seq_dec_abort),
      .dec_seq_done_valid(dec_seq_done_valid),
      .dec_seq_done      (dec_seq_done),
      .dec_rd_cmd_valid  (dec_rd_cmd_valid),
      .rd_dec_cmd_ready  (rd_dec_cmd_ready),
      .dec_rd_cmd        (dec_rd_cmd),
      .rd_dec_data_valid (rd_dec_data_valid),
      .rd_dec_data       (rd_dec_data),
      .dec_rd_ready      (dec_rd_ready),
      .dec_row_valid     (dec_row_valid),
      .row_dec_ready     (row_dec_ready),
      .dec_row_beat      (dec_row_beat),
      .dec_ras_event     (dec_ras_event),
      .ras_dec_scrub     (ras_scrub),
      .dec_ras_scrub_event(scrub_events),
      .ras_dec_inject_bitmap('0),
      .ras_dec_inject_queue('0),
      .dec_ras_inject_taken_bitmap(),
      .dec_ras_inject_taken_queue()
  );

  // ==========================================================================
  // CHECK STATE
  // ==========================================================================
  int     errors = 0;
  longint cycle = 0;
  int     jobs_run = 0;
  longint rows_checked = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  typedef enum int {
    CORRUPT_NONE,
    CORRUPT_MAGIC,
    CORRUPT_LENGTH,
    CORRUPT_CRC,
    CORRUPT_WIDTH,
    CORRUPT_SHORT
  } corrupt_e;

  // Memory image, page builder and expected rows, kept in a class so the
  // builders compile once rather than inline at every call.
  class page_model;
    row_t expected_rows[$];
    bit verbose = 0;
    bit force_bitmap = 0;
    longint first_bitmap_page = -1;  // first page with a bitmap and rows
    // ==========================================================================
    // CRC32C (bytewise, reflected)
    // ==========================================================================
    function automatic logic [31:0] crc32c_lines(input line_t lines[$]);
      logic [31:0] crc = 32'hFFFF_FFFF;
      foreach (lines[l]) begin
        for (int b = 0; b < 64; b++) begin
          crc = crc ^ 32'(lines[l][8*b+:8]);
          for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
        end
      end
      return ~crc;
    endfunction

    function automatic logic [31:0] crc32c_text(input string text);
      logic [31:0] crc = 32'hFFFF_FFFF;
      for (int b = 0; b < text.len(); b++) begin
        crc = crc ^ 32'(text[b]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
      return ~crc;
    endfunction

    // ==========================================================================
    // MEMORY AND COLUMN BUILDERS
    // ==========================================================================
    line_t        memory[longint];

    // Per-column expected contents, normalized as the row bus carries them
    logic  [63:0] column_value    [NUM_COLUMNS][$];
    bit           column_null     [NUM_COLUMNS][$];

    function automatic logic [63:0] random64();
      return {$urandom(), $urandom()};
    endfunction

    function automatic logic [63:0] normalize(input logic [63:0] raw, input int width,
                                              input bit is_signed);
      logic [63:0] value = (width == 64) ? raw : (raw & ((64'd1 << width) - 1));
      if (is_signed) begin
        if (value[width-1] && width < 64) value = value | ~((64'd1 << width) - 1);
        value[63] = !value[63];
      end
      return value;
    endfunction

    function automatic void store_lines(input longint address, input line_t lines[$]);
      foreach (lines[l]) memory[(address>>6)+l] = lines[l];
    endfunction


    // Builds one page column at address. Returns its length in bytes and the
    // address of the corrupted page (if any) through error_page.
    // Rows of the next page: all that remain when they fit, else a random count
    function automatic int page_rows(input int remaining, input int max_page_rows);
      if (remaining <= max_page_rows) return remaining;
      return $urandom_range(max_page_rows, 1);
    endfunction

    task automatic build_page_column(
        input int column, input longint address, input int rows, input int max_page_rows,
        input int fixed_width, input bit is_signed, input bit zero_extend, input int null_percent,
        input corrupt_e corrupt, output longint length, output longint error_page);
      /*verilator no_inline_task*/
      line_t  lines                  [$];
      int     done_rows = 0;
      int     page = 0;
      int     corrupt_page;
      longint page_address = address;
      column_value[column].delete();
      column_null[column].delete();
      error_page = -1;
      corrupt_page = -1;
      first_bitmap_page = -1;
      while (done_rows < rows || page == 0) begin
        automatic int n = page_rows(rows - done_rows, max_page_rows);
        automatic int width = (fixed_width != 0) ? fixed_width : $urandom_range(64, 1);
        automatic bit bitmap = force_bitmap || (($urandom_range(99) < 50) && (null_percent > 0));
        automatic int bitmap_lines = bitmap ? (n + 511) / 512 : 0;
        automatic int value_lines = (n * width + 511) / 512;
        automatic line_t page_lines[$];
        automatic line_t header = '0;
        automatic line_t trailer;
        automatic line_t value_area[$];
        automatic bit nulls[$];
        if (!force_bitmap && $urandom_range(9) == 0 && n > 2) n = n / 2;
        if (!force_bitmap && $urandom_range(15) == 0) n = 0;
        bitmap_lines = bitmap ? (n + 511) / 512 : 0;
        value_lines = (n * width + 511) / 512;
        header[31:0] = PAGE_MAGIC;
        header[39:32] = 8'(width);
        header[40] = bitmap;
        header[95:64] = 32'(n);
        header[127:96] = 32'(2 + bitmap_lines + value_lines);
        for (int i = 128; i < 512; i += 32) header[i+:32] = $urandom();
        page_lines.push_back(header);
        // Null bitmap
        for (int i = 0; i < n; i++)
        nulls.push_back(!zero_extend && bitmap && ($urandom_range(99) < null_percent));
        for (int l = 0; l < bitmap_lines; l++) begin
          automatic line_t line = {16{$urandom()}};
          for (int b = 0; b < 512; b++) begin
            if (l * 512 + b < n)
              line[b] = bitmap ? (zero_extend ? $urandom_range(1) : nulls[l*512+b]) : 1'b0;
          end
          page_lines.push_back(line);
        end
        // Values, with random padding bits
        for (int l = 0; l < value_lines; l++) begin
          automatic line_t line;
          for (int i = 0; i < 16; i++) line[32*i+:32] = $urandom();
          value_area.push_back(line);
        end
        for (int i = 0; i < n; i++) begin
          automatic logic [63:0] raw = random64();
          if ($urandom_range(7) == 0) raw = '1;
          if ($urandom_range(7) == 0) raw = '0;
          if ($urandom_range(7) == 0) raw = 64'd1 << (width - 1);
          for (int b = 0; b < width; b++) begin
            automatic longint position = longint'(i) * width + b;
            value_area[position/512][position%512] = raw[b];
          end
          column_value[column].push_back(normalize(raw, width, is_signed && !zero_extend));
          column_null[column].push_back(nulls[i]);
        end
        foreach (value_area[l]) page_lines.push_back(value_area[l]);
        // Trailer
        for (int i = 0; i < 16; i++) trailer[32*i+:32] = $urandom();
        trailer[31:0] = crc32c_lines(page_lines);
        page_lines.push_back(trailer);

        if (corrupt != CORRUPT_NONE && corrupt_page < 0 && n > 0 && ($urandom_range(
                2
            ) == 0 || done_rows + n >= rows)) begin
          corrupt_page = page;
          error_page   = page_address;
          case (corrupt)
            CORRUPT_MAGIC: page_lines[0][7:0] = page_lines[0][7:0] ^ 8'h01;
            CORRUPT_LENGTH: begin
              // Pages stay contiguous: one extra line inside the page, before the trailer.
              page_lines[0][127:96] = page_lines[0][127:96] + 1;
              page_lines.insert(page_lines.size() - 1, {16{$urandom()}});
            end
            CORRUPT_WIDTH: page_lines[0][39:32] = $urandom_range(1) ? 8'd0 : 8'd65;
            // The length ends the page inside its bitmap or values.
            CORRUPT_SHORT: page_lines[0][127:96] = 2;
            default: ;
          endcase
          // The trailer is recomputed after a header change so only the intended fault shows.
          page_lines[page_lines.size()-1][31:0] = crc32c_lines(page_lines[0:page_lines.size()-2]);
          if (corrupt == CORRUPT_CRC) begin
            automatic int flip = $urandom_range(31);
            page_lines[page_lines.size()-1][flip] = !page_lines[page_lines.size()-1][flip];
          end
        end
        if (bitmap && n > 0 && first_bitmap_page < 0) first_bitmap_page = page_address;
        if (verbose)
          $display(
              "page col %0d at %h: rows %0d width %0d bitmap %0d lines %0d first row %0d",
              column,
              page_address,
              n,
              width,
              bitmap,
              page_lines.size(),
              done_rows
          );
        foreach (page_lines[l]) lines.push_back(page_lines[l]);
        page_address += 64 * page_lines.size();
        done_rows += n;
        page++;
      end
      store_lines(address, lines);
      length = 64 * lines.size();
    endtask

    // Walks the page headers in memory to find the last page of a column.
    function automatic longint last_page_address(input longint address, input longint length);
      longint page = address;
      longint last = address;
      while (page < address + length) begin
        last = page;
        page += 64 * longint'(memory[page>>6][127:96]);
      end
      return last;
    endfunction

    // Builds the expected rows from the per-column contents of a page job.
    task automatic expect_page_rows(input int rows, input bit two_keys, input bit rowid_column,
                                    input bit filter_column, input logic [63:0] rowid_base);
      /*verilator no_inline_task*/
      for (int i = 0; i < rows; i++) begin
        automatic row_t r = '0;
        r.key0 = column_value[COL_KEY0][i];
        r.key0_null = column_null[COL_KEY0][i];
        if (two_keys) begin
          r.key1 = column_value[COL_KEY1][i];
          r.key1_null = column_null[COL_KEY1][i];
        end
        r.rowid = rowid_column ? column_value[COL_ROWID][i] : rowid_base + 64'(i);
        if (filter_column) begin
          r.filter_value = column_value[COL_FILTER][i];
          r.filter_null  = column_null[COL_FILTER][i];
        end
        expected_rows.push_back(r);
      end
    endtask

  endclass

  page_model model = new();

  // ==========================================================================
  // READ ENGINE MODEL
  // ==========================================================================
  typedef struct {
    longint   address;
    int       lines;
    job_tag_t job;
  } read_t;

  read_t    read_queue             [NUM_DEC_PORTS] [$];
  rd_data_t pipe_data              [   PIPE_DEPTH];
  bit       pipe_valid             [   PIPE_DEPTH];
  int       cmd_ready_percent = 90;
  int       deliver_percent = 100;
  int       foreign_percent = 0;
  longint   bus_error_address = -1;
  longint   poison_address = -1;
  job_tag_t current_job;
  bit       current_side;
  int       read_commands = 0;
  longint   commanded_lines        [NUM_DEC_PORTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_dec_cmd_ready  <= '0;
      rd_dec_data_valid <= 1'b0;
      for (int s = 0; s < PIPE_DEPTH; s++) pipe_valid[s] = 0;
      for (int p = 0; p < NUM_DEC_PORTS; p++) read_queue[p].delete();
    end else begin
      automatic int candidates[$];
      // Commands
      for (int p = 0; p < NUM_DEC_PORTS; p++) begin
        if (dec_rd_cmd_valid[p] && rd_dec_cmd_ready[p]) begin
          automatic read_t r;
          r.address = longint'(dec_rd_cmd[p].address);
          r.lines = int'(dec_rd_cmd[p].lines);
          r.job = dec_rd_cmd[p].job;
          if (dec_rd_cmd[p].stream != STREAM_W'(STREAM_SIDE_A + p))
            fail("read command on the wrong stream");
          if (dec_rd_cmd[p].address[5:0] != 0) fail("unaligned read command");
          if (dec_rd_cmd[p].lines == 0) fail("read command of zero lines");
          read_queue[p].push_back(r);
          read_commands++;
          commanded_lines[p] += longint'(dec_rd_cmd[p].lines);
        end
        rd_dec_cmd_ready[p] <= ($urandom_range(99) < cmd_ready_percent);
      end
      // Delivery pipe
      rd_dec_data_valid <= pipe_valid[PIPE_DEPTH-1];
      rd_dec_data <= pipe_data[PIPE_DEPTH-1];
      for (int s = PIPE_DEPTH - 1; s > 0; s--) begin
        pipe_valid[s] = pipe_valid[s-1];
        pipe_data[s]  = pipe_data[s-1];
      end
      pipe_valid[0] = 0;
      // Pick one ready stream
      for (int p = 0; p < NUM_DEC_PORTS; p++) begin
        if (read_queue[p].size() != 0 && dec_rd_ready[p]) candidates.push_back(p);
      end
      if ($urandom_range(99) < foreign_percent) begin
        // A line of another job on a random decoder stream must be dropped.
        pipe_valid[0] = 1;
        pipe_data[0] = '0;
        pipe_data[0].stream = STREAM_W'(STREAM_SIDE_A + $urandom_range(NUM_DEC_PORTS - 1));
        pipe_data[0].job = current_job + 2'd1;
        pipe_data[0].data = {16{$urandom()}};
        pipe_data[0].error = $urandom_range(1);
      end else if (candidates.size() != 0 && $urandom_range(99) < deliver_percent) begin
        automatic int    p = candidates[$urandom_range(candidates.size() - 1)];
        automatic longint a = read_queue[p][0].address;
        pipe_valid[0] = 1;
        pipe_data[0].stream = STREAM_W'(STREAM_SIDE_A + p);
        pipe_data[0].job = read_queue[p][0].job;
        pipe_data[0].data = model.memory.exists(a >> 6) ? model.memory[a>>6] : {16{32'hDEAD_BEEF}};
        pipe_data[0].last = (read_queue[p][0].lines == 1);
        pipe_data[0].error = (a == bus_error_address);
        pipe_data[0].poison = (a == poison_address);
        read_queue[p][0].address += 64;
        read_queue[p][0].lines--;
        if (read_queue[p][0].lines == 0) void'(read_queue[p].pop_front());
      end
    end
  end

  task automatic clear_read_model();
    /*verilator no_inline_task*/
    for (int p = 0; p < NUM_DEC_PORTS; p++) read_queue[p].delete();
  endtask

  // ==========================================================================
  // ROW MONITOR
  // ==========================================================================
  bit         compare_rows = 1;
  bit         stream_ended = 0;
  bit         stream_error = 0;
  int         rows_seen = 0;
  int         ready_percent = 100;
  longint     first_row_cycle = -1;
  longint     last_row_cycle = 0;
  bit         done_seen = 0;
  int         ras_events           [4];
  int         parity_memory = -1;  // of the last parity event
  int         parity_address = -1;
  unit_done_t done_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    row_dec_ready <= ($urandom_range(99) < ready_percent);
    if (rst_n && dec_ras_event.valid) begin
      if (dec_ras_event.unit != UNIT_DECODER) fail("RAS event names another unit");
      ras_events[dec_ras_event.kind]++;
      if (dec_ras_event.kind == RAS_PARITY) begin
        parity_memory  = int'(dec_ras_event.memory);
        parity_address = int'(dec_ras_event.address);
      end
    end
    if (rst_n && dec_seq_done_valid) begin
      if (done_seen) fail("second done for one job");
      done_seen  = 1;
      done_value = dec_seq_done;
    end
    if (rst_n && dec_row_valid && row_dec_ready && !seq_dec_abort) begin
      automatic int lanes = 0;
      if (stream_ended) fail("row beat after the end of the stream");
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        if (dec_row_beat.lane_valid[lane]) begin
          lanes = lane + 1;
          if (first_row_cycle < 0) first_row_cycle = cycle;
          last_row_cycle = cycle;
          if (compare_rows) begin
            automatic row_t e;
            if (model.expected_rows.size() == 0) begin
              fail("more rows than expected");
            end else begin
              automatic row_t got = dec_row_beat.rows[lane];
              e = model.expected_rows.pop_front();
              if (got.key0_null !== e.key0_null || got.key1_null !== e.key1_null ||
                  got.filter_null !== e.filter_null)
                fail($sformatf(
                     "row %0d null flags %b%b%b expected %b%b%b",
                     rows_seen,
                     got.key0_null,
                     got.key1_null,
                     got.filter_null,
                     e.key0_null,
                     e.key1_null,
                     e.filter_null
                     ));
              if (!e.key0_null && got.key0 !== e.key0)
                fail($sformatf("row %0d key0 %h expected %h", rows_seen, got.key0, e.key0));
              if (!e.key1_null && got.key1 !== e.key1)
                fail($sformatf("row %0d key1 %h expected %h", rows_seen, got.key1, e.key1));
              if (!e.filter_null && got.filter_value !== e.filter_value)
                fail($sformatf(
                     "row %0d filter %h expected %h", rows_seen, got.filter_value, e.filter_value));
              if (got.rowid !== e.rowid)
                fail($sformatf("row %0d rowid %h expected %h", rows_seen, got.rowid, e.rowid));
              rows_checked++;
            end
          end
          rows_seen++;
        end else if (lane < ROW_LANES - 1 && dec_row_beat.lane_valid[lane+1]) begin
          fail("row lanes not packed from lane 0");
        end
      end
      if (dec_row_beat.error && !dec_row_beat.last) fail("error beat without last");
      if (dec_row_beat.last) begin
        stream_ended = 1;
        stream_error = dec_row_beat.error;
        if (dec_row_beat.error && lanes != 0) fail("error beat carries rows");
      end
    end
  end

  // ==========================================================================
  // JOB DRIVER
  // ==========================================================================
  dec_cmd_t job_cmd;
  longint   column_base[NUM_COLUMNS];

  task automatic new_job(input bit side, input job_tag_t job);
    /*verilator no_inline_task*/
    job_cmd = '0;
    job_cmd.side = side;
    job_cmd.job = job;
    job_cmd.opcode = OP_BUILD;
    job_cmd.rowid_base = model.random64();
    if ($urandom_range(3) == 0) job_cmd.rowid_base = 64'hFFFF_FFFF_FFFF_FFF0 + $urandom_range(15);
    current_side = side;
    current_job  = job;
    model.memory.delete();
    model.expected_rows.delete();
    for (int c = 0; c < NUM_COLUMNS; c++) begin
      column_base[c] = longint'(64'h0010_0000_0000) * (c + 1) + 64 * $urandom_range(1000);
      model.column_value[c].delete();
      model.column_null[c].delete();
    end
    bus_error_address = -1;
    poison_address = -1;
    foreach (commanded_lines[p]) commanded_lines[p] = 0;
  endtask


  // Sends the command and waits for done and the end of the row stream.
  task automatic run_and_check(input ccode_e code, input longint error_address,
                               input longint rows_expected);
    /*verilator no_inline_task*/
    longint start = cycle;
    done_seen = 0;
    stream_ended = 0;
    stream_error = 0;
    rows_seen = 0;
    first_row_cycle = -1;
    @(negedge clk);
    seq_dec_cmd_valid = 1'b1;
    seq_dec_cmd = job_cmd;
    do @(posedge clk); while (!dec_seq_cmd_ready);
    @(negedge clk);
    seq_dec_cmd_valid = 1'b0;
    while (!(done_seen && stream_ended)) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        fail($sformatf(
             "job did not finish: done %0d, stream ended %0d, rows %0d",
             done_seen,
             stream_ended,
             rows_seen
             ));
        break;
      end
    end
    repeat (2) @(posedge clk);
    jobs_run++;
    if (!done_seen) fail("no done for the job");
    if (done_seen) begin
      if (done_value.code !== 8'(code))
        fail($sformatf(
             "completion code %h expected %h, error address %h",
             done_value.code,
             code,
             done_value.error_address
             ));
      if (code != CC_SUCCESS && error_address >= 0 &&
          done_value.error_address !== addr_t'(error_address))
        fail($sformatf("error address %h expected %h", done_value.error_address, error_address));
      if (code == CC_SUCCESS && done_value.rows_in !== 64'(rows_expected))
        fail($sformatf("rows_in %0d expected %0d", done_value.rows_in, rows_expected));
    end
    if (stream_ended && stream_error != (code != CC_SUCCESS)) fail("row stream end flag");
    if (code == CC_SUCCESS && compare_rows && model.expected_rows.size() != 0)
      fail($sformatf("%0d rows never came out", model.expected_rows.size()));
    if (code == CC_SUCCESS && rows_seen != rows_expected)
      fail($sformatf("%0d rows seen, %0d expected", rows_seen, rows_expected));
    // A column that was read at all was read in full and no further
    for (int c = 0; c < NUM_COLUMNS; c++) begin
      automatic int p = int'(current_side) * NUM_COLUMNS + c;
      automatic longint lines = (longint'(job_cmd.columns[c].length) + 63) / 64;
      if (code == CC_SUCCESS && commanded_lines[p] != 0 && commanded_lines[p] != lines)
        fail($sformatf("column %0d: read commands for %0d lines, the column has %0d", c,
                       commanded_lines[p], lines));
    end
    // Let any line still in the model's pipe arrive and be dropped.
    clear_read_model();
    repeat (PIPE_DEPTH + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================
  // One key column of the given width, signedness and nulls
  task automatic page_job(input int width, input bit is_signed, input int null_percent,
                          input int rows, input int max_page_rows);
    /*verilator no_inline_task*/
    longint length, bad;
    new_job($urandom_range(1), $urandom_range(3));
    job_cmd.config_word.key0_signed = is_signed;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, max_page_rows, width, is_signed,
                            0, null_percent, CORRUPT_NONE, length, bad);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    model.expect_page_rows(rows, 0, 0, 0, job_cmd.rowid_base);
    run_and_check(CC_SUCCESS, 0, rows);
  endtask

  // Key 0, key 1, a row identifier column and, for FILTER, a filter column
  task automatic multi_column_job(input int rows, input bit filter, input bit rowid);
    /*verilator no_inline_task*/
    longint length, bad;
    new_job($urandom_range(1), $urandom_range(3));
    job_cmd.opcode = filter ? OP_FILTER : OP_PROBE;
    job_cmd.config_word.key1_enable = 1'b1;
    job_cmd.config_word.key0_signed = $urandom_range(1);
    job_cmd.config_word.key1_signed = $urandom_range(1);
    job_cmd.config_word.filter_signed = $urandom_range(1);
    if (job_cmd.side) job_cmd.config_word.side_b_rowid_col = rowid;
    else job_cmd.config_word.side_a_rowid_col = rowid;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, $urandom_range(600, 1), 0,
                            job_cmd.config_word.key0_signed, 0, 30, CORRUPT_NONE, length, bad);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    model.build_page_column(COL_KEY1, column_base[COL_KEY1], rows, $urandom_range(600, 1), 0,
                            job_cmd.config_word.key1_signed, 0, 30, CORRUPT_NONE, length, bad);
    job_cmd.columns[COL_KEY1].address = column_base[COL_KEY1];
    job_cmd.columns[COL_KEY1].length  = length;
    if (rowid) begin
      model.build_page_column(COL_ROWID, column_base[COL_ROWID], rows, $urandom_range(600, 1), 0, 0,
                              1, 30, CORRUPT_NONE, length, bad);
      job_cmd.columns[COL_ROWID].address = column_base[COL_ROWID];
      job_cmd.columns[COL_ROWID].length  = length;
    end
    if (filter) begin
      model.build_page_column(COL_FILTER, column_base[COL_FILTER], rows, $urandom_range(600, 1), 0,
                              job_cmd.config_word.filter_signed, 0, 30, CORRUPT_NONE, length, bad);
      job_cmd.columns[COL_FILTER].address = column_base[COL_FILTER];
      job_cmd.columns[COL_FILTER].length  = length;
    end else if ($urandom_range(1)) begin
      // A filter column on a job that is not FILTER is never read.
      job_cmd.columns[COL_FILTER].address = 64'h1234_5000;
      job_cmd.columns[COL_FILTER].length  = 64'h4000;
    end
    model.expect_page_rows(rows, 1, rowid, filter, job_cmd.rowid_base);
    run_and_check(CC_SUCCESS, 0, rows);
  endtask

  // Record stream of 16 or 24 bytes, with or without a null array
  task automatic record_job(input int records, input bit two_keys, input bit nulls,
                            input bit bad_length, input bit bad_nulls);
    /*verilator no_inline_task*/
    build_records(records, two_keys, nulls, bad_length, bad_nulls);
    if (bad_length || bad_nulls) begin
      compare_rows = 0;
      run_and_check(CC_DESC_ERROR, column_base[COL_KEY0], 0);
      compare_rows = 1;
    end else begin
      run_and_check(CC_SUCCESS, 0, records);
    end
  endtask

  task automatic build_records(input int records, input bit two_keys, input bit nulls,
                               input bit bad_length, input bit bad_nulls);
    /*verilator no_inline_task*/
    int    record_bytes = two_keys ? 24 : 16;
    int    words = records * (two_keys ? 3 : 2);
    line_t lines[$];
    line_t null_lines[$];
    longint length;
    new_job($urandom_range(1), $urandom_range(3));
    job_cmd.opcode = OP_SORT;
    job_cmd.config_word.key1_enable = two_keys;
    if (job_cmd.side) begin
      job_cmd.config_word.side_b_records = 1'b1;
      job_cmd.config_word.side_b_nulls   = nulls;
    end else begin
      job_cmd.config_word.side_a_records = 1'b1;
      job_cmd.config_word.side_a_nulls   = nulls;
    end
    for (int l = 0; l < (words + 7) / 8; l++) lines.push_back({16{$urandom()}});
    for (int l = 0; l < (records + 63) / 64; l++) null_lines.push_back({16{$urandom()}});
    for (int i = 0; i < records; i++) begin
      automatic row_t r = '0;
      automatic int   w = i * (two_keys ? 3 : 2);
      r.key0 = model.random64();
      r.key1 = two_keys ? model.random64() : 64'd0;
      r.rowid = model.random64();
      lines[w/8][64*(w%8)+:64] = r.key0;
      if (two_keys) begin
        lines[(w+1)/8][64*((w+1)%8)+:64] = r.key1;
        lines[(w+2)/8][64*((w+2)%8)+:64] = r.rowid;
      end else begin
        lines[(w+1)/8][64*((w+1)%8)+:64] = r.rowid;
      end
      if (nulls) begin
        r.key0_null = null_lines[i/64][8*(i%64)];
        r.key1_null = two_keys && null_lines[i/64][8*(i%64)+1];
      end
      model.expected_rows.push_back(r);
    end
    model.store_lines(column_base[COL_KEY0], lines);
    model.store_lines(column_base[COL_KEY1], null_lines);
    length = longint'(records) * record_bytes;
    if (bad_length) length += 8;
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    job_cmd.columns[COL_KEY1].address = column_base[COL_KEY1];
    job_cmd.columns[COL_KEY1].length  = bad_nulls ? records + 1 : records;
  endtask

  // A page fault in one column of a two-column job
  task automatic page_error_job(input corrupt_e corrupt);
    /*verilator no_inline_task*/
    longint length, bad_page, unused;
    int rows = $urandom_range(2000, 200);
    new_job($urandom_range(1), $urandom_range(3));
    if (job_cmd.side) job_cmd.config_word.side_b_rowid_col = 1'b1;
    else job_cmd.config_word.side_a_rowid_col = 1'b1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 300, 0, 0, 0, 20, corrupt,
                            length, bad_page);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    model.build_page_column(COL_ROWID, column_base[COL_ROWID], rows, 300, 0, 0, 1, 0, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_ROWID].address = column_base[COL_ROWID];
    job_cmd.columns[COL_ROWID].length = length;
    compare_rows = 0;
    run_and_check(CC_PAGE_ERROR, bad_page, 0);
    compare_rows = 1;
  endtask

  // Columns of one side with different row counts
  task automatic row_count_job();
    /*verilator no_inline_task*/
    longint length, unused, short_last_page;
    int rows = $urandom_range(1500, 100);
    int fewer = rows - $urandom_range(rows / 2, 1);
    bit key_short = $urandom_range(1);
    new_job($urandom_range(1), $urandom_range(3));
    if (job_cmd.side) job_cmd.config_word.side_b_rowid_col = 1'b1;
    else job_cmd.config_word.side_a_rowid_col = 1'b1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], key_short ? fewer : rows, 250, 0, 0, 0,
                            20, CORRUPT_NONE, length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    if (key_short) short_last_page = model.last_page_address(column_base[COL_KEY0], length);
    model.build_page_column(COL_ROWID, column_base[COL_ROWID], key_short ? rows : fewer, 250, 0, 0,
                            1, 0, CORRUPT_NONE, length, unused);
    job_cmd.columns[COL_ROWID].address = column_base[COL_ROWID];
    job_cmd.columns[COL_ROWID].length  = length;
    if (!key_short) short_last_page = model.last_page_address(column_base[COL_ROWID], length);
    compare_rows = 0;
    run_and_check(CC_PAGE_ERROR, short_last_page, 0);
    compare_rows = 1;
  endtask


  // A bus error or a poisoned line somewhere in a column
  // A column whose length cuts its last page short, or runs past it
  task automatic column_length_job(input bit longer);
    /*verilator no_inline_task*/
    longint length, unused, expected_address;
    int rows = $urandom_range(1500, 1);
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 400, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    if (longer) begin
      // The line after the last page is not a header.
      model.memory[(column_base[COL_KEY0]+length)>>6] = {16{32'h0BAD_F00D}};
      expected_address = column_base[COL_KEY0] + length;
      job_cmd.columns[COL_KEY0].length = length + 64;
    end else begin
      expected_address = model.last_page_address(column_base[COL_KEY0], length);
      job_cmd.columns[COL_KEY0].length = length - 64;
    end
    compare_rows = 0;
    run_and_check(CC_PAGE_ERROR, expected_address, 0);
    compare_rows = 1;
  endtask

  // Zero-length key column: no pages, no reads and no rows
  // A page whose null bitmap is larger than the decoder's bitmap buffer
  task automatic bitmap_limit_job();
    /*verilator no_inline_task*/
    longint length, unused;
    new_job($urandom_range(1), $urandom_range(3));
    model.force_bitmap = 1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], 64 * 512 + 1, 64 * 512 + 1, 1, 0, 0,
                            10, CORRUPT_NONE, length, unused);
    model.force_bitmap = 0;
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    compare_rows = 0;
    run_and_check(CC_PAGE_ERROR, column_base[COL_KEY0], 0);
    compare_rows = 1;
  endtask

  // Key 0 and a row identifier column, both 64 bits, to measure the two-line rate
  task automatic two_column_rate_job(input int rows);
    /*verilator no_inline_task*/
    longint length, unused;
    new_job($urandom_range(1), $urandom_range(3));
    if (job_cmd.side) job_cmd.config_word.side_b_rowid_col = 1'b1;
    else job_cmd.config_word.side_a_rowid_col = 1'b1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 4096, 64, 0, 0, 0, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    model.build_page_column(COL_ROWID, column_base[COL_ROWID], rows, 4096, 64, 0, 1, 0,
                            CORRUPT_NONE, length, unused);
    job_cmd.columns[COL_ROWID].address = column_base[COL_ROWID];
    job_cmd.columns[COL_ROWID].length  = length;
    model.expect_page_rows(rows, 0, 1, 0, job_cmd.rowid_base);
    run_and_check(CC_SUCCESS, 0, rows);
  endtask

  // ECC errors injected on every write of column 0's bitmap buffer
  task automatic bitmap_ecc_job(input bit uncorrectable);
    longint length, unused;
    int rows = $urandom_range(3000, 600);
    new_job($urandom_range(1), $urandom_range(3));
    model.force_bitmap = 1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 700, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    model.force_bitmap = 0;
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    model.expect_page_rows(rows, 0, 0, 0, job_cmd.rowid_base);
    for (int k = 0; k < 4; k++) ras_events[k] = 0;
    force u_dut.g_column[0].u_column.bitmap_inject = uncorrectable ? 2'b01 : 2'b10;
    if (uncorrectable) begin
      compare_rows = 0;
      run_and_check(CC_ECC_ERROR, model.first_bitmap_page, 0);
      compare_rows = 1;
      if (ras_events[RAS_UNCORRECTABLE] == 0) fail("no uncorrectable RAS event");
    end else begin
      run_and_check(CC_SUCCESS, 0, rows);
      if (!done_value.flags[FLAG_CORRECTED]) fail("corrected flag not set");
      if (ras_events[RAS_CORRECTABLE] == 0) fail("no correctable RAS event");
    end
    release u_dut.g_column[0].u_column.bitmap_inject;
  endtask

  // Scrub findings by column slot and bitmap line, and the column 0 bitmap
  // lines written while a flip was forced
  localparam int BITMAP_LINES = 64;
  int scrub_found[int];
  int scrub_other = 0;
  bit record_flips = 0;
  bit flipped[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        if (scrub_events[column].valid) begin
          if (scrub_events[column].memory == MEM_BITMAP &&
              scrub_events[column].kind == RAS_CORRECTABLE &&
              scrub_events[column].unit == UNIT_DECODER) begin
            scrub_found[int'(scrub_events[column].address)]++;
          end else begin
            scrub_other++;
          end
        end
      end
      if (record_flips && u_dut.g_column[0].u_column.g_bitmap.u_bitmap.req &&
          u_dut.g_column[0].u_column.g_bitmap.u_bitmap.write) begin
        flipped[int'(u_dut.g_column[0].u_column.g_bitmap.u_bitmap.address)] = 1'b1;
      end
    end
  end

  // One scrub period with a request every cycle, long enough to visit every
  // bitmap line of every column once
  task automatic scrub_period();
    scrub_found.delete();
    scrub_other = 0;
    @(negedge clk);
    ras_scrub = '{enable: 1'b1, request: 1'b1};
    repeat (3 * BITMAP_LINES + 8) @(negedge clk);
    ras_scrub = '0;
    repeat (8) @(negedge clk);
  endtask

  // A flip on every bitmap write of column 0 is corrected by the job, then
  // found once by the scrubber, written back and not found again. Jobs with
  // the scrubber at full rate follow, to check that scrubbing never disturbs
  // the bitmap line that the unpacker holds.
  task automatic bitmap_scrub_job();
    longint length, unused;
    int rows = $urandom_range(3000, 1200);
    new_job($urandom_range(1), $urandom_range(3));
    model.force_bitmap = 1;
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 1500, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    model.force_bitmap = 0;
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    model.expect_page_rows(rows, 0, 0, 0, job_cmd.rowid_base);
    flipped.delete();
    record_flips = 1'b1;
    force u_dut.g_column[0].u_column.bitmap_inject = 2'b10;
    run_and_check(CC_SUCCESS, 0, rows);
    release u_dut.g_column[0].u_column.bitmap_inject;
    record_flips = 1'b0;
    if (!done_value.flags[FLAG_CORRECTED]) fail("corrected flag not set");
    if (flipped.size() < 2) fail($sformatf("%0d bitmap lines written", flipped.size()));

    scrub_period();
    $display("scrub period 1: %0d corrected bitmap lines of %0d flipped, %0d other events",
             scrub_found.size(), flipped.size(), scrub_other);
    foreach (flipped[line]) begin
      if (!scrub_found.exists(line) || scrub_found[line] != 1) begin
        fail($sformatf("bitmap line %0d: %0d corrected scrub findings, expected 1", line,
                       scrub_found.exists(line) ? scrub_found[line] : 0));
      end
    end
    foreach (scrub_found[address]) begin
      if (!flipped.exists(address)) fail($sformatf("scrub finding at %0h, not flipped", address));
    end
    if (scrub_other != 0) fail($sformatf("%0d other scrub events", scrub_other));

    scrub_period();
    if (scrub_found.size() != 0 || scrub_other != 0) begin
      fail($sformatf("second scrub period found %0d lines and %0d other events",
                     scrub_found.size(), scrub_other));
    end

    ras_scrub = '{enable: 1'b1, request: 1'b1};
    for (int job = 0; job < 6; job++) begin
      ready_percent = $urandom_range(100, 30);
      page_job(0, $urandom_range(1), 30, $urandom_range(3000, 1), $urandom_range(1500, 1));
      multi_column_job($urandom_range(1500, 1), job % 2, job < 3);
    end
    ras_scrub = '0;
    if (scrub_found.size() != 0 || scrub_other != 0) begin
      fail($sformatf("%0d scrub findings during clean jobs", scrub_found.size() + scrub_other));
    end
  endtask

  // A parity fault on values read out of column 0's value queue. The failing
  // page depends on timing, so the error address is not checked.
  task automatic queue_parity_job();
    /*verilator no_inline_task*/
    longint length, unused;
    int rows = $urandom_range(3000, 600);
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 700, 64, 0, 0, 0, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length  = length;
    for (int k = 0; k < 4; k++) ras_events[k] = 0;
    force u_dut.g_column[0].u_column.u_queue.bank_read[3][65] = 1'b1;
    compare_rows = 0;
    run_and_check(CC_ECC_ERROR, -1, 0);
    compare_rows = 1;
    release u_dut.g_column[0].u_column.u_queue.bank_read[3][65];
    if (ras_events[RAS_PARITY] == 0) fail("no parity RAS event");
  endtask

  // ==========================================================================
  // FLIPS IN STORED ENTRIES
  // ==========================================================================
  // One bit of an entry held in a prefetch slot, a line window or the key
  // store is inverted in mid-job and left for the design to read, as an
  // upset would. The force lasts one cycle, after which the flop keeps the
  // flipped bit until it is written again.
  typedef enum int {
    STORE_PREFETCH,
    STORE_WINDOW,
    STORE_KEYS
  } store_e;

  logic [1023:0] flip_value;
  bit     flip_done;
  longint flip_address;  // ERROR_ADDRESS the job must fail with

  `define FLIP_ONE_CYCLE(TARGET, BIT) \
    begin \
      flip_value = 1024'(TARGET) ^ (1024'(1) << (BIT)); \
      force TARGET = flip_value[$bits(TARGET)-1:0]; \
      @(negedge clk); \
      release TARGET; \
    end

  task automatic flip_stored_entry(input store_e store, input int bit_pick);
    /*verilator no_inline_task*/
    int waited = 0;
    flip_done = 0;
    repeat ($urandom_range(120, 20)) @(negedge clk);
    while (!flip_done && !done_seen && waited < 20_000) begin
      @(negedge clk);
      waited++;
      case (store)
        STORE_PREFETCH: begin
          // Slot 0 holds column 0's next line, at the parser's line address
          if (u_dut.u_line_buffer.g_prefetch[0].held_q != 0 &&
              u_dut.u_line_buffer.g_prefetch[0].head_q == 0) begin
            flip_address = longint'(u_dut.g_column[0].u_column.u_parser.line_address_q);
            flip_done = 1;
            case (bit_pick)
              0: `FLIP_ONE_CYCLE(u_dut.u_line_buffer.g_prefetch[0].slot_q[0], 5)
              1: `FLIP_ONE_CYCLE(u_dut.u_line_buffer.g_prefetch[0].slot_q[0], 300)
              2: `FLIP_ONE_CYCLE(u_dut.u_line_buffer.g_prefetch[0].slot_q[0], 511)
              default: `FLIP_ONE_CYCLE(u_dut.u_line_buffer.g_prefetch[0].slot_q[0], 530)
            endcase
          end
        end
        STORE_WINDOW: begin
          // Slot 0 holds the line the next emit reads, of the page in unpacking
          if (u_dut.g_column[0].u_column.u_unpacker.run_q &&
              u_dut.g_column[0].u_column.u_unpacker.window_count_q != 0 &&
              u_dut.g_column[0].u_column.u_unpacker.window_head_q == 0) begin
            flip_address = longint'(u_dut.g_column[0].u_column.u_unpacker.page_address);
            flip_done = 1;
            case (bit_pick)
              0: `FLIP_ONE_CYCLE(u_dut.g_column[0].u_column.u_unpacker.slot_data_q[0], 0)
              1: `FLIP_ONE_CYCLE(u_dut.g_column[0].u_column.u_unpacker.slot_data_q[0], 3)
              2: `FLIP_ONE_CYCLE(u_dut.g_column[0].u_column.u_unpacker.slot_data_q[0], 64)
              default: `FLIP_ONE_CYCLE(u_dut.g_column[0].u_column.u_unpacker.slot_data_q[0], 200)
            endcase
          end
        end
        default: begin
          // Group 0 of a record beat is saved and waits for the rest
          if (u_dut.u_zipper.state_q == 1 && u_dut.u_zipper.group_q != 0) begin
            flip_address = 0;
            flip_done = 1;
            case (bit_pick)
              0: `FLIP_ONE_CYCLE(u_dut.u_zipper.saved_q[0], 0)
              1: `FLIP_ONE_CYCLE(u_dut.u_zipper.saved_q[0], 232)
              2: `FLIP_ONE_CYCLE(u_dut.u_zipper.saved_q[0], 447)
              default: `FLIP_ONE_CYCLE(u_dut.u_zipper.saved_q[0], 465)
            endcase
          end
        end
      endcase
    end
  endtask

  // The job fails with ECC_ERROR and the address of the rules, exactly one
  // parity event names the store's FIFO, and every row that leaves matches
  // the model. A clean job on the same decoder follows.
  task automatic stored_flip_job(input store_e store);
    /*verilator no_inline_task*/
    longint length, unused;
    int rows = $urandom_range(4000, 1500);
    int bit_pick = $urandom_range(3);
    int fifo;
    if (store == STORE_KEYS) begin
      build_records(rows, $urandom_range(1), $urandom_range(1), 0, 0);
      fifo = 12;
    end else begin
      new_job($urandom_range(1), $urandom_range(3));
      model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 700,
                              (store == STORE_PREFETCH) ? 64 : $urandom_range(64, 1), 0, 0, 20,
                              CORRUPT_NONE, length, unused);
      job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
      job_cmd.columns[COL_KEY0].length  = length;
      model.expect_page_rows(rows, 0, 0, 0, job_cmd.rowid_base);
      fifo = (store == STORE_PREFETCH) ? 4 : 8;
    end
    for (int k = 0; k < 4; k++) ras_events[k] = 0;
    parity_memory = -1;
    parity_address = -1;
    flip_address = -1;
    done_seen = 0;
    fork
      run_and_check(CC_ECC_ERROR, -1, 0);
      flip_stored_entry(store, bit_pick);
    join
    if (!flip_done) fail("no entry was flipped");
    if (done_value.error_address !== addr_t'(flip_address))
      fail($sformatf("error address %h expected %h", done_value.error_address, flip_address));
    if (ras_events[RAS_PARITY] != 1)
      fail($sformatf("%0d parity events, expected 1", ras_events[RAS_PARITY]));
    if (ras_events[RAS_UNCORRECTABLE] != 0 || ras_events[RAS_CORRECTABLE] != 0)
      fail("ECC events for a parity flip");
    if (parity_memory != int'(MEM_FIFO) || parity_address != fifo)
      fail($sformatf("parity event memory %0d FIFO %0d, expected 5 and %0d", parity_memory,
                     parity_address, fifo));
    if (!stream_error) fail("row stream did not end with an error beat");
    if (store == STORE_KEYS) record_job($urandom_range(600, 1), $urandom_range(1), 1, 0, 0);
    else page_job(0, $urandom_range(1), 20, $urandom_range(2000, 1), 500);
  endtask

  task automatic empty_column_job();
    /*verilator no_inline_task*/
    new_job($urandom_range(1), $urandom_range(3));
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = 0;
    read_commands = 0;
    run_and_check(CC_SUCCESS, 0, 0);
    if (read_commands != 0) fail("read issued for an empty column");
  endtask

  task automatic bus_fault_job(input bit poison);
    /*verilator no_inline_task*/
    longint length, unused;
    longint fault;
    int     rows = $urandom_range(3000, 500);
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 400, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    fault = column_base[COL_KEY0] + 64 * $urandom_range(length / 64 - 1);
    if (poison) poison_address = fault;
    else bus_error_address = fault;
    compare_rows = 0;
    run_and_check(poison ? CC_ECC_ERROR : CC_BUS_ERROR, fault, 0);
    compare_rows = 1;
  endtask

  // Unaligned column address or a page column length that is not whole lines
  task automatic descriptor_error_job(input bit unaligned);
    /*verilator no_inline_task*/
    longint length, unused;
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], 100, 100, 0, 0, 0, 0, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0] + (unaligned ? 8 : 0);
    job_cmd.columns[COL_KEY0].length = length + (unaligned ? 0 : 32);
    compare_rows = 0;
    read_commands = 0;
    run_and_check(CC_DESC_ERROR, job_cmd.columns[COL_KEY0].address, 0);
    if (read_commands != 0) fail("read issued for a job with a descriptor error");
    compare_rows = 1;
  endtask

  // Abort in mid-job, then check nothing of the job comes out.
  task automatic abort_job();
    /*verilator no_inline_task*/
    longint length, unused;
    int rows = $urandom_range(12000, 6000);
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 500, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    done_seen = 0;
    stream_ended = 0;
    compare_rows = 0;
    @(negedge clk);
    seq_dec_cmd_valid = 1'b1;
    seq_dec_cmd = job_cmd;
    do @(posedge clk); while (!dec_seq_cmd_ready);
    @(negedge clk);
    seq_dec_cmd_valid = 1'b0;
    repeat ($urandom_range(300, 3)) @(negedge clk);
    seq_dec_abort = 1'b1;
    clear_read_model();
    @(negedge clk);
    seq_dec_abort = 1'b0;
    if (dec_row_valid) fail("row beat still valid in the cycle after abort");
    if (u_dut.state_q != 0) fail("not idle in the cycle after abort");
    repeat (20) begin
      @(negedge clk);
      if (dec_row_valid) fail("row beat of an aborted job");
      if (done_seen) fail("done for an aborted job");
    end
    compare_rows = 1;
    // The model's pipe may still hold lines of the aborted job; the next job
    // uses another tag as the sequencer would.
    current_job  = current_job + 2'd1;
  endtask

  // Reset in mid-job, then check no port is ready while reset is held.
  task automatic reset_job();
    /*verilator no_inline_task*/
    longint length, unused;
    int rows = $urandom_range(4000, 1000);
    new_job($urandom_range(1), $urandom_range(3));
    model.build_page_column(COL_KEY0, column_base[COL_KEY0], rows, 500, 0, 0, 0, 20, CORRUPT_NONE,
                            length, unused);
    job_cmd.columns[COL_KEY0].address = column_base[COL_KEY0];
    job_cmd.columns[COL_KEY0].length = length;
    compare_rows = 0;
    done_seen = 0;
    stream_ended = 0;
    @(negedge clk);
    seq_dec_cmd_valid = 1'b1;
    seq_dec_cmd = job_cmd;
    do @(posedge clk); while (!dec_seq_cmd_ready);
    @(negedge clk);
    seq_dec_cmd_valid = 1'b0;
    repeat ($urandom_range(300, 3)) @(negedge clk);
    rst_n = 1'b0;
    clear_read_model();
    repeat (3) begin
      @(negedge clk);
      if (dec_seq_cmd_ready) fail("command ready in reset");
      if (dec_row_valid) fail("row valid in reset");
      if (dec_rd_cmd_valid != 0) fail("read command in reset");
    end
    rst_n = 1'b1;
    compare_rows = 1;
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int    seed = 1;
    string mode = "widths";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($urandom(seed));
    model.verbose = $test$plusargs("verbose");
    if (model.crc32c_text("123456789") !== 32'hE306_9283) fail("testbench CRC32C check value");

    rst_n = 1'b0;
    seq_dec_cmd_valid = 1'b0;
    seq_dec_cmd = '0;
    seq_dec_abort = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (mode)
      "widths": begin
        for (int width = 1; width <= 64; width++) begin
          ready_percent   = $urandom_range(100, 40);
          deliver_percent = $urandom_range(100, 50);
          page_job(width, $urandom_range(1), ($urandom_range(1) ? 25 : 0), $urandom_range(700, 1),
                   $urandom_range(600, 50));
        end
      end
      "signed": begin
        for (int width = 1; width <= 64; width++) begin
          ready_percent   = $urandom_range(100, 40);
          deliver_percent = $urandom_range(100, 50);
          page_job(width, 1, 30, $urandom_range(300, 1), 200);
          page_job(width, 0, 0, $urandom_range(300, 1), 200);
        end
      end
      "mixed": begin
        for (int job = 0; job < 30; job++) begin
          ready_percent   = $urandom_range(100, 30);
          deliver_percent = $urandom_range(100, 30);
          foreign_percent = $urandom_range(10);
          page_job(0, $urandom_range(1), 30, $urandom_range(3000, 1), $urandom_range(1200, 1));
        end
        // A little of every other scenario, so this one run sees most of the logic
        foreign_percent = 0;
        for (int job = 0; job < 4; job++) begin
          multi_column_job($urandom_range(1500, 1), job % 2, job < 2);
          record_job($urandom_range(400, 1), job % 2, job / 2, 0, 0);
        end
        page_error_job(CORRUPT_CRC);
        page_error_job(CORRUPT_LENGTH);
        row_count_job();
        bus_fault_job($urandom_range(1));
        descriptor_error_job($urandom_range(1));
        record_job(60, 1, 1, 0, 1);
        abort_job();
        page_job(0, 1, 20, $urandom_range(1000, 1), 300);
      end
      "ecc": begin
        for (int job = 0; job < 4; job++) begin
          ready_percent = $urandom_range(100, 30);
          bitmap_ecc_job(job % 2);
          queue_parity_job();
          page_job(0, 1, 20, $urandom_range(1000, 1), 300);
        end
      end
      "prefetch_parity", "window_parity", "key_parity": begin
        for (int job = 0; job < 6; job++) begin
          ready_percent = $urandom_range(60, 10);
          deliver_percent = $urandom_range(100, 50);
          stored_flip_job(mode == "prefetch_parity" ? STORE_PREFETCH :
                          (mode == "window_parity" ? STORE_WINDOW : STORE_KEYS));
        end
      end
      "scrub": begin
        bitmap_scrub_job();
        bitmap_scrub_job();
      end
      "large": begin
        // Pages of thousands of rows with bitmaps of several lines
        for (int job = 0; job < 4; job++) begin
          page_job($urandom_range(64, 1), $urandom_range(1), 20, 20000, 20000);
        end
      end
      "multi": begin
        for (int job = 0; job < 16; job++) begin
          ready_percent   = $urandom_range(100, 30);
          deliver_percent = $urandom_range(100, 30);
          foreign_percent = $urandom_range(5);
          multi_column_job($urandom_range(2500, 0), job % 2, (job % 4) < 2);
        end
      end
      "records": begin
        for (int job = 0; job < 24; job++) begin
          ready_percent   = $urandom_range(100, 30);
          deliver_percent = $urandom_range(100, 30);
          record_job($urandom_range(600, 0), job % 2, (job / 2) % 2, 0, 0);
        end
        record_job(100, 1, 0, 1, 0);
        record_job(101, 0, 0, 1, 0);
        record_job(99, 1, 1, 0, 1);
        record_job(98, 0, 1, 0, 1);
        record_job(50, 1, 1, 0, 0);
      end
      "errors": begin
        for (int round = 0; round < 3; round++) begin
          ready_percent   = $urandom_range(100, 30);
          deliver_percent = $urandom_range(100, 30);
          page_error_job(CORRUPT_MAGIC);
          page_error_job(CORRUPT_LENGTH);
          page_error_job(CORRUPT_CRC);
          page_error_job(CORRUPT_WIDTH);
          page_error_job(CORRUPT_SHORT);
          row_count_job();
          bus_fault_job(0);
          bus_fault_job(1);
          bitmap_limit_job();
          column_length_job(0);
          column_length_job(1);
          empty_column_job();
          descriptor_error_job(0);
          descriptor_error_job(1);
          // A clean job after the faults must pass untouched.
          multi_column_job($urandom_range(1000, 1), 0, 1);
        end
      end
      "abort": begin
        for (int round = 0; round < 8; round++) begin
          ready_percent   = $urandom_range(100, 30);
          deliver_percent = $urandom_range(100, 30);
          abort_job();
          multi_column_job($urandom_range(1000, 1), round % 2, 1);
        end
      end
      "reset": begin
        for (int round = 0; round < 6; round++) begin
          ready_percent = $urandom_range(100, 30);
          reset_job();
          @(negedge clk);
          page_job(0, 1, 20, $urandom_range(1000, 1), 300);
        end
      end
      "rate": begin
        real rate;
        ready_percent = 100;
        deliver_percent = 100;
        cmd_ready_percent = 100;
        page_job(64, 0, 0, 16384, 4096);
        rate = real'(rows_seen) / real'(last_row_cycle - first_row_cycle + 1);
        $display("64-bit keys, one column: %.2f rows per cycle", rate);
        if (rate < 7.0) fail("64-bit key rate below 7 rows per cycle");
        page_job(16, 0, 0, 16384, 4096);
        rate = real'(rows_seen) / real'(last_row_cycle - first_row_cycle + 1);
        $display("16-bit keys, one column: %.2f rows per cycle", rate);
        if (rate < 7.0) fail("16-bit key rate below 7 rows per cycle");
        page_job(64, 0, 25, 16384, 4096);
        rate = real'(rows_seen) / real'(last_row_cycle - first_row_cycle + 1);
        $display("64-bit keys with null bitmaps, one column: %.2f rows per cycle", rate);
        two_column_rate_job(16384);
        rate = real'(rows_seen) / real'(last_row_cycle - first_row_cycle + 1);
        $display("64-bit keys and row identifiers, two columns: %.2f rows per cycle", rate);
        if (rate < 3.6) fail("two-column rate below 3.6 rows per cycle");
      end
      default: fail({"unknown mode ", mode});
    endcase

    $display("%0d jobs run to completion, %0d rows checked against the model, %0d cycles",
             jobs_run, rows_checked, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
