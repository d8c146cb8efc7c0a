// Background scrubber shared by the SECDED RAM wrappers.
module rh_ram_scrub
  import rh_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned DEPTH  = 64,
    parameter  mem_e        MEMORY = MEM_NONE,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  ras_scrub_t        scrub,
    // Port use by the wrapper's own user this cycle
    input  logic              read_idle,
    input  logic              write_idle,
    input  logic              user_write,
    input  logic [ADDR_W-1:0] user_write_address,
    // Decoder output of the read issued one cycle earlier
    input  logic [DATA_W-1:0] decoded_s1,
    input  logic              corrected_s1,
    input  logic              uncorrectable_s1,
    // Port requests
    output logic              scrub_read,
    output logic [ADDR_W-1:0] scrub_address,
    output logic              scrub_read_s1,
    output logic              writeback,
    output logic [ADDR_W-1:0] writeback_address,
    output logic [DATA_W-1:0] writeback_data,
    output logic              busy,
    output ras_event_t        scrub_event
);

  localparam logic [ADDR_W-1:0] LAST_ADDRESS = ADDR_W'(DEPTH - 1);

  function automatic unit_e memory_unit(mem_e memory);
    case (memory)
      MEM_REASSEMBLY:                        return UNIT_READ;
      MEM_TABLE, MEM_OVERFLOW, MEM_RETIRE:   return UNIT_TABLE;
      MEM_RUN_BUFFER, MEM_MERGE_GROUP:       return UNIT_SORT;
      MEM_PARTITION:                         return UNIT_PARTITION;
      MEM_BITMAP, MEM_VALUE_QUEUE:           return UNIT_DECODER;
      MEM_FRONTEND:                          return UNIT_FRONTEND;
      MEM_BUILD_LIST:                        return UNIT_SEQUENCER;
      default:                               return UNIT_WRITE;
    endcase
  endfunction

  // ==========================================================================
  // WRITTEN WORDS
  // ==========================================================================
  // Words never written since reset hold no valid codeword, so they are
  // skipped to avoid logging errors that no job could see.
  logic [DEPTH-1:0] written_q;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[entry] <= 1'b0;
      end else if (user_write && (user_write_address == ADDR_W'(entry))) begin
        written_q[entry] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // REQUEST AND ADDRESS
  // ==========================================================================
  logic              request_q;
  logic [ADDR_W-1:0] address_q;
  logic              serve;
  logic              check_s2;
  logic              corrected_s2;
  logic              uncorrectable_s2;
  logic              writeback_pending_q;

  // A clean or uncorrectable word is done after stage 1, so the next read can
  // go out beside its stage 2 and an idle memory still takes one every other
  // cycle.
  assign busy = scrub_read_s1 || (check_s2 && corrected_s2 && !uncorrectable_s2) ||
      writeback_pending_q;
  assign serve = request_q && scrub.enable && !busy && read_idle;
  assign scrub_read = serve && written_q[address_q];
  assign scrub_address = address_q;

  // An unwritten word uses up its request without a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      address_q <= '0;
    end else begin
      if (!scrub.enable) begin
        request_q <= 1'b0;
      end else if (scrub.request) begin
        request_q <= 1'b1;
      end else if (serve) begin
        request_q <= 1'b0;
      end

      if (serve) begin
        address_q <= (address_q == LAST_ADDRESS) ? '0 : address_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // STAGE 1: READ DATA
  // ==========================================================================
  // The decoded word is taken on every scrub read, so the late correction
  // flags never reach the wide register enable.
  logic [ADDR_W-1:0] read_address_s1;
  logic              race_s1;
  logic              race;

  assign race = user_write && (user_write_address == read_address_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_s1 <= 1'b0;
      race_s1       <= 1'b0;
    end else begin
      scrub_read_s1 <= scrub_read;
      race_s1       <= scrub_read && user_write && (user_write_address == address_q);
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) begin
      read_address_s1 <= address_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read_s1) begin
      writeback_data <= decoded_s1;
    end
  end

  // ==========================================================================
  // STAGE 2: CHECK
  // ==========================================================================
  logic race_s2;  // user write to the word in stage 0 or 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s2         <= 1'b0;
      corrected_s2     <= 1'b0;
      uncorrectable_s2 <= 1'b0;
      race_s2          <= 1'b0;
    end else begin
      check_s2 <= scrub_read_s1;
      if (scrub_read_s1) begin
        corrected_s2     <= corrected_s1;
        uncorrectable_s2 <= uncorrectable_s1;
        race_s2          <= race_s1 || race;
      end
    end
  end

  // ==========================================================================
  // WRITE BACK
  // ==========================================================================
  // A user write to the word at any point after the scrub read makes the held
  // word stale, so the write-back is dropped and the newer data stands.
  // Disabling the scrubber drops it as well.
  logic load_writeback;
  logic cancel_writeback;

  assign load_writeback = check_s2 && corrected_s2 && !uncorrectable_s2 && !race_s2 && !race &&
      scrub.enable;
  assign cancel_writeback = race || !scrub.enable;
  assign writeback = writeback_pending_q && !cancel_writeback && write_idle;
  assign writeback_address = read_address_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_pending_q <= 1'b0;
    end else if (load_writeback) begin
      writeback_pending_q <= 1'b1;
    end else if (writeback || cancel_writeback) begin
      writeback_pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // EVENT
  // ==========================================================================
  // The event keeps its stage 1 timing, as its flags drive only these flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_event <= '0;
    end else begin
      scrub_event.valid   <= scrub_read_s1 && (corrected_s1 || uncorrectable_s1);
      scrub_event.kind    <= uncorrectable_s1 ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      scrub_event.unit    <= memory_unit(MEMORY);
      scrub_event.memory  <= MEMORY;
      scrub_event.address <= 24'(read_address_s1);
    end
  end

endmodule
