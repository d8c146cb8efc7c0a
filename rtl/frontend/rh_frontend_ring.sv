// Descriptor fetch and two-deep prefetch queue of one ring.
module rh_frontend_ring
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and register pulses
    // verilator lint_off UNUSEDSIGNAL
    // Weight and interrupt fields are used elsewhere.
    input ring_cfg_t fe_ring_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic      fe_ring_global_enable,
    input logic      fe_ring_fetch_hold,     // quiesce or soft reset, issue nothing
    input logic      fe_ring_doorbell,
    input logic      fe_ring_reset,
    input logic      fe_ring_reset_busy,

    // Addresses that must not be read again
    input addr_t [TAG_GUARDS-1:0] fe_ring_guard_address,
    input logic  [TAG_GUARDS-1:0] fe_ring_guard_valid,

    // Descriptor read issue
    output logic  ring_fe_fetch_request,
    output addr_t ring_fe_fetch_address,
    input  logic  fe_ring_fetch_grant,

    // Descriptor read return
    input logic        fe_ring_return_valid,
    input descriptor_t fe_ring_return_desc,
    input logic        fe_ring_return_error,
    input logic        fe_ring_return_corrected,

    // Oldest prefetched job
    output logic    ring_fe_head_valid,
    output fe_job_t ring_fe_head,
    input  logic    fe_ring_head_pop,

    // Bad B on a status write of this ring
    input logic  fe_ring_status_error,
    input addr_t fe_ring_status_address,

    // State
    output logic                     ring_fe_read_pending,
    output logic                     ring_fe_flush,          // prefetched jobs dropped
    output logic                     ring_fe_stop_event,     // bus error on a descriptor read
    output logic                     ring_fe_stopped,        // status write error, no dispatch
    output logic                     ring_fe_fetch_error,    // descriptor read error, no fetch
    output logic                     ring_fe_chain_stopped,  // chain ended on a bad descriptor
    output logic                     ring_fe_fetch_stalled,
    output logic  [RING_INDEX_W-1:0] ring_fe_head_index,
    output addr_t                    ring_fe_next_address,
    output addr_t                    ring_fe_error_address,
    output logic                     ring_fe_slots_empty,
    output logic                     ring_fe_slot_parity_error  // damaged head slot, ring stops
);

  localparam int unsigned LINE_ADDRESS_W = AXI_ADDR_W - LINE_OFFSET_W;

  // ==========================================================================
  // MODE CHANGES
  // ==========================================================================
  logic enable_q;
  logic enable_rise;
  logic enable_fall;
  logic reload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= fe_ring_cfg.enable;
    end
  end

  assign enable_rise   = fe_ring_cfg.enable && !enable_q;
  assign enable_fall   = !fe_ring_cfg.enable && enable_q;
  assign ring_fe_flush = fe_ring_reset || enable_fall;

  // The pointer follows base for as long as the ring is in reset, so the
  // first fetch after reset_busy clears uses the base written before it.
  assign reload        = fe_ring_reset || fe_ring_reset_busy || enable_rise;

  // ==========================================================================
  // RETURN DECODE
  // ==========================================================================
  logic                           read_pending_q;
  logic                           read_stale_q;
  logic                           doorbell_seen_q;
  logic                           stalled_q;
  logic                           stopped_q;
  logic                           fetch_error_q;
  logic                           chain_stopped_q;
  logic                           chain_end_q;
  addr_t                          fetch_address_q;
  logic        [RING_INDEX_W-1:0] index_q;
  addr_t                          error_address_q;
  logic        [SLOT_COUNT_W-1:0] count_q;
  fe_job_t     [SLOTS_PER_RING-1:0] slot_q;
  logic        [SLOTS_PER_RING-1:0] slot_parity_q;
  logic        [SLOTS_PER_RING-1:0] slot_fresh_q;  // parity not taken yet
  logic                           slot_error;
  logic                           slot_drop;

  logic                           return_live;
  logic                           return_error;
  logic                           return_owned;
  logic                           return_not_owned;
  logic                           reread;
  // verilator lint_off UNUSEDSIGNAL
  // Software fields and the upper address bits are not needed for fetch.
  descriptor_t                    desc;
  // verilator lint_on UNUSEDSIGNAL
  fe_job_t                        new_job;
  logic                           chain_bad;
  logic                           param_misaligned;
  logic        [RING_INDEX_W-1:0] count_last;
  logic                           index_last;
  addr_t                          address_step;
  addr_t                          address_advance;
  logic        [RING_INDEX_W-1:0] index_advance;

  assign desc = fe_ring_return_desc;
  assign return_live = fe_ring_return_valid && !read_stale_q && !slot_error;
  assign return_error = return_live && fe_ring_return_error;
  assign return_owned = return_live && !fe_ring_return_error && desc.status.own;
  assign return_not_owned = return_live && !fe_ring_return_error && !desc.status.own;
  assign reread = doorbell_seen_q || fe_ring_doorbell;

  assign param_misaligned = desc.buffer1[LINE_OFFSET_W-1:0] != '0;
  assign chain_bad        = fe_ring_cfg.chain
                          && (!desc.control.chain || (desc.buffer2[LINE_OFFSET_W-1:0] != '0));

  always_comb begin
    new_job               = '0;
    new_job.address       = fetch_address_q;
    new_job.opcode        = desc.control.opcode;
    new_job.join_type     = desc.control.join_type;
    new_job.ioc           = desc.control.ioc;
    new_job.chain         = desc.control.chain;
    new_job.new_table     = desc.control.new_table;
    new_job.release_table = desc.control.release_table;
    new_job.buffer1       = desc.buffer1[AXI_ADDR_W-1:0];
    new_job.buffer2       = desc.buffer2[AXI_ADDR_W-1:0];
    new_job.stop_after    = chain_bad;
    new_job.corrected     = fe_ring_return_corrected;
    new_job.fail_code     = CC_PENDING;
    if (chain_bad || param_misaligned || (!fe_ring_cfg.chain && desc.control.chain)) begin
      new_job.fail_code = CC_DESC_ERROR;
    end
  end

  // ==========================================================================
  // FETCH POINTER
  // ==========================================================================
  assign count_last = (fe_ring_cfg.count == '0) ? '0 : fe_ring_cfg.count - 1'b1;
  assign index_last = index_q >= count_last;
  assign address_step = {
    fetch_address_q[AXI_ADDR_W-1:LINE_OFFSET_W] + LINE_ADDRESS_W'(1), LINE_OFFSET_W'(0)
  };

  always_comb begin
    if (fe_ring_cfg.chain) begin
      address_advance = {desc.buffer2[AXI_ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
      index_advance   = '0;
    end else if (index_last) begin
      address_advance = fe_ring_cfg.base;
      index_advance   = '0;
    end else begin
      address_advance = address_step;
      index_advance   = index_q + 1'b1;
    end
  end

  logic pointer_update;

  assign pointer_update = reload || (return_owned && !chain_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_address_q <= '0;
      index_q         <= '0;
    end else if (reload) begin
      fetch_address_q <= {fe_ring_cfg.base[AXI_ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
      index_q         <= '0;
    end else if (return_owned && !chain_bad) begin
      fetch_address_q <= address_advance;
      index_q         <= index_advance;
    end
  end

  // ==========================================================================
  // READ TRACKING
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (fe_ring_fetch_grant) begin
      read_pending_q <= 1'b1;
    end else if (fe_ring_return_valid) begin
      read_pending_q <= 1'b0;
    end
  end

  // A read that is dropped by a flush still returns, and its copy is discarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stale_q <= 1'b0;
    end else if (slot_drop && read_pending_q && !fe_ring_return_valid) begin
      read_stale_q <= 1'b1;
    end else if (fe_ring_return_valid) begin
      read_stale_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_seen_q <= 1'b0;
    end else if (fe_ring_fetch_grant) begin
      doorbell_seen_q <= fe_ring_doorbell;
    end else if (fe_ring_doorbell) begin
      doorbell_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // RING FLAGS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else if (reload || fe_ring_doorbell) begin
      stalled_q <= 1'b0;
    end else if (return_not_owned && !reread) begin
      stalled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_end_q <= 1'b0;
    end else if (reload) begin
      chain_end_q <= 1'b0;
    end else if (return_owned && chain_bad) begin
      chain_end_q <= 1'b1;
    end
  end

  // A descriptor read error ends fetching, and the jobs prefetched before it
  // still run. A status write error stops dispatch as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_error_q <= 1'b0;
      stopped_q     <= 1'b0;
    end else if (fe_ring_reset) begin
      fetch_error_q <= 1'b0;
      stopped_q     <= 1'b0;
    end else begin
      if (return_error || slot_error) begin
        fetch_error_q <= 1'b1;
      end
      if (fe_ring_status_error) begin
        stopped_q <= 1'b1;
      end
    end
  end

  logic head_pop_stop;

  assign head_pop_stop = fe_ring_head_pop && slot_q[0].stop_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_stopped_q <= 1'b0;
    end else if (fe_ring_reset) begin
      chain_stopped_q <= 1'b0;
    end else if (head_pop_stop) begin
      chain_stopped_q <= 1'b1;
    end
  end

  // The first stop keeps its address until a ring reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_address_q <= '0;
    end else if (fe_ring_reset) begin
      error_address_q <= '0;
    end else if (!stopped_q && !fetch_error_q && !chain_stopped_q) begin
      if (fe_ring_status_error) begin
        error_address_q <= fe_ring_status_address;
      end else if (return_error) begin
        error_address_q <= fetch_address_q;
      end else if (slot_error) begin
        error_address_q <= slot_q[0].address;
      end else if (head_pop_stop) begin
        error_address_q <= slot_q[0].address;
      end
    end
  end

  // ==========================================================================
  // PREFETCH SLOTS
  // ==========================================================================
  logic                      slot_push;
  logic                      slot_into_second;
  logic [SLOTS_PER_RING-1:0] slot_write;

  // A damaged head drops every prefetched job of the ring, as a flush does
  assign slot_drop        = ring_fe_flush || slot_error;
  assign slot_push        = return_owned;
  assign slot_into_second = (count_q == SLOT_COUNT_W'(2))
                          || ((count_q == SLOT_COUNT_W'(1)) && !fe_ring_head_pop);
  assign slot_write[0]    = fe_ring_head_pop || (slot_push && !slot_into_second);
  assign slot_write[1]    = slot_push && slot_into_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (slot_drop) begin
      count_q <= '0;
    end else if (slot_push && !fe_ring_head_pop) begin
      count_q <= count_q + 1'b1;
    end else if (fe_ring_head_pop && !slot_push) begin
      count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_ring_head_pop) begin
      slot_q[0] <= slot_q[1];
    end
    if (slot_push) begin
      if (slot_into_second) begin
        slot_q[1] <= new_job;
      end else begin
        slot_q[0] <= new_job;
      end
    end
  end

  // SLOT PARITY
  // The parity of a new job is taken from the slot in the cycle after the
  // push, which keeps the XOR tree off the descriptor return path. A job that
  // moves up takes its parity with it.
  logic [SLOTS_PER_RING-1:0] slot_parity_now;
  logic                      head_check_q;
  logic                      head_checked_q;

  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_RING; slot++) begin
      slot_parity_now[slot] = slot_fresh_q[slot] ? ^slot_q[slot] : slot_parity_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_fresh_q <= '0;
    end else begin
      slot_fresh_q[0] <= slot_push && !slot_into_second;
      slot_fresh_q[1] <= slot_write[1];
    end
  end

  always_ff @(posedge clk) begin
    slot_parity_q <= slot_parity_now;
    if (fe_ring_head_pop) begin
      slot_parity_q[0] <= slot_parity_now[1];
    end
  end

  // The check of the head is registered, and the head is offered only once
  // a check of its settled contents has come back clean.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_check_q   <= 1'b0;
      head_checked_q <= 1'b0;
    end else begin
      head_check_q   <= (^slot_q[0]) != slot_parity_q[0];
      head_checked_q <= !slot_write[0] && !slot_fresh_q[0];
    end
  end

  assign slot_error                = (count_q != '0) && head_checked_q && head_check_q
                                   && !ring_fe_flush;
  assign ring_fe_slot_parity_error = slot_error;
  assign ring_fe_head_valid        = (count_q != '0) && head_checked_q && !head_check_q;
  assign ring_fe_head              = slot_q[0];
  assign ring_fe_slots_empty       = count_q == '0;

  // ==========================================================================
  // ADDRESS GUARD
  // ==========================================================================
  // The compare is registered and used only while the pointer holds still,
  // so it never covers an address it was not computed for.
  logic guard_clear;
  logic guard_clear_q;
  logic address_stable_q;

  always_comb begin
    guard_clear = 1'b1;
    for (int guard = 0; guard < TAG_GUARDS; guard++) begin
      if (fe_ring_guard_valid[guard]
          && (fe_ring_guard_address[guard][AXI_ADDR_W-1:LINE_OFFSET_W]
              == fetch_address_q[AXI_ADDR_W-1:LINE_OFFSET_W])) begin
        guard_clear = 1'b0;
      end
    end
    for (int slot = 0; slot < SLOTS_PER_RING; slot++) begin
      if ((count_q > SLOT_COUNT_W'(slot))
          && (slot_q[slot].address[AXI_ADDR_W-1:LINE_OFFSET_W]
              == fetch_address_q[AXI_ADDR_W-1:LINE_OFFSET_W])) begin
        guard_clear = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_clear_q    <= 1'b0;
      address_stable_q <= 1'b0;
    end else begin
      guard_clear_q    <= guard_clear;
      address_stable_q <= !pointer_update;
    end
  end

  // ==========================================================================
  // ISSUE
  // ==========================================================================
  assign ring_fe_fetch_request = fe_ring_cfg.enable && enable_q && fe_ring_global_enable
                               && !fe_ring_reset_busy && !fe_ring_reset && !fe_ring_fetch_hold
                               && !stopped_q && !fetch_error_q && !chain_stopped_q && !chain_end_q
                               && !stalled_q
                               && !read_pending_q && (count_q < SLOT_COUNT_W'(SLOTS_PER_RING))
                               && guard_clear_q && address_stable_q;
  assign ring_fe_fetch_address = fetch_address_q;

  // ==========================================================================
  // STATUS
  // ==========================================================================
  assign ring_fe_read_pending = read_pending_q;
  assign ring_fe_stop_event = (return_error || slot_error) && !fetch_error_q;
  assign ring_fe_stopped = stopped_q;
  assign ring_fe_fetch_error = fetch_error_q;
  assign ring_fe_chain_stopped = chain_stopped_q;
  assign ring_fe_fetch_stalled = stalled_q;
  assign ring_fe_head_index = index_q;
  assign ring_fe_next_address = fetch_address_q;
  assign ring_fe_error_address = error_address_q;

endmodule
