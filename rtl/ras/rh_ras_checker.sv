// RAS register invariants, bound to rh_ras.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_ras_checker #(
    parameter int unsigned NUM_MEMORIES = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input rh_pkg::ras_status_t                    status,
    input logic                                   irq_ras,
    input logic                [             1:0] irq_enable,
    input logic                [             1:0] clear_irq,
    input logic                                   clear_log,
    input logic                                   clear_counters,
    input rh_pkg::ras_inject_t [NUM_MEMORIES-1:0] armed_q,
    input rh_pkg::ras_inject_t [NUM_MEMORIES-1:0] inject_arm,
    input logic                [NUM_MEMORIES-1:0] inject_taken
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_ras == $past(
      |(status.irq_status & irq_enable)
  ))
  else $error("ras: irq_ras disagrees with the status and enable of the cycle before");

  a_irq_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (status.irq_status != '0) && (clear_irq == '0) |=> (status.irq_status & $past(
      status.irq_status
  )) == $past(
      status.irq_status
  ))
  else $error("ras: an interrupt status bit cleared without a clear");

  // LOG
  a_overrun_needs_log :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) status.log_overrun |-> status.log_valid)
  else $error("ras: overrun set with an empty log");

  a_log_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) status.log_valid && !clear_log |=> $stable(
      {status.log_valid, status.log_kind, status.log_unit, status.log_memory, status.log_address}
  ))
  else $error("ras: the logged error changed without a clear");

  // COUNTERS
  a_counters_never_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !clear_counters |=> (status.corrected_count >= $past(
      status.corrected_count
  )) && (status.uncorrected_count >= $past(
      status.uncorrected_count
  )))
  else $error("ras: a counter fell without a clear");

  // INJECTION
  for (genvar memory = 0; memory < NUM_MEMORIES; memory++) begin : g_inject
    a_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(armed_q[memory].single_bit && armed_q[memory].double_bit)
        && !(inject_arm[memory].single_bit && inject_arm[memory].double_bit))
    else $error("ras: memory %0d armed for single and double at once", memory);

    a_arm_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (inject_arm[memory] != '0) |-> (armed_q[memory] == inject_arm[memory]))
    else $error("ras: memory %0d sent an arm that its armed state does not hold", memory);

    a_held_until_taken :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (armed_q[memory] != '0) && !inject_taken[memory] |=> armed_q[memory] != '0)
    else $error("ras: memory %0d lost its armed injection before taking it", memory);
  end

endmodule

bind rh_ras rh_ras_checker #(
    .NUM_MEMORIES(NUM_MEMORIES)
) u_ras_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .status        (status),
    .irq_ras       (irq_ras),
    .irq_enable    (irq_enable),
    .clear_irq     (clear_irq),
    .clear_log     (clear_log),
    .clear_counters(clear_counters),
    .armed_q       (armed_q),
    .inject_arm    (inject_arm),
    .inject_taken  (inject_taken)
);

/* verilator coverage_on */
