// Protocol checks bound into rh_registers.
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_registers_checker
  import rh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic                   port_open_q
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  property p_b_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp);
  endproperty
  a_b_held :
  assert property (p_b_held)
  else $error("B changed or dropped before it was taken");

  property p_r_held;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp});
  endproperty
  a_r_held :
  assert property (p_r_held)
  else $error("R changed or dropped before it was taken");

  property p_closed_after_reset;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    !port_open_q |-> !s_axil_awready && !s_axil_wready && !s_axil_arready;
  endproperty
  a_closed_after_reset :
  assert property (p_closed_after_reset)
  else $error("register port ready in the first cycle after reset");

  property p_error_reads_zero;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axil_rvalid && s_axil_rresp == AXI_RESP_SLVERR |-> s_axil_rdata == '0;
  endproperty
  a_error_reads_zero :
  assert property (p_error_reads_zero)
  else $error("SLVERR read returned data");

endmodule

bind rh_registers rh_registers_checker u_checker (.*);

/* verilator coverage_on */
