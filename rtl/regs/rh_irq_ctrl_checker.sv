// Protocol checks bound into rh_irq_ctrl.
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_irq_ctrl_checker
  import rh_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 unit_rst_n,
    input logic                 irq_wr_line_valid,
    input logic                 wr_irq_line_ready,
    input wr_line_t             irq_wr_line,
    input logic                 wr_irq_ack_valid,
    input wr_ack_t              wr_irq_ack,
    input logic [NUM_RINGS-1:0] msi_launch,
    input logic [NUM_RINGS-1:0] msi_eligible,
    input logic [NUM_RINGS-1:0] ring_reset_active,
    input logic [NUM_RINGS-1:0] msi_bad_ack
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A held line leaves untaken only in a cycle of its ring's reset
  property p_line_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen || !unit_rst_n)
    irq_wr_line_valid && !wr_irq_line_ready |=>
        $stable(irq_wr_line) && (irq_wr_line_valid || ring_reset_active[irq_wr_line.ring]);
  endproperty
  a_line_held :
  assert property (p_line_held)
  else $error("MSI line changed, or dropped outside a reset of its ring, before it was taken");

  property p_line_not_reset;
    @(posedge clk) disable iff (!rst_n || !reset_seen || !unit_rst_n)
    irq_wr_line_valid |-> !ring_reset_active[irq_wr_line.ring];
  endproperty
  a_line_not_reset :
  assert property (p_line_not_reset)
  else $error("MSI line presented while the reset of its ring is in progress");

  // MSIs taken by the write engine, and those a reset of their ring has overtaken
  logic [NUM_RINGS-1:0] taken_q;
  logic [NUM_RINGS-1:0] overtaken_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !unit_rst_n) begin
      taken_q     <= '0;
      overtaken_q <= '0;
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (wr_irq_ack_valid && wr_irq_ack.kind == WR_KIND_MSI &&
            wr_irq_ack.ring == ring_t'(ring)) begin
          taken_q[ring]     <= 1'b0;
          overtaken_q[ring] <= 1'b0;
        end else if (irq_wr_line_valid && wr_irq_line_ready &&
                     irq_wr_line.ring == ring_t'(ring)) begin
          taken_q[ring] <= 1'b1;
        end else if (taken_q[ring] && ring_reset_active[ring]) begin
          overtaken_q[ring] <= 1'b1;
        end
      end
    end
  end

  property p_no_flag_after_reset;
    @(posedge clk) disable iff (!rst_n || !reset_seen || !unit_rst_n)
    (msi_bad_ack & overtaken_q) == '0;
  endproperty
  a_no_flag_after_reset :
  assert property (p_no_flag_after_reset)
  else $error("error response of an MSI taken before its ring's reset raised a flag");

  property p_one_launch;
    @(posedge clk) disable iff (!rst_n || !reset_seen || !unit_rst_n)
    $onehot0(msi_launch) && ((msi_launch & ~msi_eligible) == '0);
  endproperty
  a_one_launch :
  assert property (p_one_launch)
  else $error("MSI launched for more than one ring, or for a ring with one in flight");

  property p_line_kind;
    @(posedge clk) disable iff (!rst_n || !reset_seen || !unit_rst_n)
    irq_wr_line_valid |-> irq_wr_line.kind == WR_KIND_MSI && $countones(irq_wr_line.strobe) == 4;
  endproperty
  a_line_kind :
  assert property (p_line_kind)
  else $error("MSI line is not a 4-byte MSI write");

endmodule

bind rh_irq_ctrl rh_irq_ctrl_checker u_checker (.*);

/* verilator coverage_on */
