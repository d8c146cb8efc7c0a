// Leaf choice, rewind and read ahead of the join's side B.
module rh_sort_side_b
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic pass_start,
    input logic join_mode,

    // Join
    input  logic        join_rewind_valid,
    output logic        join_rewind_ready,
    input  logic [39:0] join_rewind_index,
    input  logic [39:0] join_rewind_end,
    input  logic        join_release,
    input  logic        join_again,

    // Walker
    output logic                  walker_rewind_valid,
    input  logic                  walker_rewind_ready,
    output logic [          39:0] walker_rewind_index,
    output logic [          39:0] walker_rewind_end,
    input  logic [NUM_LEAVES-1:0] walker_push,
    output logic [NUM_LEAVES-1:0] walker_run_ready,

    // Leaves
    input  logic  [NUM_LEAVES-1:0] fill_idle,
    input  logic  [NUM_LEAVES-1:0] fill_tail,
    input  logic  [NUM_LEAVES-1:0] cmd_valid,
    input  logic  [NUM_LEAVES-1:0] cmd_ready,
    output logic  [NUM_LEAVES-1:0] fill_run_valid,
    input  logic  [NUM_LEAVES-1:0] fill_run_ready,
    output logic  [NUM_LEAVES-1:0] fill_clear,
    output logic  [NUM_LEAVES-1:0] drain_clear,
    output logic  [NUM_LEAVES-1:0] leaf_discard,
    output leaf_t                  b_leaf
);

  // Side B is read by leaf 1 or leaf 2, whichever the join takes from. A
  // rewind with nothing read ahead clears that leaf at once. Its drain stays
  // cleared until the fill has had its last command taken, then the region
  // and the lines still in flight are dropped and the walker hands the leaf
  // the group again, limited to the group.
  //
  // While a leaf re-reads a group that the join will ask for again, the
  // walker hands the same group to the other leaf as soon as the tail has
  // left for the read engine's AR channel, so the head is on its way one
  // latency before the join asks for it. The next rewind then only moves the
  // join over to that leaf, and the old one is dropped behind it. A release,
  // or a rewind to another group, drops the leaf read ahead.
  typedef enum logic [1:0] {
    REWIND_IDLE    = 2'd0,
    REWIND_WAIT    = 2'd1,
    REWIND_DISCARD = 2'd2,
    REWIND_WALK    = 2'd3
  } rewind_e;

  typedef enum logic [1:0] {
    AHEAD_IDLE  = 2'd0,
    AHEAD_WALK  = 2'd1,
    AHEAD_READY = 2'd2
  } ahead_e;

  typedef enum logic [1:0] {
    DROP_IDLE    = 2'd0,
    DROP_WAIT    = 2'd1,
    DROP_DISCARD = 2'd2
  } drop_e;

  localparam leaf_t SIDE_B_FIRST = leaf_t'(1);
  localparam leaf_t SIDE_B_SECOND = leaf_t'(2);

  rewind_e rewind_q;
  ahead_e ahead_q;
  drop_e drop_q;
  logic b_second_q;  // leaf 2 reads side B
  leaf_t drop_leaf_q;
  logic [39:0] rewind_index_q;
  logic [39:0] rewind_end_q;
  logic rewind_take;
  leaf_t spare_leaf;
  leaf_t push_leaf;
  logic same_group;
  logic ahead_start;
  logic ahead_switch;
  logic ahead_cancel;
  logic drop_start;
  leaf_t drop_leaf;

  assign b_leaf = b_second_q ? SIDE_B_SECOND : SIDE_B_FIRST;
  assign spare_leaf = b_second_q ? SIDE_B_FIRST : SIDE_B_SECOND;
  assign push_leaf = (ahead_q != AHEAD_IDLE) ? spare_leaf : b_leaf;
  assign same_group = (join_rewind_index == rewind_index_q) && (join_rewind_end == rewind_end_q);

  // HANDSHAKE
  // The walker must be idle, so that a group read ahead has been handed over
  // before the join moves to it.
  assign join_rewind_ready = join_mode && (rewind_q == REWIND_IDLE) && (drop_q == DROP_IDLE) &&
      walker_rewind_ready && (ahead_q != AHEAD_WALK) && ((ahead_q != AHEAD_READY) || same_group);
  assign rewind_take = join_rewind_valid && join_rewind_ready;
  assign ahead_switch = rewind_take && (ahead_q == AHEAD_READY);

  // READ AHEAD
  // The tail must have left both command registers, so that no burst of the
  // group's head can pass it on AR.
  assign ahead_start = join_mode && join_again && !join_rewind_valid && fill_tail[b_leaf] &&
      !cmd_valid[b_leaf] && cmd_ready[b_leaf] && (ahead_q == AHEAD_IDLE) &&
      (rewind_q == REWIND_IDLE) && (drop_q == DROP_IDLE) && walker_rewind_ready;
  assign ahead_cancel = (ahead_q == AHEAD_READY) && walker_rewind_ready &&
      (join_release || (join_rewind_valid && !same_group));

  assign drop_start = ahead_switch || ahead_cancel;
  assign drop_leaf = ahead_switch ? b_leaf : spare_leaf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_q    <= REWIND_IDLE;
      ahead_q     <= AHEAD_IDLE;
      drop_q      <= DROP_IDLE;
      b_second_q  <= 1'b0;
      drop_leaf_q <= SIDE_B_FIRST;
    end else if (clear || pass_start) begin
      rewind_q    <= REWIND_IDLE;
      ahead_q     <= AHEAD_IDLE;
      drop_q      <= DROP_IDLE;
      b_second_q  <= 1'b0;
      drop_leaf_q <= SIDE_B_FIRST;
    end else begin
      unique case (rewind_q)
        REWIND_IDLE: begin
          if (rewind_take && !ahead_switch) begin
            rewind_q <= REWIND_WAIT;
          end
        end
        REWIND_WAIT: begin
          if (fill_idle[b_leaf]) begin
            rewind_q <= REWIND_DISCARD;
          end
        end
        REWIND_DISCARD: rewind_q <= REWIND_WALK;
        REWIND_WALK: begin
          if (walker_rewind_ready) begin
            rewind_q <= REWIND_IDLE;
          end
        end
        default: rewind_q <= REWIND_IDLE;
      endcase

      unique case (ahead_q)
        AHEAD_IDLE: begin
          if (ahead_start) begin
            ahead_q <= AHEAD_WALK;
          end
        end
        AHEAD_WALK: ahead_q <= AHEAD_READY;
        AHEAD_READY: begin
          if (drop_start) begin
            ahead_q <= AHEAD_IDLE;
          end
        end
        default: ahead_q <= AHEAD_IDLE;
      endcase

      if (ahead_switch) begin
        b_second_q <= !b_second_q;
      end

      unique case (drop_q)
        DROP_IDLE: begin
          if (drop_start) begin
            drop_q      <= DROP_WAIT;
            drop_leaf_q <= drop_leaf;
          end
        end
        DROP_WAIT: begin
          if (fill_idle[drop_leaf_q]) begin
            drop_q <= DROP_DISCARD;
          end
        end
        DROP_DISCARD: drop_q <= DROP_IDLE;
        default: drop_q <= DROP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rewind_take) begin
      rewind_index_q <= join_rewind_index;
      rewind_end_q   <= join_rewind_end;
    end
  end

  always_comb begin
    leaf_discard = '0;
    fill_clear   = '0;
    drain_clear  = {NUM_LEAVES{clear}};

    // Rewind with nothing read ahead
    if (rewind_take && !ahead_switch) begin
      fill_clear[b_leaf]  = 1'b1;
      drain_clear[b_leaf] = 1'b1;
    end
    if ((rewind_q == REWIND_WAIT) || (rewind_q == REWIND_DISCARD)) begin
      drain_clear[b_leaf] = 1'b1;
    end
    if (rewind_q == REWIND_DISCARD) begin
      leaf_discard[b_leaf] = 1'b1;
    end

    // Leaf dropped behind a switch or a cancelled read ahead
    if (drop_start) begin
      fill_clear[drop_leaf]  = 1'b1;
      drain_clear[drop_leaf] = 1'b1;
    end
    if ((drop_q == DROP_WAIT) || (drop_q == DROP_DISCARD)) begin
      drain_clear[drop_leaf_q] = 1'b1;
    end
    if (drop_q == DROP_DISCARD) begin
      leaf_discard[drop_leaf_q] = 1'b1;
    end
  end

  assign walker_rewind_valid = (rewind_q == REWIND_WALK) || (ahead_q == AHEAD_WALK);
  assign walker_rewind_index = rewind_index_q;
  assign walker_rewind_end   = rewind_end_q;

  // SIDE B RUNS
  // The walker hands side B's runs to leaf 1, and they are steered to the
  // leaf that reads side B or to the one reading ahead.
  always_comb begin
    fill_run_valid   = walker_push;
    walker_run_ready = fill_run_ready;
    if (join_mode) begin
      fill_run_valid[SIDE_B_FIRST]   = walker_push[SIDE_B_FIRST] && (push_leaf == SIDE_B_FIRST);
      fill_run_valid[SIDE_B_SECOND]  = walker_push[SIDE_B_FIRST] && (push_leaf == SIDE_B_SECOND);
      walker_run_ready[SIDE_B_FIRST] = fill_run_ready[push_leaf];
    end
  end

endmodule
