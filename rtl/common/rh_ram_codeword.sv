// Single-port RAM whose user writes and reads whole SECDED codewords, scrubbed in the wrapper.
module rh_ram_codeword
  import rh_ram_pkg::*;
#(
    parameter  int unsigned  DATA_W   = 512,
    parameter  int unsigned  DEPTH    = 64,
    parameter  rh_pkg::mem_e MEMORY   = rh_pkg::MEM_NONE,
    localparam int unsigned  STORED_W = stored_width(DATA_W),
    localparam int unsigned  ADDR_W   = $clog2(DEPTH)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               req,
    input  logic                               write,
    input  logic                [  ADDR_W-1:0] address,
    input  logic                [STORED_W-1:0] write_data,
    // The user still reads the output of its last read
    input  logic                               read_hold,
    input  rh_pkg::ras_scrub_t                 scrub,
    output rh_pkg::ras_event_t                 scrub_event,
    output logic                               read_valid,
    output logic                [STORED_W-1:0] read_data
);

  localparam int unsigned WORDS = ecc_words(DATA_W);

  if ((DATA_W % ECC_DATA_W) != 0) begin : g_bad_width
    $error("rh_ram_codeword: DATA_W must be a multiple of 64");
  end

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // A scrub read or write-back changes the macro output, so neither is issued
  // while the user holds it.
  logic              port_idle;
  logic              scrub_read;
  logic [ADDR_W-1:0] scrub_address;
  logic              scrub_read_s1;
  logic              writeback;
  logic [ADDR_W-1:0] writeback_address;
  logic [DATA_W-1:0] writeback_data;
  logic [DATA_W-1:0] decoded_s1;
  logic              corrected_s1;
  logic              uncorrectable_s1;
  logic              unused_busy;

  assign port_idle = !req && !read_hold;

  rh_ram_scrub #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH),
      .MEMORY(MEMORY)
  ) u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .scrub             (scrub),
      .read_idle         (port_idle),
      .write_idle        (port_idle),
      .user_write        (req && write),
      .user_write_address(address),
      .decoded_s1        (decoded_s1),
      .corrected_s1      (corrected_s1),
      .uncorrectable_s1  (uncorrectable_s1),
      .scrub_read        (scrub_read),
      .scrub_address     (scrub_address),
      .scrub_read_s1     (scrub_read_s1),
      .writeback         (writeback),
      .writeback_address (writeback_address),
      .writeback_data    (writeback_data),
      .busy              (unused_busy),
      .scrub_event       (scrub_event)
  );

  // ==========================================================================
  // ENCODE AND DECODE
  // ==========================================================================
  logic [STORED_W-1:0] writeback_codeword;
  logic [STORED_W-1:0] stored_read_s1;
  logic [   WORDS-1:0] word_corrected_s1;
  logic [   WORDS-1:0] word_uncorrectable_s1;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    rh_secded_enc u_enc (
        .data    (writeback_data[word*ECC_DATA_W+:ECC_DATA_W]),
        .codeword(writeback_codeword[word*ECC_CODE_W+:ECC_CODE_W])
    );

    rh_secded_dec u_dec (
        .codeword     (stored_read_s1[word*ECC_CODE_W+:ECC_CODE_W]),
        .data         (decoded_s1[word*ECC_DATA_W+:ECC_DATA_W]),
        .corrected    (word_corrected_s1[word]),
        .uncorrectable(word_uncorrectable_s1[word])
    );
  end

  assign corrected_s1 = |word_corrected_s1;
  assign uncorrectable_s1 = |word_uncorrectable_s1;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic                ram_req;
  logic                ram_write;
  logic [  ADDR_W-1:0] ram_address;
  logic [STORED_W-1:0] ram_write_data;
  logic                ram_read_valid;
  logic                unused_inject_taken;
  rh_pkg::ras_event_t  unused_scrub_event;
  logic                unused_correctable;
  logic                unused_uncorrectable;

  assign ram_req = req || scrub_read || writeback;
  assign ram_write = req ? write : writeback;
  assign ram_write_data = req ? write_data : writeback_codeword;

  always_comb begin
    ram_address = address;
    if (!req) begin
      ram_address = writeback ? writeback_address : scrub_address;
    end
  end

  rh_ram_1rw #(
      .DATA_W(STORED_W),
      .DEPTH (DEPTH),
      .MEMORY(MEMORY),
      .ECC   (1'b0),
      .SCRUB (1'b0)
  ) u_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .req               (ram_req),
      .write             (ram_write),
      .address           (ram_address),
      .write_data        (ram_write_data),
      .inject            ('0),
      .inject_taken      (unused_inject_taken),
      .scrub             ('0),
      .scrub_event       (unused_scrub_event),
      .read_valid        (ram_read_valid),
      .read_data         (stored_read_s1),
      .read_correctable  (unused_correctable),
      .read_uncorrectable(unused_uncorrectable)
  );

  // Scrub reads stay inside the wrapper
  assign read_valid = ram_read_valid && !scrub_read_s1;
  assign read_data  = stored_read_s1;

endmodule
