// Scrubber assertions, bound to every rh_ram_scrub.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_ram_scrub_checker #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic                            clk,
    input logic                            rst_n,
    input rh_pkg::ras_scrub_t              scrub,
    input logic                            read_idle,
    input logic                            write_idle,
    input logic                            user_write,
    input logic               [ADDR_W-1:0] user_write_address,
    input logic                            scrub_read,
    input logic               [ADDR_W-1:0] scrub_address,
    input logic                            scrub_read_s1,
    input logic                            check_s2,
    input logic                            writeback,
    input logic               [ADDR_W-1:0] writeback_address,
    input logic                            busy,
    input logic               [ DEPTH-1:0] written_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SHADOW OF THE LAST SCRUB READ
  // clean_q: no user write reached the word since its scrub read
  logic              read_seen_q;
  logic [ADDR_W-1:0] read_address_q;
  logic              clean_q;
  logic              written_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q    <= 1'b0;
      read_address_q <= '0;
      clean_q        <= 1'b0;
      written_back_q <= 1'b0;
    end else if (scrub_read) begin
      read_seen_q    <= 1'b1;
      read_address_q <= scrub_address;
      clean_q        <= !(user_write && (user_write_address == scrub_address));
      written_back_q <= 1'b0;
    end else begin
      if (user_write && (user_write_address == read_address_q)) begin
        clean_q <= 1'b0;
      end
      if (writeback) begin
        written_back_q <= 1'b1;
      end
    end
  end

  // DISABLED
  a_no_read_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_read |-> scrub.enable)
  else $error("scrub: read issued while scrubbing is disabled");

  a_no_writeback_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writeback |-> scrub.enable)
  else $error("scrub: write-back while scrubbing is disabled");

  // PORT USE
  a_read_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_read |-> read_idle)
  else $error("scrub: read issued while the user reads");

  a_write_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writeback |-> write_idle)
  else $error("scrub: write-back while the user writes");

  // The written flag is looked up only on a scrub read, so the assertion samples one bit
  logic scrub_word_written;

  always_comb begin
    scrub_word_written = 1'b1;
    if (scrub_read) begin
      scrub_word_written = written_q[scrub_address];
    end
  end

  a_read_written_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scrub_read |-> scrub_word_written)
  else $error("scrub: read of word %0d, never written since reset", scrub_address);

  // ONE OPERATION AT A TIME
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_read |-> !busy)
  else $error("scrub: read issued while an operation is open");

  a_no_read_and_writeback :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(scrub_read && writeback))
  else $error("scrub: read and write-back in one cycle");

  a_busy_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_read |=> scrub_read_s1)
  else $error("scrub: read not followed by its data stage");

  a_check_after_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_read_s1 |=> check_s2)
  else $error("scrub: data stage not followed by its check stage");

  // WRITE-BACK FOLLOWS ITS READ
  a_writeback_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback |-> read_seen_q && (writeback_address == read_address_q))
  else $error("scrub: write-back to %0d without a scrub read of it", writeback_address);

  a_writeback_not_raced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback |-> clean_q && !(user_write && (user_write_address == writeback_address)))
  else $error("scrub: write-back to %0d after a user write to it", writeback_address);

  a_one_writeback_per_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writeback |-> !written_back_q)
  else $error("scrub: second write-back for one scrub read");

endmodule

bind rh_ram_scrub rh_ram_scrub_checker #(
    .DEPTH(DEPTH)
) u_scrub_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .scrub             (scrub),
    .read_idle         (read_idle),
    .write_idle        (write_idle),
    .user_write        (user_write),
    .user_write_address(user_write_address),
    .scrub_read        (scrub_read),
    .scrub_address     (scrub_address),
    .scrub_read_s1     (scrub_read_s1),
    .check_s2          (check_s2),
    .writeback         (writeback),
    .writeback_address (writeback_address),
    .busy              (busy),
    .written_q         (written_q)
);

/* verilator coverage_on */
