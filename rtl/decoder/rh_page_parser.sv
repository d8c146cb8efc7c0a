// Line buffer and page structure walk for one decoder column.
module rh_page_parser
  import rh_pkg::*;
#(
    parameter int unsigned LINE_CAPACITY = 16,  // lines the column's share of the line buffer holds
    parameter int unsigned BITMAP_LINES = 64,
    localparam int unsigned BITMAP_ADDR_W = $clog2(BITMAP_LINES),
    localparam int unsigned LINE_COUNT_W = $clog2(LINE_CAPACITY + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    // Column setup
    input  logic                      start,
    input  logic                      start_raw,
    input  logic  [             63:0] start_raw_count,
    input  logic  [              6:0] start_raw_width,
    input  addr_t                     start_address,
    input  logic  [             63:0] start_lines,
    // Lines from the read engine
    input  logic                      line_valid,
    input  logic                      line_error,
    input  logic                      line_poison,
    output logic                      line_ready,
    // Line buffer
    output logic                      buffer_push,
    input  logic                      buffer_valid,
    output logic                      buffer_ready,
    input  line_t                     buffer_data,
    input  logic  [             31:0] buffer_crc_term,
    input  logic                      buffer_error,
    input  logic                      buffer_parity_error,  // the line taken last cycle failed parity
    input  logic  [ LINE_COUNT_W-1:0] buffer_count,
    // CRC feed
    output logic                      crc_valid,
    output logic                      crc_first,
    output logic                      crc_check,
    output logic  [             31:0] crc_term,
    output logic  [             31:0] crc_trailer,
    output addr_t                     crc_page_address,
    // Bitmap writes
    output logic                      bitmap_write,
    output logic  [BITMAP_ADDR_W-1:0] bitmap_address,
    output line_t                     bitmap_data,
    // Value lines and page descriptions to the unpacker
    output logic                      value_valid,
    input  logic                      value_ready,
    output line_t                     value_data,
    output logic                      value_last,
    output logic                      info_valid,
    input  logic                      info_pop,
    output logic  [             63:0] info_rows,
    output logic  [              6:0] info_width,
    output logic                      info_bitmap,
    output logic                      info_empty,  // the page has no rows
    output addr_t                     info_address,
    output logic  [              1:0] info_count,
    output logic                      info_pending,
    // Status
    output logic                      lines_done,
    output logic                      checking,
    output logic                      error_valid,
    output logic                      error_untaken,  // an error raised without a line taken
    output logic  [              7:0] error_code,
    output addr_t                     error_address,
    output addr_t                     last_page_address,
    output logic                      parity_error
);

  localparam int unsigned INFO_DEPTH = 2;
  localparam int unsigned INFO_W = AXI_ADDR_W + 64 + 7 + 1 + 1;
  localparam int unsigned ROWS_PER_BITMAP_LINE_W = 9;
  localparam int unsigned BITMAP_FULL_W = 32 - ROWS_PER_BITMAP_LINE_W;
  localparam int unsigned MAX_WIDTH = 64;

  // ==========================================================================
  // ARRIVAL
  // ==========================================================================
  // A line with a bus error or poison is not stored. It fails the column with
  // its own address, which is tracked here in arrival order.
  addr_t arrival_address_q;
  logic  arrival_error;
  logic  arrival_push;

  assign arrival_error = line_valid && (line_error || line_poison);
  assign arrival_push  = line_valid && !line_error && !line_poison;

  always_ff @(posedge clk) begin
    if (start) begin
      arrival_address_q <= start_address;
    end else if (line_valid) begin
      arrival_address_q <= arrival_address_q + addr_t'(LINE_BYTES);
    end
  end

  // ==========================================================================
  // LINE BUFFER
  // ==========================================================================
  logic line_ecc_error;
  logic take;

  assign buffer_push = arrival_push;
  assign buffer_ready = take;
  assign line_ecc_error = take && buffer_error;

  // The read engine may deliver RD_DRAIN_SKID lines after ready falls. The
  // line in the decoder's input register is counted as held.
  assign line_ready = ((buffer_count + LINE_COUNT_W'(line_valid))
                       <= LINE_COUNT_W'(LINE_CAPACITY - RD_DRAIN_SKID));

  // ==========================================================================
  // PAGE WALK
  // ==========================================================================
  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_PAGES,
    WALK_RAW
  } walk_e;

  walk_e walk_q;
  logic [63:0] lines_left_q;
  logic lines_remain_q;  // lines_left_q is not zero
  logic page_open_q;
  logic [31:0] page_left_q;  // one more than the page's lines left, this one and the trailer included
  logic page_trailer_q;  // page_left_q is two
  logic [31-ROWS_PER_BITMAP_LINE_W:0] bitmap_full_q;  // bitmap lines left with 512 rows
  logic bitmap_part_q;  // a bitmap line with fewer rows is left
  logic bitmap_left_q;  // a bitmap line of either kind is left
  logic [BITMAP_ADDR_W-1:0] bitmap_index_q;
  addr_t line_address_q;
  addr_t taken_address_q;  // the line taken last
  addr_t page_address_q;

  page_header_t header;
  logic [31-ROWS_PER_BITMAP_LINE_W:0] header_bitmap_full;
  logic header_bitmap_part;
  logic header_has_bitmap;

  logic head_valid;
  logic is_header;
  logic is_trailer;
  logic is_bitmap;
  logic is_value;
  logic info_push_ready;
  logic bitmap_clear;
  logic short_page;

  assign header = page_header_t'(buffer_data);
  assign header_has_bitmap = header.page_flags[0];

  // The bitmap line count is kept as full lines and a part line, and added
  // up only in the header checks, so no adder follows the line buffer's head.
  assign header_bitmap_full = header_has_bitmap ? header.row_count[31:ROWS_PER_BITMAP_LINE_W] : '0;
  assign header_bitmap_part = header_has_bitmap
      && (header.row_count[ROWS_PER_BITMAP_LINE_W-1:0] != '0);

  // The take reaches the line buffer's read pick, the bitmap buffer address
  // and the end flag, so the zero and trailer tests of the wide counts are
  // kept in flags beside them and the take starts from single flops.
  assign head_valid = buffer_valid && lines_remain_q;
  assign is_header = (walk_q == WALK_PAGES) && !page_open_q;
  assign is_trailer = (walk_q == WALK_PAGES) && page_open_q && page_trailer_q;
  assign is_bitmap = (walk_q == WALK_PAGES) && page_open_q && !is_trailer && bitmap_left_q;
  assign is_value = (walk_q == WALK_RAW)
                    || ((walk_q == WALK_PAGES) && page_open_q && !is_trailer && !is_bitmap);

  // A page's bitmap lines wait until the unpacker has finished every earlier
  // page, because they share one bitmap buffer.
  assign bitmap_clear = (info_count == 2'd1);

  always_comb begin
    take = 1'b0;
    if (head_valid) begin
      if (is_header) begin
        take = info_push_ready;
      end else if (is_trailer) begin
        take = 1'b1;
      end else if (is_bitmap) begin
        take = bitmap_clear;
      end else if (is_value) begin
        take = value_ready;
      end
    end
  end

  // The trailer falls inside the bitmap when the length is too short. The
  // header check reports it too, and this flag only keeps the walk in step.
  assign short_page = take && is_trailer && bitmap_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q         <= WALK_IDLE;
      lines_left_q   <= '0;
      lines_remain_q <= 1'b0;
      page_open_q    <= 1'b0;
      page_left_q    <= '0;
      page_trailer_q <= 1'b0;
      bitmap_full_q  <= '0;
      bitmap_part_q  <= 1'b0;
      bitmap_left_q  <= 1'b0;
      bitmap_index_q <= '0;
    end else if (flush) begin
      walk_q         <= WALK_IDLE;
      lines_left_q   <= '0;
      lines_remain_q <= 1'b0;
      page_open_q    <= 1'b0;
    end else if (start) begin
      walk_q         <= start_raw ? WALK_RAW : WALK_PAGES;
      lines_left_q   <= start_lines;
      lines_remain_q <= (start_lines != '0);
      page_open_q    <= 1'b0;
    end else if (take) begin
      lines_left_q   <= lines_left_q - 1'b1;
      lines_remain_q <= (lines_left_q != 64'd1);
      if (is_header) begin
        // The length loads without a subtract, which keeps a carry chain off
        // the line buffer's head select.
        page_open_q    <= (header.length_lines > 32'd1);
        page_left_q    <= header.length_lines;
        page_trailer_q <= (header.length_lines == 32'd2);
        bitmap_full_q  <= header_bitmap_full;
        bitmap_part_q  <= header_bitmap_part;
        bitmap_left_q  <= header_has_bitmap && (header.row_count != '0);
        bitmap_index_q <= '0;
      end else if (walk_q == WALK_PAGES) begin
        page_left_q    <= page_left_q - 1'b1;
        page_trailer_q <= (page_left_q == 32'd3);
        if (is_trailer) begin
          page_open_q <= 1'b0;
        end
        if (is_bitmap) begin
          // The part line goes first, then the full lines count down
          if (bitmap_part_q) begin
            bitmap_part_q <= 1'b0;
            bitmap_left_q <= (bitmap_full_q != '0);
          end else begin
            bitmap_full_q <= bitmap_full_q - 1'b1;
            bitmap_left_q <= (bitmap_full_q != BITMAP_FULL_W'(1));
          end
          bitmap_index_q <= bitmap_index_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      line_address_q <= start_address;
      page_address_q <= start_address;
    end else if (take) begin
      line_address_q <= line_address_q + addr_t'(LINE_BYTES);
      taken_address_q <= line_address_q;
      if (is_header) begin
        page_address_q <= line_address_q;
      end
    end
  end

  assign lines_done = !lines_remain_q;
  assign last_page_address = page_address_q;

  // ==========================================================================
  // OUTPUTS TO CRC, BITMAP AND UNPACKER
  // ==========================================================================
  assign crc_valid = take && (walk_q == WALK_PAGES);
  assign crc_first = is_header;
  assign crc_check = is_trailer;
  assign crc_term = buffer_crc_term;
  assign crc_trailer = buffer_data[31:0];
  assign crc_page_address = page_address_q;

  assign bitmap_write = take && is_bitmap;
  assign bitmap_address = bitmap_index_q;
  assign bitmap_data = buffer_data;

  assign value_valid = head_valid && is_value;
  assign value_data = buffer_data;
  assign value_last = (walk_q == WALK_RAW) ? (lines_left_q == 64'd1) : (page_left_q == 32'd3);

  // ==========================================================================
  // PAGE DESCRIPTIONS
  // ==========================================================================
  logic              info_push;
  logic [INFO_W-1:0] info_push_data;
  logic [INFO_W-1:0] info_head;
  logic              info_parity_error;
  logic [       1:0] info_fifo_count;
  logic              info_fifo_valid;
  logic [       1:0] info_stale_q;
  logic              info_stale;
  logic              raw_info_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_info_pending_q <= 1'b0;
    end else if (flush) begin
      raw_info_pending_q <= 1'b0;
    end else if (start) begin
      raw_info_pending_q <= start_raw;
    end else if (info_push_ready) begin
      raw_info_pending_q <= 1'b0;
    end
  end

  // Raw streams have one description covering the whole column.
  logic [63:0] raw_count_q;
  logic [ 6:0] raw_width_q;

  always_ff @(posedge clk) begin
    if (start) begin
      raw_count_q <= start_raw_count;
      raw_width_q <= start_raw_width;
    end
  end

  assign info_push = raw_info_pending_q || (take && is_header);
  // The row count's zero test travels with it, so the unpacker's page load
  // starts from the FIFO head without a wide compare.
  assign info_push_data = raw_info_pending_q
      ? {line_address_q, raw_count_q, raw_width_q, 1'b0, (raw_count_q == '0)}
      : {line_address_q, 32'd0, header.row_count, header.bit_width[6:0], header_has_bitmap,
         (header.row_count == '0)};

  rh_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (info_push && !flush),
      .push_ready   (info_push_ready),
      .push_data    (info_push_data),
      .inject_single(1'b0),
      .inject_double(1'b0),
      .pop_valid    (info_fifo_valid),
      .pop_ready    (info_pop || info_stale),
      .pop_data     (info_head),
      .count        (info_fifo_count),
      .parity_error (info_parity_error)
  );

  // Descriptions left over from a flush are dropped the same way as lines.

  assign info_stale = (info_stale_q != '0) && info_fifo_valid;
  assign info_valid = info_fifo_valid && (info_stale_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_stale_q <= '0;
    end else if (flush) begin
      info_stale_q <= info_fifo_count - 2'(info_fifo_valid && (info_pop || info_stale));
    end else if (info_stale) begin
      info_stale_q <= info_stale_q - 1'b1;
    end
  end

  assign {info_address, info_rows, info_width, info_bitmap, info_empty} = info_head;
  assign info_pending = raw_info_pending_q;
  assign info_count = info_fifo_count - info_stale_q;

  // ==========================================================================
  // HEADER CHECKS
  // ==========================================================================
  // The value line count needs rows * width, so the length check runs in a
  // four-stage pipeline beside the walk and reports a few cycles later.
  logic                                check_valid_s1;
  logic                                check_bad_s1;
  logic  [                       31:0] check_rows_s1;
  logic  [                        6:0] check_width_s1;
  logic  [                       31:0] check_length_s1;
  logic  [31-ROWS_PER_BITMAP_LINE_W:0] check_bitmap_full_s1;
  logic                                check_bitmap_part_s1;
  logic  [                       31:0] check_bitmap_s1;
  logic  [                       31:0] check_lines_left_s1;
  logic                                check_lines_many_s1;  // 2^32 lines or more left
  addr_t                               check_address_s1;

  logic                                header_bad;

  assign header_bad = (header.magic != PAGE_MAGIC) || (header.bit_width == '0)
                      || (header.bit_width > 8'(MAX_WIDTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s1 <= 1'b0;
    end else if (flush) begin
      check_valid_s1 <= 1'b0;
    end else begin
      check_valid_s1 <= take && is_header;
    end
  end

  always_ff @(posedge clk) begin
    if (take && is_header) begin
      check_bad_s1         <= header_bad;
      check_rows_s1        <= header.row_count;
      check_width_s1       <= header.bit_width[6:0];
      check_length_s1      <= header.length_lines;
      check_bitmap_full_s1 <= header_bitmap_full;
      check_bitmap_part_s1 <= header_bitmap_part;
      check_lines_left_s1  <= lines_left_q[31:0];
      check_lines_many_s1  <= (lines_left_q[63:32] != '0);
      check_address_s1     <= line_address_q;
    end
  end

  assign check_bitmap_s1 = 32'(check_bitmap_full_s1) + 32'(check_bitmap_part_s1);

  // Stage 2: partial products, column fit and bitmap capacity
  logic         check_valid_s2;
  logic         check_bad_s2;
  logic  [22:0] product_low_s2;
  logic  [22:0] product_high_s2;
  logic  [31:0] check_length_s2;
  logic  [31:0] check_bitmap_s2;
  addr_t        check_address_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s2 <= 1'b0;
    end else if (flush) begin
      check_valid_s2 <= 1'b0;
    end else begin
      check_valid_s2 <= check_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_s1) begin
      check_bad_s2 <= check_bad_s1
          || (check_length_s1 < 32'd2)
          || (!check_lines_many_s1 && (check_length_s1 > check_lines_left_s1))
          || (check_bitmap_s1 > 32'(BITMAP_LINES));
      product_low_s2 <= 23'(check_rows_s1[15:0]) * 23'(check_width_s1);
      product_high_s2 <= 23'(check_rows_s1[31:16]) * 23'(check_width_s1);
      check_length_s2 <= check_length_s1;
      check_bitmap_s2 <= check_bitmap_s1;
      check_address_s2 <= check_address_s1;
    end
  end

  // Stage 3: round the low product up to a line, lines left for values
  logic         check_valid_s3;
  logic         check_bad_s3;
  logic  [23:0] rounded_low_s3;
  logic  [22:0] product_high_s3;
  logic  [32:0] given_value_lines_s3;
  addr_t        check_address_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s3 <= 1'b0;
    end else if (flush) begin
      check_valid_s3 <= 1'b0;
    end else begin
      check_valid_s3 <= check_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_s2) begin
      check_bad_s3 <= check_bad_s2;
      rounded_low_s3 <= 24'(product_low_s2) + 24'd511;
      product_high_s3 <= product_high_s2;
      given_value_lines_s3 <= 33'(check_length_s2) - 33'(check_bitmap_s2) - 33'd2;
      check_address_s3 <= check_address_s2;
    end
  end

  // Stage 4: compare with the lines the values need
  logic [23:0] needed_high;
  logic [30:0] needed_value_lines;

  assign needed_high = 24'(product_high_s3) + 24'(rounded_low_s3[23:16]);
  assign needed_value_lines = {needed_high, rounded_low_s3[15:9]};

  // Reserved header bytes and the rounding remainder are not checked.
  logic unused_bits;
  assign unused_bits = ^{rounded_low_s3[8:0], header.reserved, header.reserved_6};

  logic  header_error_q;
  addr_t header_error_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_error_q <= 1'b0;
    end else if (flush) begin
      header_error_q <= 1'b0;
    end else begin
      header_error_q <= check_valid_s3
          && (check_bad_s3 || (given_value_lines_s3 != 33'(needed_value_lines)));
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_s3) begin
      header_error_address_q <= check_address_s3;
    end
  end

  assign checking = check_valid_s1 || check_valid_s2 || check_valid_s3;

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  // The description pop comes late from the unpacker's emit, so its parity
  // error is registered. The column cannot end in the cycle of the pop,
  // because the unpacker is not idle then.
  logic info_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_parity_q <= 1'b0;
    end else begin
      info_parity_q <= info_parity_error && !info_stale && !flush;
    end
  end

  always_comb begin
    error_valid = 1'b0;
    error_code = CC_SUCCESS;
    error_address = '0;
    if (arrival_error) begin
      error_valid = 1'b1;
      error_code = line_error ? CC_BUS_ERROR : CC_ECC_ERROR;
      error_address = arrival_address_q;
    end else if (line_ecc_error || info_parity_q) begin
      error_valid = 1'b1;
      error_code = CC_ECC_ERROR;
      error_address = line_address_q;
    end else if (buffer_parity_error) begin
      error_valid = 1'b1;
      error_code = CC_ECC_ERROR;
      error_address = taken_address_q;
    end else if (header_error_q) begin
      error_valid = 1'b1;
      error_code = CC_PAGE_ERROR;
      error_address = header_error_address_q;
    end else if (short_page) begin
      error_valid = 1'b1;
      error_code = CC_PAGE_ERROR;
      error_address = page_address_q;
    end
  end

  // A short page and a line ECC error need a line taken, which a column that
  // has ended takes no more, so the end flag can wait on the other errors
  // alone and stay off the walk. A prefetch parity error comes the cycle
  // after its line was taken, when the last line may already be done.
  assign error_untaken = arrival_error || info_parity_q || buffer_parity_error || header_error_q;

  assign parity_error = info_parity_q;

endmodule
