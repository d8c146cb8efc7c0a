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
    input  logic              user_inject,
    output logic              inject_ready,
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
  // REQUEST AND ADDRESS
  // ==========================================================================
  // After reset the walk runs once over every word without requests, so that
  // each word holds a valid codeword before the first scrub (INITIALISATION).
  logic              init_q;
  logic              request_q;
  logic [ADDR_W-1:0] address_q;
  logic              serve;
  logic              writeback_pending_q;

  assign busy = scrub_read_s1 || writeback_pending_q;
  assign serve = (init_q || (request_q && scrub.enable)) && !busy && read_idle;
  assign scrub_read = serve;
  assign scrub_address = address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q    <= 1'b1;
      request_q <= 1'b0;
      address_q <= '0;
    end else begin
      if (serve && (address_q == LAST_ADDRESS)) begin
        init_q <= 1'b0;
      end

      if (!scrub.enable) begin
        request_q <= 1'b0;
      end else if (scrub.request) begin
        request_q <= 1'b1;
      end else if (serve && !init_q) begin
        request_q <= 1'b0;
      end

      if (serve) begin
        address_q <= (address_q == LAST_ADDRESS) ? '0 : address_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // INITIALISATION
  // ==========================================================================
  // The first walk rewrites every word that does not decode clean. A user
  // write ahead of the walk holds a valid codeword, unless it carries an
  // injected flip, so the address of one such write is kept and the walk
  // leaves that word alone. A second flip waits until the walk has passed the
  // first.
  logic              skip_valid_q;
  logic [ADDR_W-1:0] skip_address_q;
  logic              serve_skip;

  assign inject_ready = !init_q || !skip_valid_q;
  assign serve_skip = serve && skip_valid_q && (address_q == skip_address_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q <= 1'b0;
    end else if (init_q && user_inject && ((user_write_address > address_q) ||
                                            ((user_write_address == address_q) && !serve))) begin
      skip_valid_q <= 1'b1;
    end else if (serve_skip || !init_q) begin
      skip_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q && user_inject) begin
      skip_address_q <= user_write_address;
    end
  end

  // ==========================================================================
  // STAGE 1: CHECK
  // ==========================================================================
  logic [ADDR_W-1:0] read_address_s1;
  logic              init_s1;
  logic              skip_s1;
  logic              race_s1;
  logic              race;

  assign race = user_write && (user_write_address == read_address_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_s1 <= 1'b0;
      init_s1       <= 1'b0;
      skip_s1       <= 1'b0;
      race_s1       <= 1'b0;
    end else begin
      scrub_read_s1 <= scrub_read;
      init_s1       <= scrub_read && init_q;
      skip_s1       <= serve_skip;
      race_s1       <= scrub_read && user_write && (user_write_address == address_q);
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) begin
      read_address_s1 <= address_q;
    end
  end

  // ==========================================================================
  // WRITE BACK
  // ==========================================================================
  // A user write to the word after the scrub read makes the held word stale,
  // so the write-back is dropped and the newer data stands. Disabling the
  // scrubber drops it as well, but not during the initialisation, which also
  // rewrites uncorrectable words with their decoded data.
  logic writeback_init_q;
  logic load_scrub;
  logic load_init;
  logic load_writeback;
  logic cancel_writeback;

  assign load_scrub = !init_s1 && corrected_s1 && !uncorrectable_s1 && scrub.enable;
  assign load_init = init_s1 && !skip_s1 && (corrected_s1 || uncorrectable_s1);
  assign load_writeback = scrub_read_s1 && (load_scrub || load_init) && !race_s1 && !race;
  assign cancel_writeback = race || (!writeback_init_q && !scrub.enable);
  assign writeback = writeback_pending_q && !cancel_writeback && write_idle;
  assign writeback_address = read_address_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_pending_q <= 1'b0;
      writeback_init_q    <= 1'b0;
    end else if (load_writeback) begin
      writeback_pending_q <= 1'b1;
      writeback_init_q    <= init_s1;
    end else if (writeback || cancel_writeback) begin
      writeback_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_writeback) begin
      writeback_data <= decoded_s1;
    end
  end

  // ==========================================================================
  // EVENT
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_event <= '0;
    end else begin
      scrub_event.valid   <= scrub_read_s1 && !init_s1 && (corrected_s1 || uncorrectable_s1);
      scrub_event.kind    <= uncorrectable_s1 ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      scrub_event.unit    <= memory_unit(MEMORY);
      scrub_event.memory  <= MEMORY;
      scrub_event.address <= 24'(read_address_s1);
    end
  end

endmodule
