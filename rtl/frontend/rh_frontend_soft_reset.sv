// Soft reset sequence with the synchronized local reset of the front end.
module rh_frontend_soft_reset
  import rh_pkg::*;
  import rh_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic reg_fe_soft_reset,
    input  logic drained,
    output logic soft_start,
    output logic soft_active,
    output logic fe_soft_reset,
    output logic local_rst_n
);

  // The sequence runs on the port reset. Everything else in the front end is
  // returned to reset through its own synchronizer at the end of it.
  localparam int unsigned SOFT_COUNT_W = 3;

  soft_state_e                    soft_state_q;
  logic        [SOFT_COUNT_W-1:0] soft_count_q;
  logic                           soft_pulse_q;
  logic                           soft_clear_q;
  logic                           soft_begin;
  logic                           soft_start_q;
  logic                           local_reset_in_n;

  assign soft_begin  = reg_fe_soft_reset && (soft_state_q == SOFT_IDLE);
  assign soft_active = soft_state_q != SOFT_IDLE;

  // The ring resets of the start go out a cycle after the sequence leaves
  // idle, because they fan out to every ring and to the arbiter. Fetch and job
  // selection are already held by soft_active in that cycle, and the drain
  // waits for the resets to be taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_start_q <= 1'b0;
    end else begin
      soft_start_q <= soft_begin;
    end
  end

  assign soft_start = soft_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_state_q <= SOFT_IDLE;
      soft_count_q <= '0;
    end else begin
      unique case (soft_state_q)
        SOFT_IDLE: begin
          if (soft_begin) begin
            soft_state_q <= SOFT_DRAIN;
          end
        end
        SOFT_DRAIN: begin
          if (drained && !soft_start_q) begin
            soft_state_q <= SOFT_PULSE;
            soft_count_q <= '0;
          end
        end
        SOFT_PULSE: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_PULSE_CYCLES - 1)) begin
            soft_state_q <= SOFT_SETTLE;
            soft_count_q <= '0;
          end
        end
        SOFT_SETTLE: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1)) begin
            soft_state_q <= SOFT_CLEAR;
            soft_count_q <= '0;
          end
        end
        SOFT_CLEAR: begin
          soft_count_q <= soft_count_q + 1'b1;
          if (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1)) begin
            soft_state_q <= SOFT_IDLE;
            soft_count_q <= '0;
          end
        end
        default: begin
          soft_state_q <= SOFT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_pulse_q <= 1'b0;
      soft_clear_q <= 1'b0;
    end else begin
      soft_pulse_q <= (soft_state_q == SOFT_DRAIN && drained && !soft_start_q)
                    || (soft_state_q == SOFT_PULSE
                        && soft_count_q != SOFT_COUNT_W'(SOFT_PULSE_CYCLES - 1));
      soft_clear_q <= (soft_state_q == SOFT_SETTLE)
                    && (soft_count_q == SOFT_COUNT_W'(SOFT_SETTLE_CYCLES - 1));
    end
  end

  assign fe_soft_reset    = soft_pulse_q;
  assign local_reset_in_n = rst_n && !soft_clear_q;

  rh_reset_sync u_local_reset_sync (
      .clk      (clk),
      .rst_n_in (local_reset_in_n),
      .rst_n_out(local_rst_n)
  );

endmodule
