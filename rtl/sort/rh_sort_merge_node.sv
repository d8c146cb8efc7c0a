// Merge node of the sort tree, four records a cycle from two ascending streams, run by run.
module rh_sort_merge_node
  import rh_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         left_valid,
    output logic                         left_ready,
    input  sort_rec_t   [SORT_LANES-1:0] left_records,
    input  logic        [SORT_LANES-1:0] left_lane_valid,
    input  logic                         left_run_end,
    input  logic        [SORT_LANES-1:0] left_parity,
    input  logic                         right_valid,
    output logic                         right_ready,
    input  sort_rec_t   [SORT_LANES-1:0] right_records,
    input  logic        [SORT_LANES-1:0] right_lane_valid,
    input  logic                         right_run_end,
    input  logic        [SORT_LANES-1:0] right_parity,
    output logic                         out_valid,
    input  logic                         out_ready,
    output sort_rec_t   [SORT_LANES-1:0] out_records,
    output logic        [SORT_LANES-1:0] out_lane_valid,
    output logic                         out_run_end,
    output logic        [SORT_LANES-1:0] out_parity,
    input  ras_inject_t                  inject,            // flip the next bank write
    output logic                         written,           // a bank is written
    output logic                         parity_found       // a bank head fails its parity
);

  localparam int unsigned LANES = SORT_LANES;
  localparam int unsigned SIDES = 2;
  localparam int unsigned LEFT = 0;
  localparam int unsigned RIGHT = 1;
  localparam int unsigned BANK_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(BANK_DEPTH);
  localparam int unsigned KEY_W = $bits(sort_key_t);

  typedef struct packed {
    logic      pad;     // no record, from a selector whose banks are both done
    logic      parity;  // even parity of the record
    sort_rec_t record;
  } slot_t;

  typedef struct packed {
    sort_rec_t [LANES-1:0] records;
    logic [LANES-1:0]      parity;
    logic [LANES-1:0]      lane_valid;
    logic                  run_end;
  } out_beat_t;

  function automatic logic [KEY_W:0] slot_key(input logic pad, input sort_key_t key);
    slot_key = {pad, key};
  endfunction

  logic                             advance;
  logic                             fire;
  logic                             run_final;

  // ==========================================================================
  // INPUT BANKS
  // ==========================================================================
  // Lane l of each input beat goes to bank l of its side, so a bank holds every
  // fourth record of its stream. Each bank shows its next head and the entry
  // behind it so that the selectors can compare one decision ahead.
  logic      [SIDES-1:0]            side_valid;
  logic      [SIDES-1:0]            side_ready;
  logic      [SIDES-1:0]            side_push;
  logic      [SIDES-1:0]            side_run_end;
  sort_rec_t [SIDES-1:0][LANES-1:0] side_records;
  logic      [SIDES-1:0][LANES-1:0] side_lane_valid;
  logic      [SIDES-1:0][LANES-1:0] side_parity;

  sort_rec_t [SIDES-1:0][LANES-1:0] bank_head;
  logic      [SIDES-1:0][LANES-1:0] bank_done_q;  // popped the last record of the current run
  logic      [SIDES-1:0][LANES-1:0] bank_room;
  logic      [SIDES-1:0][LANES-1:0] bank_pop;
  logic      [SIDES-1:0][LANES-1:0] bank_marker_pop;
  logic      [SIDES-1:0][LANES-1:0] bank_head_marker;
  logic      [SIDES-1:0][LANES-1:0] bank_done;
  logic      [SIDES-1:0][LANES-1:0] bank_can_pop;
  logic      [SIDES-1:0][LANES-1:0] bank_chosen;  // the selector takes this head if it fires
  logic      [SIDES-1:0][LANES-1:0] bank_done_on_fire;
  logic      [SIDES-1:0][LANES-1:0] bank_appear;  // head arrives in an empty bank
  sort_rec_t [SIDES-1:0][LANES-1:0] bank_next_head;
  sort_rec_t [SIDES-1:0][LANES-1:0] bank_next_second;
  logic      [SIDES-1:0][LANES-1:0] bank_next_head_valid;
  logic      [SIDES-1:0][LANES-1:0] bank_next_second_valid;
  logic      [SIDES-1:0][LANES-1:0] bank_head_parity;  // computed from the head record
  logic      [SIDES-1:0][LANES-1:0] bank_write;
  logic      [SIDES-1:0][LANES-1:0] bank_inject;
  logic      [SIDES-1:0][LANES-1:0] bank_found;

  assign side_valid      = {right_valid, left_valid};
  assign side_run_end    = {right_run_end, left_run_end};
  assign side_records    = {right_records, left_records};
  assign side_lane_valid = {right_lane_valid, left_lane_valid};
  assign side_parity     = {right_parity, left_parity};
  assign left_ready      = side_ready[LEFT];
  assign right_ready     = side_ready[RIGHT];

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    assign side_ready[side] = &bank_room[side];
    assign side_push[side]  = side_valid[side] && side_ready[side];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
      sort_rec_t [BANK_DEPTH-1:0] record_q;
      sort_rec_t [BANK_DEPTH-1:0] record_kept;  // next entries if the head stays
      sort_rec_t [BANK_DEPTH-1:0] record_shifted;  // next entries if the head leaves
      sort_rec_t [BANK_DEPTH-1:0] record_next;
      logic      [BANK_DEPTH-1:0] last_q;  // last entry of its run in this bank
      logic      [BANK_DEPTH-1:0] last_kept;
      logic      [BANK_DEPTH-1:0] last_next;
      logic      [BANK_DEPTH-1:0] marker_q;  // closes a run without a record
      logic      [BANK_DEPTH-1:0] marker_kept;
      logic      [BANK_DEPTH-1:0] marker_next;
      logic      [BANK_DEPTH-1:0] parity_q;  // taken before any injected flip
      logic      [BANK_DEPTH-1:0] parity_kept;
      logic      [BANK_DEPTH-1:0] parity_next;
      sort_rec_t                  write_record;
      logic                       reported_q;  // the head's parity error was reported
      logic      [           2:0] usable_kept;  // present and not a marker
      logic      [           1:0] usable_next;  // next head and the entry behind it
      logic      [   LEVEL_W-1:0] level_q;
      logic      [   LEVEL_W-1:0] level_next;
      logic                       done_q;
      logic                       shift;
      logic                       tail_open;
      logic                       push_entry;
      logic                       close_tail;
      logic                       write;

      // A full bank takes no beat even when it pops, so that ready comes from
      // flops. Four entries keep two in every bank that may pop while its side
      // is drained at four records a cycle.
      assign bank_room[side][lane] = (level_q != LEVEL_W'(BANK_DEPTH));
      assign shift = bank_pop[side][lane] || bank_marker_pop[side][lane];

      // A run-end beat with no record for this bank closes the run on the last
      // entry when that entry is still open, and otherwise queues a marker. An
      // entry that leaves without one behind it is always closed already.
      assign tail_open = (level_q != '0) && !last_q[SLOT_W'(level_q-1'b1)];
      assign push_entry = side_lane_valid[side][lane] || (side_run_end[side] && !tail_open);
      assign close_tail = side_push[side] && !side_lane_valid[side][lane] && side_run_end[side]
          && tail_open;
      assign write = side_push[side] && push_entry;
      assign bank_write[side][lane] = write;

      // INJECTION
      // The flip lands on the low row identifier bits after the parity is
      // taken, so that a double flip leaves the poison and run-end flags alone.
      always_comb begin
        write_record = side_records[side][lane];
        if (bank_inject[side][lane]) begin
          write_record.key.rowid[0] = !write_record.key.rowid[0];
          write_record.key.rowid[1] = write_record.key.rowid[1] ^ inject.double_bit;
        end
      end

      // The shift arrives late, so both outcomes are formed first
      always_comb begin
        for (int depth = 0; depth < BANK_DEPTH; depth++) begin
          if (write && (LEVEL_W'(depth) == level_q)) begin
            record_kept[depth] = write_record;
            parity_kept[depth] = side_parity[side][lane];
            last_kept[depth]   = side_run_end[side];
            marker_kept[depth] = !side_lane_valid[side][lane];
          end else begin
            record_kept[depth] = record_q[depth];
            parity_kept[depth] = parity_q[depth];
            last_kept[depth]   = last_q[depth] || (close_tail && (LEVEL_W'(depth + 1) == level_q));
            marker_kept[depth] = marker_q[depth];
          end
        end
        for (int depth = 0; depth < 3; depth++) begin
          if (write && (LEVEL_W'(depth) == level_q)) begin
            usable_kept[depth] = side_lane_valid[side][lane];
          end else begin
            usable_kept[depth] = (LEVEL_W'(depth) < level_q) && !marker_q[depth];
          end
        end
        record_shifted = record_kept >> $bits(sort_rec_t);
        record_next    = shift ? record_shifted : record_kept;
        last_next      = shift ? (last_kept >> 1) : last_kept;
        parity_next    = shift ? (parity_kept >> 1) : parity_kept;
        marker_next    = shift ? (marker_kept >> 1) : marker_kept;
        usable_next    = shift ? usable_kept[2:1] : usable_kept[1:0];
        level_next     = level_q - LEVEL_W'(shift) + LEVEL_W'(write);
      end

      always_ff @(posedge clk) begin
        record_q <= record_next;
        parity_q <= parity_next;
        last_q   <= last_next;
        marker_q <= marker_next;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q    <= '0;
          done_q     <= 1'b0;
          reported_q <= 1'b0;
        end else if (flush) begin
          level_q    <= '0;
          done_q     <= 1'b0;
          reported_q <= 1'b0;
        end else begin
          level_q    <= level_next;
          done_q     <= !run_final && (done_q || (bank_pop[side][lane] && last_q[0]));
          reported_q <= !shift && (reported_q || bank_found[side][lane]);
        end
      end

      // HEAD PARITY
      // A head is checked while it waits, since a damaged key can keep it from
      // ever leaving, and reported once. It leaves with the parity of what it
      // now holds, so the parent does not report it again.
      assign bank_head_parity[side][lane] = ^record_q[0];
      assign bank_found[side][lane] = (level_q != '0) && !reported_q
          && (bank_head_parity[side][lane] != parity_q[0]);

      assign bank_done_q[side][lane] = done_q;
      assign bank_head[side][lane] = record_q[0];
      assign bank_head_marker[side][lane] = (level_q != '0) && marker_q[0];
      assign bank_done[side][lane] = done_q || bank_head_marker[side][lane];
      assign bank_can_pop[side][lane] = (level_q != '0) && !marker_q[0] && !done_q
          && (last_q[0] || (level_q >= LEVEL_W'(2)));
      assign bank_done_on_fire[side][lane] = bank_done[side][lane]
          || (bank_chosen[side][lane] && last_q[0]);
      assign bank_appear[side][lane] = (level_q == '0) && write;
      assign bank_next_head[side][lane] = record_next[0];
      assign bank_next_second[side][lane] = record_next[1];
      assign bank_next_head_valid[side][lane] = usable_next[0];
      assign bank_next_second_valid[side][lane] = usable_next[1];
    end
  end

  // ==========================================================================
  // SELECTORS
  // ==========================================================================
  // Selector i pairs left bank i with right bank LANES-1-i and passes the
  // smaller head. Because the banks interleave each stream by record index,
  // the four passed records are always the next four of the merged run, in a
  // rotated bitonic order. A bank past the end of the current run counts as
  // larger than any record, and the run ends on the fire after which every
  // bank is done. A head leaves only when the entry behind it is present or
  // it is known to close its run, so that the run end is never found late.
  //
  // The compare of the two heads is held in cur_right_less_q. The compares for
  // both successors (left head popped, right head popped) are started a cycle
  // ahead, and the one that matches the decision becomes the next head compare.
  logic  [LANES-1:0] select_ready;
  logic  [LANES-1:0] select_left;
  logic  [LANES-1:0] select_right;
  slot_t [LANES-1:0] select_slot;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    localparam int unsigned PARTNER = LANES - 1 - lane;

    logic cur_right_less_q;
    logic cur_valid_q;
    logic ahead_left_valid_q;  // compare after a left pop, or of the heads when booting
    logic ahead_left_boot_q;
    logic ahead_right_valid_q;  // compare after a right pop
    logic ahead_left_less;
    logic ahead_right_less;
    logic cur_right_less_next;
    logic cur_valid_next;
    logic cur_kept_next;  // the head compare carries over, whether or not the heads are there
    logic boot_next;
    logic left_done;
    logic right_done;
    logic left_changed;
    logic right_changed;
    sort_key_t ahead_left_operand;

    assign left_done  = bank_done[LEFT][lane];
    assign right_done = bank_done[RIGHT][PARTNER];

    always_comb begin
      select_ready[lane] = 1'b0;
      select_left[lane]  = 1'b0;
      select_right[lane] = 1'b0;
      unique case ({
        left_done, right_done
      })
        2'b11: begin
          select_ready[lane] = 1'b1;
        end
        2'b10: begin
          select_right[lane] = 1'b1;
          select_ready[lane] = bank_can_pop[RIGHT][PARTNER];
        end
        2'b01: begin
          select_left[lane]  = 1'b1;
          select_ready[lane] = bank_can_pop[LEFT][lane];
        end
        default: begin
          select_right[lane] = cur_right_less_q;
          select_left[lane] = !cur_right_less_q;
          select_ready[lane] = cur_valid_q && (cur_right_less_q ? bank_can_pop[RIGHT][PARTNER]
                                                                : bank_can_pop[LEFT][lane]);
        end
      endcase
    end

    always_comb begin
      if (select_left[lane]) begin
        select_slot[lane] = '{
            pad: 1'b0,
            parity: bank_head_parity[LEFT][lane],
            record: bank_head[LEFT][lane]
        };
      end else if (select_right[lane]) begin
        select_slot[lane] = '{
            pad: 1'b0,
            parity: bank_head_parity[RIGHT][PARTNER],
            record: bank_head[RIGHT][PARTNER]
        };
      end else begin
        select_slot[lane] = '{pad: 1'b1, parity: 1'b0, record: '0};
      end
    end

    assign bank_chosen[LEFT][lane] = select_left[lane];
    assign bank_chosen[RIGHT][PARTNER] = select_right[lane];
    assign bank_pop[LEFT][lane] = fire && select_left[lane];
    assign bank_pop[RIGHT][PARTNER] = fire && select_right[lane];

    // HEAD COMPARE
    assign left_changed = bank_marker_pop[LEFT][lane] || bank_appear[LEFT][lane];
    assign right_changed = bank_marker_pop[RIGHT][PARTNER] || bank_appear[RIGHT][PARTNER];

    always_comb begin
      cur_right_less_next = cur_right_less_q;
      cur_kept_next = cur_valid_q;
      if (left_changed || right_changed) begin
        cur_kept_next = 1'b0;
      end else if (bank_pop[LEFT][lane]) begin
        cur_right_less_next = ahead_left_less;
        cur_kept_next = ahead_left_valid_q && !ahead_left_boot_q;
      end else if (bank_pop[RIGHT][PARTNER]) begin
        cur_right_less_next = ahead_right_less;
        cur_kept_next = ahead_right_valid_q;
      end else if (!cur_valid_q) begin
        cur_right_less_next = ahead_left_less;
        cur_kept_next = ahead_left_valid_q && ahead_left_boot_q;
      end
    end

    assign cur_valid_next = cur_kept_next && bank_next_head_valid[LEFT][lane]
        && bank_next_head_valid[RIGHT][PARTNER];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cur_right_less_q    <= 1'b0;
        cur_valid_q         <= 1'b0;
        ahead_left_valid_q  <= 1'b0;
        ahead_left_boot_q   <= 1'b0;
        ahead_right_valid_q <= 1'b0;
      end else if (flush) begin
        cur_right_less_q    <= 1'b0;
        cur_valid_q         <= 1'b0;
        ahead_left_valid_q  <= 1'b0;
        ahead_left_boot_q   <= 1'b0;
        ahead_right_valid_q <= 1'b0;
      end else begin
        cur_right_less_q <= cur_right_less_next;
        cur_valid_q <= cur_valid_next;
        ahead_left_boot_q <= boot_next;
        ahead_left_valid_q <= bank_next_head_valid[RIGHT][PARTNER]
            && (boot_next ? bank_next_head_valid[LEFT][lane]
                          : bank_next_second_valid[LEFT][lane]);
        ahead_right_valid_q <= bank_next_head_valid[LEFT][lane]
            && bank_next_second_valid[RIGHT][PARTNER];
      end
    end

    // COMPARE AHEAD
    // Without a valid head compare the left comparator boots it from the heads.
    // A missing head makes either compare invalid, so it need not steer the boot.
    assign boot_next = !cur_kept_next;
    assign ahead_left_operand = boot_next ? bank_next_head[LEFT][lane].key
                                          : bank_next_second[LEFT][lane].key;

    /* verilator lint_off PINCONNECTEMPTY */
    rh_sort_compare #(
        .WIDTH(KEY_W)
    ) u_ahead_left (
        .clk   (clk),
        .enable(1'b1),
        .left  (bank_next_head[RIGHT][PARTNER].key),
        .right (ahead_left_operand),
        .less  (ahead_left_less),
        .equal ()
    );

    rh_sort_compare #(
        .WIDTH(KEY_W)
    ) u_ahead_right (
        .clk   (clk),
        .enable(1'b1),
        .left  (bank_next_second[RIGHT][PARTNER].key),
        .right (bank_next_head[LEFT][lane].key),
        .less  (ahead_right_less),
        .equal ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ==========================================================================
  // FIRE AND RUN END
  // ==========================================================================
  assign fire = advance && (&select_ready);
  assign run_final = fire && (&bank_done_on_fire);

  // A marker that ended the current run leaves with the run. A marker behind a
  // done bank belongs to the next run and stays.
  for (genvar side = 0; side < SIDES; side++) begin : g_marker
    for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
      assign bank_marker_pop[side][lane] = run_final && bank_head_marker[side][lane]
          && !bank_done_q[side][lane];
    end
  end

  // ==========================================================================
  // BITONIC CLEANER
  // ==========================================================================
  // Two compare-exchange layers sort the rotated bitonic selector output
  logic              stage_valid  [2];
  logic              stage_run_end[2];
  slot_t [LANES-1:0] stage_slots  [2];
  slot_t [LANES-1:0] stage_in     [2];
  slot_t [LANES-1:0] stage_out    [2];

  assign stage_in[0] = select_slot;
  assign stage_in[1] = stage_out[0];

  for (genvar stage = 0; stage < 2; stage++) begin : g_clean
    localparam int unsigned PARTNER = (stage == 0) ? 2 : 1;

    logic              valid_q;
    logic              run_end_q;
    slot_t [LANES-1:0] slots_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (flush) begin
        valid_q <= 1'b0;
      end else if (advance) begin
        valid_q <= (stage == 0) ? fire : stage_valid[0];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        run_end_q <= (stage == 0) ? run_final : stage_run_end[0];
        slots_q   <= stage_in[stage];
      end
    end

    assign stage_valid[stage]   = valid_q;
    assign stage_run_end[stage] = run_end_q;
    assign stage_slots[stage]   = slots_q;

    for (genvar pair = 0; pair < LANES / 2; pair++) begin : g_pair
      localparam int unsigned LOWER = (pair / PARTNER) * 2 * PARTNER + (pair % PARTNER);
      localparam int unsigned UPPER = LOWER + PARTNER;

      logic less;
      logic equal;
      logic swap;

      rh_sort_compare #(
          .WIDTH(KEY_W + 1)
      ) u_compare (
          .clk   (clk),
          .enable(advance),
          .left  (slot_key(stage_in[stage][LOWER].pad, stage_in[stage][LOWER].record.key)),
          .right (slot_key(stage_in[stage][UPPER].pad, stage_in[stage][UPPER].record.key)),
          .less  (less),
          .equal (equal)
      );

      assign swap = !(less || equal);
      assign stage_out[stage][LOWER] = swap ? stage_slots[stage][UPPER] : stage_slots[stage][LOWER];
      assign stage_out[stage][UPPER] = swap ? stage_slots[stage][LOWER] : stage_slots[stage][UPPER];
    end
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  out_beat_t clean_beat;

  // The run_last bit is set here, and the parity follows it
  always_comb begin
    clean_beat.run_end = stage_run_end[1];
    for (int lane = 0; lane < LANES; lane++) begin
      clean_beat.records[lane] = stage_out[1][lane].record;
      clean_beat.lane_valid[lane] = !stage_out[1][lane].pad;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      clean_beat.records[lane].run_last = stage_run_end[1] && clean_beat.lane_valid[lane]
          && ((lane == LANES - 1) || !clean_beat.lane_valid[(lane+1)%LANES]);
      clean_beat.parity[lane] = stage_out[1][lane].parity ^ stage_out[1][lane].record.run_last
          ^ clean_beat.records[lane].run_last;
    end
  end

  // The parent's ready comes from its bank levels, so it may gate this node
  assign advance = !stage_valid[1] || out_ready;
  assign out_valid = stage_valid[1];
  assign out_records = clean_beat.records;
  assign out_lane_valid = clean_beat.lane_valid;
  assign out_run_end = clean_beat.run_end;
  assign out_parity = clean_beat.parity;

  // ==========================================================================
  // PARITY ERRORS AND INJECTION
  // ==========================================================================
  // An armed flip goes to the lowest bank written, left side first
  always_comb begin
    logic taken;
    taken = 1'b0;
    bank_inject = '0;
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank_inject[side][lane] = (inject.single_bit || inject.double_bit)
            && bank_write[side][lane] && !taken;
        taken = taken || bank_write[side][lane];
      end
    end
  end

  assign written = |bank_write;
  assign parity_found = |bank_found;

endmodule
