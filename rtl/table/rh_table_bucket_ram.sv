// Two bucket halves of a table bank in single-port RAM, with their SECDED codes.
module rh_table_bucket_ram
  import rh_pkg::*;
#(
    parameter  int unsigned BUCKETS_PER_HALF = 256,
    parameter  int unsigned HALF_W           = 1024,
    localparam int unsigned BUCKET_ADDR_W    = $clog2(BUCKETS_PER_HALF)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [       1:0]                    bucket_req,
    input  logic        [       1:0]                    bucket_write,
    input  logic        [       1:0][BUCKET_ADDR_W-1:0] bucket_address,
    input  logic        [HALF_W-1:0]                    bucket_write_data,
    input  ras_inject_t [       1:0]                    bucket_inject,
    output logic        [       1:0]                    bucket_inject_taken,
    output logic        [       1:0][       HALF_W-1:0] bucket_read_data,
    output logic        [       1:0]                    bucket_correctable,
    output logic        [       1:0]                    bucket_uncorrectable
);

  localparam int unsigned HALF_WORDS = rh_ram_pkg::ecc_words(HALF_W);
  localparam int unsigned HALF_STORED_W = rh_ram_pkg::stored_width(HALF_W);
  localparam int unsigned ECC_DATA_W = rh_ram_pkg::ECC_DATA_W;
  localparam int unsigned ECC_CODE_W = rh_ram_pkg::ECC_CODE_W;

  // Only one half is written with data in a cycle, and a clear writes zeros,
  // whose check bits are zero, so both halves share one set of encoders. The
  // wrappers store the codewords as they are given.
  logic [HALF_STORED_W-1:0] bucket_encoded;

  for (genvar word = 0; word < HALF_WORDS; word++) begin : g_encode
    rh_secded_enc u_enc (
        .data    (bucket_write_data[word*ECC_DATA_W+:ECC_DATA_W]),
        .codeword(bucket_encoded[word*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  // The bank scrubs its buckets as operations of its own pipeline
  for (genvar half = 0; half < 2; half++) begin : g_half
    ras_event_t                     unused_scrub_event;
    logic                           unused_inject_taken;
    logic       [HALF_STORED_W-1:0] inject_mask;
    logic                           read_s1;
    logic       [HALF_STORED_W-1:0] stored_s1;
    logic       [       HALF_W-1:0] decoded_s1;
    logic       [   HALF_WORDS-1:0] corrected_s1;
    logic       [   HALF_WORDS-1:0] uncorrectable_s1;
    logic                           unused_correctable;
    logic                           unused_uncorrectable;

    always_comb begin
      inject_mask = '0;
      inject_mask[rh_ram_pkg::INJECT_FIRST_BIT] = bucket_req[half] &&
          (bucket_inject[half].single_bit || bucket_inject[half].double_bit);
      inject_mask[rh_ram_pkg::INJECT_SECOND_BIT] = bucket_req[half] &&
          bucket_inject[half].double_bit;
    end

    assign bucket_inject_taken[half] = bucket_req[half] && bucket_write[half] &&
        (bucket_inject[half].single_bit || bucket_inject[half].double_bit);

    rh_ram_1rw #(
        .DATA_W(HALF_STORED_W),
        .DEPTH (BUCKETS_PER_HALF),
        .MEMORY(MEM_TABLE),
        .ECC   (1'b0),
        .SCRUB (1'b0)
    ) u_bucket_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .req               (bucket_req[half]),
        .write             (bucket_write[half]),
        .address           (bucket_address[half]),
        .write_data        (bucket_encoded ^ inject_mask),
        .inject            ('0),
        .inject_taken      (unused_inject_taken),
        .scrub             ('0),
        .scrub_event       (unused_scrub_event),
        .read_valid        (read_s1),
        .read_data         (stored_s1),
        .read_correctable  (unused_correctable),
        .read_uncorrectable(unused_uncorrectable)
    );

    // Decode
    for (genvar word = 0; word < HALF_WORDS; word++) begin : g_word
      rh_secded_dec u_dec (
          .codeword     (stored_s1[word*ECC_CODE_W+:ECC_CODE_W]),
          .data         (decoded_s1[word*ECC_DATA_W+:ECC_DATA_W]),
          .corrected    (corrected_s1[word]),
          .uncorrectable(uncorrectable_s1[word])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bucket_correctable[half]   <= 1'b0;
        bucket_uncorrectable[half] <= 1'b0;
      end else begin
        bucket_correctable[half]   <= read_s1 && (|corrected_s1);
        bucket_uncorrectable[half] <= read_s1 && (|uncorrectable_s1);
      end
    end

    always_ff @(posedge clk) begin
      if (read_s1) begin
        bucket_read_data[half] <= decoded_s1;
      end
    end
  end

endmodule
