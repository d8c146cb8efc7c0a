// Work registers and the two-stage adder that sizes and places the recovery regions.
module rh_recovery_arith
  import rh_pkg::*;
  import rh_recovery_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Program control
    input  logic      clear,        // zero every work register
    input  logic      start,
    input  rcv_prog_e program_id,
    output logic      done,

    // Read-only operands
    input logic [           63:0] scratch_address,
    input logic [           63:0] scratch_capacity,
    input logic [           63:0] output0_address,
    input logic [           63:0] output0_capacity,
    input logic [           63:0] rows_reported,
    input logic [ RCV_ROWS_W-1:0] range_start,
    input logic [ RCV_ROWS_W-1:0] range_end,
    input logic [RCV_LEVEL_W-1:0] level,
    input logic                   key1_enable,
    input logic                   inner_join,

    // Results
    output logic [RCV_REGS-1:RCV_FIRST_STORED][63:0] stored,
    output logic                                     scratch_short
);

  localparam logic [63:0] ALIGN_MASK = ~64'(LINE_BYTES - 1);

  // ==========================================================================
  // PROGRAMS
  // ==========================================================================
  function automatic rcv_step_t make_step(input rcv_reg_e dst, input rcv_reg_e a,
                                          input rcv_reg_e b, input rcv_shift_e shift,
                                          input logic key1_only, input logic subtract,
                                          input logic align, input logic last);
    rcv_step_t step;
    step.dst       = dst;
    step.a         = a;
    step.b         = b;
    step.shift     = shift;
    step.key1_only = key1_only;
    step.subtract  = subtract;
    step.align     = align;
    step.last      = last;
    return step;
  endfunction

  // Both sides of a sub-partition are placed the same way in their own region.
  function automatic rcv_step_t side_step(input logic [RCV_STEP_W-1:0] index,
                                          input logic probe_side);
    rcv_reg_e raddr;
    rcv_reg_e rlen;
    rcv_reg_e naddr;
    rcv_reg_e nlen;
    rcv_reg_e record_offset;
    rcv_reg_e null_offset;
    raddr         = probe_side ? R_PRADDR : R_BRADDR;
    rlen          = probe_side ? R_PRLEN : R_BRLEN;
    naddr         = probe_side ? R_PNADDR : R_BNADDR;
    nlen          = probe_side ? R_PNLEN : R_BNLEN;
    record_offset = probe_side ? R_X2 : R_IMM384;
    null_offset   = probe_side ? R_X3 : R_X1;
    unique case (index)
      5'd0:    return make_step(R_A, R_START, R_ZERO, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
      5'd1:    return make_step(R_CNT, R_END, R_A, SH_0, 1'b0, 1'b1, 1'b0, 1'b0);
      5'd2:    return make_step(R_ROFF, R_ZERO, R_A, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
      5'd3:    return make_step(R_ROFF, R_ROFF, R_A, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
      5'd4:    return make_step(rlen, R_ZERO, R_CNT, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
      5'd5:    return make_step(rlen, rlen, R_CNT, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
      5'd6:    return make_step(R_LB, R_BASE_D, record_offset, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
      5'd7:    return make_step(raddr, R_LB, R_ROFF, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
      5'd8:    return make_step(R_LB, R_BASE_D, null_offset, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
      5'd9:    return make_step(naddr, R_LB, R_A, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
      default: return make_step(nlen, R_CNT, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
    endcase
  endfunction

  function automatic rcv_step_t program_step(input rcv_prog_e id,
                                             input logic [RCV_STEP_W-1:0] index);
    rcv_step_t step;
    step = make_step(R_T, R_ZERO, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
    unique case (id)
      PROG_COUNT_BUILD: begin
        step = make_step(R_BCNT, R_BCNT, R_RIN, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
      end
      PROG_COUNT_PROBE: begin
        step = make_step(R_PCNT, R_RIN, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
      end
      PROG_SETUP: begin
        unique case (index)
          5'd0:  step = make_step(R_T, R_BCNT, R_PCNT, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:  step = make_step(R_TS, R_T, R_T, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd2:  step = make_step(R_TS, R_TS, R_T, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
          5'd3:  step = make_step(R_NEED, R_ZERO, R_TS, SH_3, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd4:  step = make_step(R_NEED, R_NEED, R_IMM16K, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd5:  step = make_step(R_SLACK, R_SCAP, R_NEED, SH_0, 1'b0, 1'b1, 1'b0, 1'b0);
          5'd6:  step = make_step(R_BR, R_ZERO, R_BCNT, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd7:  step = make_step(R_BR, R_BR, R_BCNT, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
          5'd8:  step = make_step(R_BR, R_BR, R_IMM63, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd9:  step = make_step(R_BN, R_BCNT, R_IMM63, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd10: step = make_step(R_PR, R_ZERO, R_PCNT, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd11: step = make_step(R_PR, R_PR, R_PCNT, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
          5'd12: step = make_step(R_PR, R_PR, R_IMM63, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd13: step = make_step(R_PN, R_PCNT, R_IMM63, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd14: step = make_step(R_X1, R_BR, R_IMM384, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd15: step = make_step(R_X2, R_X1, R_BN, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd16: step = make_step(R_X3, R_X2, R_PR, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd17: step = make_step(R_U, R_X3, R_PN, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd18: step = make_step(R_BASE1, R_SBASE, R_U, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd19: step = make_step(R_BASE2, R_BASE1, R_U, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd20: step = make_step(R_BASE3, R_BASE2, R_U, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd21: step = make_step(R_SMJB, R_BASE3, R_U, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_SMJC, R_SCAP, R_U, SH_2, 1'b0, 1'b1, 1'b0, 1'b1);
        endcase
      end
      PROG_COPY_PREP: begin
        unique case (index)
          5'd0:    step = make_step(R_A, R_BOFFR, R_ZERO, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd1:    step = make_step(R_LB, R_SBASE, R_IMM384, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd2:    step = make_step(R_BRADDR, R_LB, R_A, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd3:    step = make_step(R_CRCAP, R_BR, R_A, SH_0, 1'b0, 1'b1, 1'b0, 1'b0);
          5'd4:    step = make_step(R_A, R_BOFFN, R_ZERO, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd5:    step = make_step(R_LB, R_SBASE, R_X1, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd6:    step = make_step(R_BNADDR, R_LB, R_A, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_CNCAP, R_BN, R_A, SH_0, 1'b0, 1'b1, 1'b0, 1'b1);
        endcase
      end
      PROG_COPY_ACC: begin
        unique case (index)
          5'd0:    step = make_step(R_BOFFN, R_BOFFN, R_RIN, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:    step = make_step(R_BOFFR, R_BOFFR, R_RIN, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_BOFFR, R_BOFFR, R_RIN, SH_3, 1'b1, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_PCOPY_PREP: begin
        unique case (index)
          5'd0:    step = make_step(R_PRADDR, R_SBASE, R_X2, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_PNADDR, R_SBASE, R_X3, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_SIDE_BUILD: step = side_step(index, 1'b0);
      PROG_SIDE_PROBE: step = side_step(index, 1'b1);
      PROG_SPLIT_BUILD: begin
        unique case (index)
          5'd0:    step = make_step(R_SB0, R_BASE_N, R_IMM384, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:    step = make_step(R_SB1, R_BASE_N, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_SB2, R_BASE_N, R_X1, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_SPLIT_PROBE: begin
        unique case (index)
          5'd0:    step = make_step(R_SB0, R_BASE_N, R_X2, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:    step = make_step(R_SB1, R_BASE_N, R_IMM192, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_SB2, R_BASE_N, R_X3, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_GATHER_BUILD: begin
        unique case (index)
          5'd0:    step = make_step(R_BRADDR, R_SB0, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:    step = make_step(R_BRLEN, R_ZERO, R_RIN, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd2:    step = make_step(R_BRLEN, R_BRLEN, R_RIN, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
          5'd3:    step = make_step(R_BNADDR, R_SB2, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_BNLEN, R_RIN, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_GATHER_PROBE: begin
        unique case (index)
          5'd0:    step = make_step(R_PRADDR, R_SB0, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd1:    step = make_step(R_PRLEN, R_ZERO, R_RIN, SH_4, 1'b0, 1'b0, 1'b0, 1'b0);
          5'd2:    step = make_step(R_PRLEN, R_PRLEN, R_RIN, SH_3, 1'b1, 1'b0, 1'b0, 1'b0);
          5'd3:    step = make_step(R_PNADDR, R_SB2, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_PNLEN, R_RIN, R_ZERO, SH_0, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
      PROG_OUT_PREP: begin
        unique case (index)
          5'd0:    step = make_step(R_OA, R_OUTB, R_ZERO, SH_0, 1'b0, 1'b0, 1'b1, 1'b0);
          5'd1:    step = make_step(R_OADDR, R_O0BASE, R_OA, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_OCAP, R_O0CAP, R_OA, SH_0, 1'b0, 1'b1, 1'b0, 1'b1);
        endcase
      end
      default: begin
        unique case (index)
          5'd0:    step = make_step(R_OUTR, R_OUTR, R_RIN, SH_0, 1'b0, 1'b0, 1'b0, 1'b0);
          default: step = make_step(R_OUTB, R_OUTB, R_RIN, SH_JOIN, 1'b0, 1'b0, 1'b0, 1'b1);
        endcase
      end
    endcase
    return step;
  endfunction

  // ==========================================================================
  // OPERAND READ
  // ==========================================================================
  logic [RCV_REGS-1:RCV_FIRST_STORED][63:0] store_q;

  function automatic logic [63:0] level_base(input logic [RCV_LEVEL_W:0] which,
                                             input logic [63:0] scratch, input logic [63:0] base1,
                                             input logic [63:0] base2, input logic [63:0] base3);
    // The whole copied stream is read only by the depth-1 split, so its
    // region is taken again below depth 3 for the sort-merge gather.
    unique case (which)
      3'd1:    return base1;
      3'd2:    return base2;
      3'd3:    return base3;
      default: return scratch;
    endcase
  endfunction

  function automatic logic [63:0] read_operand(
      input rcv_reg_e index, input logic [63:0] scratch, input logic [63:0] scratch_cap,
      input logic [63:0] out_base, input logic [63:0] out_cap, input logic [63:0] rows,
      input logic [RCV_ROWS_W-1:0] first, input logic [RCV_ROWS_W-1:0] after,
      input logic [RCV_LEVEL_W-1:0] current,
      input logic [RCV_REGS-1:RCV_FIRST_STORED][63:0] values);
    unique case (index)
      R_ZERO:   return '0;
      R_IMM63:  return 64'(LINE_BYTES - 1);
      R_IMM192: return 64'(RCV_TABLE_BYTES);
      R_IMM384: return 64'(RCV_TABLES_BYTES);
      R_IMM16K: return 64'(RCV_SLACK_BYTES);
      R_SBASE:  return scratch;
      R_SCAP:   return scratch_cap;
      R_O0BASE: return out_base;
      R_O0CAP:  return out_cap;
      R_RIN:    return rows;
      R_START:  return 64'(first);
      R_END:    return 64'(after);
      R_BASE_D: begin
        return level_base({1'b0, current}, scratch, values[R_BASE1], values[R_BASE2],
                          values[R_BASE3]);
      end
      R_BASE_N: begin
        return level_base({1'b0, current} + 1'b1, scratch, values[R_BASE1], values[R_BASE2],
                          values[R_BASE3]);
      end
      default:  return values[index];
    endcase
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================
  // Each step reads its operands, adds the low halves, then adds the high
  // halves and writes, so a step always sees the result of the one before.
  typedef enum logic [1:0] {
    PHASE_IDLE = 2'd0,
    PHASE_READ = 2'd1,
    PHASE_LOW  = 2'd2,
    PHASE_HIGH = 2'd3
  } phase_e;

  phase_e                  phase_q;
  rcv_prog_e               program_q;
  logic   [RCV_STEP_W-1:0] index_q;
  rcv_step_t               step;
  rcv_reg_e                dst_q;
  logic                    align_q;
  logic                    last_q;

  assign step = program_step(program_q, index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= PHASE_IDLE;
      program_q <= PROG_COUNT_BUILD;
      index_q   <= '0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (start) begin
            program_q <= program_id;
            index_q   <= '0;
            phase_q   <= PHASE_READ;
          end
        end
        PHASE_READ: phase_q <= PHASE_LOW;
        PHASE_LOW:  phase_q <= PHASE_HIGH;
        default: begin
          if (last_q) begin
            phase_q <= PHASE_IDLE;
          end else begin
            index_q <= index_q + 1'b1;
            phase_q <= PHASE_READ;
          end
        end
      endcase
    end
  end

  assign done = (phase_q == PHASE_HIGH) && last_q;

  // ==========================================================================
  // ADDER
  // ==========================================================================
  logic [63:0] operand_a;
  logic [63:0] operand_b;
  logic [63:0] shifted_b;
  logic [63:0] operand_a_q;
  logic [63:0] operand_b_q;
  logic        carry_in_q;
  logic [RCV_HALF_W:0] low_q;
  logic [RCV_HALF_W:0] high;
  logic [63:0] result;

  always_comb begin
    operand_a = read_operand(step.a, scratch_address, scratch_capacity, output0_address,
                             output0_capacity, rows_reported, range_start, range_end, level,
                             store_q);
    operand_b = read_operand(step.b, scratch_address, scratch_capacity, output0_address,
                             output0_capacity, rows_reported, range_start, range_end, level,
                             store_q);
    unique case (step.shift)
      SH_2:    shifted_b = operand_b << 2;
      SH_3:    shifted_b = operand_b << 3;
      SH_4:    shifted_b = operand_b << 4;
      SH_JOIN: shifted_b = inner_join ? (operand_b << 4) : (operand_b << 3);
      default: shifted_b = operand_b;
    endcase
    if (step.key1_only && !key1_enable) begin
      shifted_b = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_READ) begin
      dst_q       <= step.dst;
      align_q     <= step.align;
      last_q      <= step.last;
      operand_a_q <= operand_a;
      operand_b_q <= step.subtract ? ~shifted_b : shifted_b;
      carry_in_q  <= step.subtract;
    end
    if (phase_q == PHASE_LOW) begin
      low_q <= {1'b0, operand_a_q[RCV_HALF_W-1:0]} + {1'b0, operand_b_q[RCV_HALF_W-1:0]}
             + (RCV_HALF_W + 1)'(carry_in_q);
    end
  end

  assign high = {1'b0, operand_a_q[63:RCV_HALF_W]} + {1'b0, operand_b_q[63:RCV_HALF_W]}
              + (RCV_HALF_W + 1)'(low_q[RCV_HALF_W]);
  assign result = align_q ? ({high[RCV_HALF_W-1:0], low_q[RCV_HALF_W-1:0]} & ALIGN_MASK)
                               : {high[RCV_HALF_W-1:0], low_q[RCV_HALF_W-1:0]};

  // ==========================================================================
  // REGISTERS
  // ==========================================================================
  logic short_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_q <= '0;
      short_q <= 1'b0;
    end else if (clear) begin
      store_q <= '0;
      short_q <= 1'b0;
    end else if (phase_q == PHASE_HIGH) begin
      store_q[dst_q] <= result;
      if (dst_q == R_SLACK) begin
        // A subtract without carry out borrowed, so the need exceeds the capacity.
        short_q <= !high[RCV_HALF_W];
      end
    end
  end

  assign stored = store_q;
  assign scratch_short = short_q || (store_q[R_T][63:RCV_ROWS_W] != '0);

endmodule
