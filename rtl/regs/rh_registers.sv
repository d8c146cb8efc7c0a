// AXI4-Lite register file of the engine.
module rh_registers
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Configuration and pulses
    output ring_cfg_t   [NUM_RINGS-1:0]                reg_fe_ring_cfg,
    output global_cfg_t                                reg_fe_global_cfg,
    output ras_cfg_t                                   reg_ras_cfg,
    output logic        [NUM_RINGS-1:0]                reg_fe_doorbell,
    output logic        [NUM_RINGS-1:0]                reg_fe_abort,
    output logic        [NUM_RINGS-1:0]                reg_fe_ring_reset,
    output logic                                       reg_fe_soft_reset,
    output logic                                       reg_wr_hold,  // soft reset answered or running
    output logic                                       reg_soft_answered,
    output logic        [NUM_RINGS-1:0][IRQ_FLAGS-1:0] reg_irq_clear,
    output logic        [NUM_RINGS-1:0]                reg_irq_write,
    output logic                                       reg_ras_clear,
    output logic        [          1:0]                reg_ras_irq_clear,
    output logic                                       reg_ras_inject_single,
    output logic                                       reg_ras_inject_double,
    output logic        [          1:0]                reg_ras_irq_mask,

    // Status
    input ring_status_t   [NUM_RINGS-1:0]                fe_reg_ring_status,
    input global_status_t                                fe_reg_global_status,
    input logic           [NUM_RINGS-1:0][IRQ_FLAGS-1:0] irq_reg_flags,
    input logic           [NUM_RINGS-1:0]                irq_ring,
    input logic                                          irq_ras,
    input ras_status_t                                   ras_reg_status,
    input logic           [          1:0]                ras_reg_inject_armed
);

  // ==========================================================================
  // ADDRESS MAP
  // ==========================================================================
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned RING_OFFSET_W = 5;  // word offset inside a ring block
  localparam int unsigned RING_WORDS = 1 << RING_OFFSET_W;
  localparam int unsigned MAX_WEIGHT = 16;

  localparam logic [31:0] ID_VALUE = 32'h5248_0100;
  localparam logic [31:0] CAPABILITIES_VALUE = {8'd5, 8'd16, 8'h7E, 4'h0, 4'(NUM_RINGS - 1)};

  typedef enum logic [WORD_ADDR_W-1:0] {
    GLOBAL_ID           = WORD_ADDR_W'('h0000 >> 2),
    GLOBAL_CAPABILITIES = WORD_ADDR_W'('h0004 >> 2),
    GLOBAL_CONTROL      = WORD_ADDR_W'('h0008 >> 2),
    GLOBAL_STATUS       = WORD_ADDR_W'('h000C >> 2),
    GLOBAL_IRQ_SUMMARY  = WORD_ADDR_W'('h0010 >> 2),
    RAS_STATUS          = WORD_ADDR_W'('h0100 >> 2),
    RAS_LOG_ADDRESS     = WORD_ADDR_W'('h0104 >> 2),
    RAS_CORRECTED       = WORD_ADDR_W'('h0108 >> 2),
    RAS_UNCORRECTED     = WORD_ADDR_W'('h010C >> 2),
    RAS_CLEAR           = WORD_ADDR_W'('h0110 >> 2),
    RAS_IRQ_STATUS      = WORD_ADDR_W'('h0114 >> 2),
    RAS_IRQ_MASK        = WORD_ADDR_W'('h0118 >> 2),
    RAS_SCRUB_CONTROL   = WORD_ADDR_W'('h011C >> 2),
    RAS_INJECT          = WORD_ADDR_W'('h0120 >> 2)
  } global_word_e;

  typedef enum logic [RING_OFFSET_W-1:0] {
    RING_BASE_LO       = RING_OFFSET_W'('h00 >> 2),
    RING_BASE_HI       = RING_OFFSET_W'('h04 >> 2),
    RING_COUNT         = RING_OFFSET_W'('h08 >> 2),
    RING_MODE          = RING_OFFSET_W'('h0C >> 2),
    RING_CONTROL       = RING_OFFSET_W'('h10 >> 2),
    RING_DOORBELL      = RING_OFFSET_W'('h14 >> 2),
    RING_STATUS        = RING_OFFSET_W'('h18 >> 2),
    RING_HEAD          = RING_OFFSET_W'('h1C >> 2),
    RING_ERROR_ADDR_LO = RING_OFFSET_W'('h20 >> 2),
    RING_ERROR_ADDR_HI = RING_OFFSET_W'('h24 >> 2),
    RING_JOBS_DONE     = RING_OFFSET_W'('h28 >> 2),
    RING_IRQ_STATUS    = RING_OFFSET_W'('h2C >> 2),
    RING_IRQ_MASK      = RING_OFFSET_W'('h30 >> 2),
    RING_COALESCE      = RING_OFFSET_W'('h34 >> 2),
    RING_WATCHDOG      = RING_OFFSET_W'('h38 >> 2),
    RING_MSI_ADDR_LO   = RING_OFFSET_W'('h3C >> 2),
    RING_MSI_ADDR_HI   = RING_OFFSET_W'('h40 >> 2),
    RING_MSI_DATA      = RING_OFFSET_W'('h44 >> 2),
    RING_MSI_CONTROL   = RING_OFFSET_W'('h48 >> 2),
    RING_NEXT_ADDR_LO  = RING_OFFSET_W'('h4C >> 2),
    RING_NEXT_ADDR_HI  = RING_OFFSET_W'('h50 >> 2)
  } ring_word_e;

  // Ring blocks sit at 0x1000 + 0x80 * r
  localparam int unsigned RING_INDEX_LSB = RING_OFFSET_W;
  localparam int unsigned RING_SPACE_LSB = RING_INDEX_LSB + RING_W;
  localparam logic [WORD_ADDR_W-RING_SPACE_LSB-1:0] RING_SPACE =
      (WORD_ADDR_W - RING_SPACE_LSB)'('h1000 >> (RING_SPACE_LSB + 2));

  function automatic logic ring_word_mapped(input logic [RING_OFFSET_W-1:0] offset);
    return offset <= RING_NEXT_ADDR_HI;
  endfunction

  function automatic logic global_word_mapped(input logic [WORD_ADDR_W-1:0] word);
    case (word)
      GLOBAL_ID, GLOBAL_CAPABILITIES, GLOBAL_CONTROL, GLOBAL_STATUS, GLOBAL_IRQ_SUMMARY,
      RAS_STATUS, RAS_LOG_ADDRESS, RAS_CORRECTED, RAS_UNCORRECTED, RAS_CLEAR,
      RAS_IRQ_STATUS, RAS_IRQ_MASK, RAS_SCRUB_CONTROL, RAS_INJECT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // RESET RELEASE
  // ==========================================================================
  // The port stays closed for the first cycle after reset, so this flop only
  // sets on the first clock edge after rst_n is released.
  logic port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // ==========================================================================
  // WRITE CHANNELS
  // ==========================================================================
  logic                   write_address_held_q;
  logic [ WORD_ADDR_W-1:0] write_word_q;
  logic                   write_data_held_q;
  logic [AXIL_DATA_W-1:0] write_data_q;
  logic [            3:0] write_strobe_q;
  logic                   write_commit;
  logic                   write_mapped;
  logic [AXIL_DATA_W-1:0] write_bit_enable;
  logic [AXIL_DATA_W-1:0] write_ones;

  assign s_axil_awready = port_open_q && !write_address_held_q;
  assign s_axil_wready  = port_open_q && !write_data_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_held_q <= 1'b0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      write_address_held_q <= 1'b1;
    end else if (write_commit) begin
      write_address_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_word_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_data_held_q <= 1'b0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      write_data_held_q <= 1'b1;
    end else if (write_commit) begin
      write_data_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  // A write commits once both halves are held and the previous response has gone
  assign write_commit = write_address_held_q && write_data_held_q && !s_axil_bvalid;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      write_bit_enable[lane*8+:8] = {8{write_strobe_q[lane]}};
    end
  end

  assign write_ones = write_data_q & write_bit_enable;

  // Merges the strobed bytes of the held write into a stored value.
  function automatic logic [31:0] merge(input logic [31:0] stored, input logic [31:0] enable,
                                        input logic [31:0] data);
    return (stored & ~enable) | (data & enable);
  endfunction

  // Protection is ignored, and the byte address bits below a word are not decoded
  // because the strobes select the bytes.
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0],
                           write_ones[31:9], write_ones[7:3]};

  // ==========================================================================
  // WRITE DECODE
  // ==========================================================================
  logic                           global_hit;
  logic                           ring_hit;
  ring_t                          ring_index;
  logic [      RING_OFFSET_W-1:0] ring_offset;
  logic [          NUM_RINGS-1:0] ring_write;  // a commit to that ring's block, not ignored
  logic [          NUM_RINGS-1:0] ring_blocked;
  logic [NUM_RINGS-1:0][RING_WORDS-1:0][31:0] ring_read_word;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_blocked
    assign ring_blocked[ring] = fe_reg_ring_status[ring].reset_busy;
  end

  assign ring_index  = write_word_q[RING_SPACE_LSB-1:RING_INDEX_LSB];
  assign ring_offset = write_word_q[RING_OFFSET_W-1:0];
  assign ring_hit    = write_word_q[WORD_ADDR_W-1:RING_SPACE_LSB] == RING_SPACE &&
      ring_word_mapped(ring_offset);
  assign global_hit  = global_word_mapped(write_word_q);
  assign write_mapped = ring_hit || global_hit;

  always_comb begin
    ring_write = '0;
    if (write_commit && ring_hit && !ring_blocked[ring_index]) begin
      ring_write[ring_index] = 1'b1;
    end
  end

  // ==========================================================================
  // WRITE RESPONSE
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= AXI_RESP_OKAY;
    end else if (write_commit) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // ==========================================================================
  // GLOBAL AND RAS REGISTERS
  // ==========================================================================
  logic global_write;

  assign global_write = write_commit && global_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_fe_global_cfg <= '0;
    end else if (global_write && write_word_q == GLOBAL_CONTROL && write_strobe_q[0]) begin
      reg_fe_global_cfg.enable  <= write_data_q[0];
      reg_fe_global_cfg.quiesce <= write_data_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ras_irq_mask <= '0;
    end else if (global_write && write_word_q == RAS_IRQ_MASK && write_strobe_q[0]) begin
      reg_ras_irq_mask <= write_data_q[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ras_cfg <= '0;
    end else if (global_write) begin
      if (write_word_q == RAS_SCRUB_CONTROL) begin
        if (write_strobe_q[0]) begin
          reg_ras_cfg.scrub_enable <= write_data_q[0];
        end
        if (write_strobe_q[2]) begin
          reg_ras_cfg.scrub_interval[7:0] <= write_data_q[23:16];
        end
        if (write_strobe_q[3]) begin
          reg_ras_cfg.scrub_interval[15:8] <= write_data_q[31:24];
        end
      end
      if (write_word_q == RAS_INJECT && write_strobe_q[0]) begin
        reg_ras_cfg.inject_memory <= mem_e'(write_data_q[7:4]);
      end
    end
  end

  // Global pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_fe_soft_reset     <= 1'b0;
      reg_ras_clear         <= 1'b0;
      reg_ras_irq_clear     <= '0;
      reg_ras_inject_single <= 1'b0;
      reg_ras_inject_double <= 1'b0;
    end else begin
      reg_fe_soft_reset     <= global_write && write_word_q == GLOBAL_CONTROL && write_ones[8];
      reg_ras_clear         <= global_write && write_word_q == RAS_CLEAR && write_ones[0];
      reg_ras_irq_clear     <= (global_write && write_word_q == RAS_IRQ_STATUS) ?
          write_ones[1:0] : 2'b00;
      reg_ras_inject_single <= global_write && write_word_q == RAS_INJECT && write_ones[0];
      reg_ras_inject_double <= global_write && write_word_q == RAS_INJECT && write_ones[1];
    end
  end

  // The write engine stops issuing from the cycle in which the CONTROL write
  // is answered, ahead of the aborts of the soft reset sequence. The hold
  // comes from a flop of its own, so that it reaches the write engine through
  // no logic, and it ends a cycle after the front end's soft reset does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_hold <= 1'b0;
    end else begin
      reg_wr_hold <= (global_write && write_word_q == GLOBAL_CONTROL && write_ones[8])
                   || (reg_wr_hold
                       && (reg_fe_soft_reset || fe_reg_global_status.soft_reset_busy));
    end
  end

  // The hold starts when the response is first presented, which may be before
  // the answer. Status and MSI responses are taken as before the soft reset
  // until the cycle after the B handshake.
  logic soft_response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_response_q <= 1'b0;
    end else if (write_commit) begin
      soft_response_q <= global_write && write_word_q == GLOBAL_CONTROL && write_ones[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_soft_answered <= 1'b0;
    end else begin
      reg_soft_answered <= (s_axil_bvalid && s_axil_bready && soft_response_q)
                         || (reg_soft_answered && reg_wr_hold);
    end
  end

  // ==========================================================================
  // RING REGISTERS
  // ==========================================================================
  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    logic [31:0] base_lo_q;
    logic [15:0] base_hi_q;
    logic [15:0] count_q;
    logic [31:0] mode_q;
    logic        enable_q;
    logic [ 1:0] irq_mask_q;
    logic [ 7:0] coalesce_q;
    logic [31:0] watchdog_q;
    logic [31:0] msi_address_lo_q;
    logic [15:0] msi_address_hi_q;
    logic [31:0] msi_data_q;
    logic        msi_enable_q;
    logic        write_this;

    assign write_this = ring_write[ring];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base_lo_q        <= '0;
        base_hi_q        <= '0;
        count_q          <= '0;
        mode_q           <= '0;
        enable_q         <= 1'b0;
        irq_mask_q       <= '0;
        coalesce_q       <= '0;
        watchdog_q       <= '0;
        msi_address_lo_q <= '0;
        msi_address_hi_q <= '0;
        msi_data_q       <= '0;
        msi_enable_q     <= 1'b0;
      end else if (write_this) begin
        case (ring_offset)
          RING_BASE_LO: begin
            base_lo_q <= merge(base_lo_q, write_bit_enable, write_data_q) & 32'hFFFF_FFC0;
          end
          RING_BASE_HI: begin
            base_hi_q <= 16'(merge({16'h0, base_hi_q}, write_bit_enable, write_data_q));
          end
          RING_COUNT: begin
            count_q <= 16'(merge({16'h0, count_q}, write_bit_enable, write_data_q));
          end
          RING_MODE: begin
            mode_q <= merge(mode_q, write_bit_enable, write_data_q) & 32'h0000_1F01;
          end
          RING_CONTROL: begin
            // A ring reset clears ENABLE, so the ring cannot fetch descriptors
            // that software has not yet reclaimed and run them a second time.
            if (write_ones[2]) begin
              enable_q <= 1'b0;
            end else if (write_strobe_q[0]) begin
              enable_q <= write_data_q[0];
            end
          end
          RING_IRQ_MASK: begin
            if (write_strobe_q[0]) begin
              irq_mask_q <= write_data_q[1:0];
            end
          end
          RING_COALESCE: begin
            if (write_strobe_q[0]) begin
              coalesce_q <= write_data_q[7:0];
            end
          end
          RING_WATCHDOG: begin
            watchdog_q <= merge(watchdog_q, write_bit_enable, write_data_q);
          end
          RING_MSI_ADDR_LO: begin
            msi_address_lo_q <= merge(msi_address_lo_q, write_bit_enable, write_data_q) &
                32'hFFFF_FFFC;
          end
          RING_MSI_ADDR_HI: begin
            msi_address_hi_q <= 16'(merge({16'h0, msi_address_hi_q}, write_bit_enable,
                                          write_data_q));
          end
          RING_MSI_DATA: begin
            msi_data_q <= merge(msi_data_q, write_bit_enable, write_data_q);
          end
          RING_MSI_CONTROL: begin
            if (write_strobe_q[0]) begin
              msi_enable_q <= write_data_q[0];
            end
          end
          default: begin
          end
        endcase
      end
    end

    // Ring pulses
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_fe_doorbell[ring]   <= 1'b0;
        reg_fe_abort[ring]      <= 1'b0;
        reg_fe_ring_reset[ring] <= 1'b0;
        reg_irq_clear[ring]     <= '0;
        reg_irq_write[ring]     <= 1'b0;
      end else begin
        reg_fe_doorbell[ring]   <= write_this && ring_offset == RING_DOORBELL;
        reg_fe_abort[ring]      <= write_this && ring_offset == RING_CONTROL && write_ones[1];
        reg_fe_ring_reset[ring] <= write_this && ring_offset == RING_CONTROL && write_ones[2];
        reg_irq_clear[ring]     <= (write_this && ring_offset == RING_IRQ_STATUS) ?
            write_ones[IRQ_FLAGS-1:0] : '0;
        reg_irq_write[ring]     <= write_this && ring_offset == RING_IRQ_STATUS;
      end
    end

    // Configuration seen by the front end and the interrupt controller, with
    // COUNT and WEIGHT already brought into range.
    always_comb begin
      reg_fe_ring_cfg[ring].base           = {base_hi_q, base_lo_q};
      reg_fe_ring_cfg[ring].count          = (count_q == '0) ? RING_INDEX_W'(1) : count_q;
      reg_fe_ring_cfg[ring].chain          = mode_q[0];
      if (mode_q[12:8] == '0) begin
        reg_fe_ring_cfg[ring].weight = WEIGHT_W'(1);
      end else if (mode_q[12:8] > WEIGHT_W'(MAX_WEIGHT)) begin
        reg_fe_ring_cfg[ring].weight = WEIGHT_W'(MAX_WEIGHT);
      end else begin
        reg_fe_ring_cfg[ring].weight = mode_q[12:8];
      end
      reg_fe_ring_cfg[ring].enable         = enable_q;
      reg_fe_ring_cfg[ring].irq_mask       = irq_mask_q;
      reg_fe_ring_cfg[ring].coalesce_count = coalesce_q;
      reg_fe_ring_cfg[ring].watchdog       = watchdog_q;
      reg_fe_ring_cfg[ring].msi_enable     = msi_enable_q;
      reg_fe_ring_cfg[ring].msi_address    = {msi_address_hi_q, msi_address_lo_q};
      reg_fe_ring_cfg[ring].msi_data       = msi_data_q;
    end

    // Readback of the stored values, not the clamped ones
    logic [RING_WORDS-1:0][31:0] read_word;

    always_comb begin
      read_word = '0;
      read_word[RING_BASE_LO]       = base_lo_q;
      read_word[RING_BASE_HI]       = {16'h0, base_hi_q};
      read_word[RING_COUNT]         = {16'h0, count_q};
      read_word[RING_MODE]          = mode_q;
      read_word[RING_CONTROL]       = {31'h0, enable_q};
      read_word[RING_STATUS]        = {
        27'h0,
        fe_reg_ring_status[ring].holds_table,
        fe_reg_ring_status[ring].running,
        fe_reg_ring_status[ring].stopped,
        fe_reg_ring_status[ring].fetch_stalled,
        fe_reg_ring_status[ring].reset_busy
      };
      read_word[RING_HEAD]          = {16'h0, fe_reg_ring_status[ring].head};
      read_word[RING_ERROR_ADDR_LO] = fe_reg_ring_status[ring].error_address[31:0];
      read_word[RING_ERROR_ADDR_HI] = {16'h0, fe_reg_ring_status[ring].error_address[47:32]};
      read_word[RING_JOBS_DONE]     = fe_reg_ring_status[ring].jobs_done;
      read_word[RING_IRQ_STATUS]    = {30'h0, irq_reg_flags[ring]};
      read_word[RING_IRQ_MASK]      = {30'h0, irq_mask_q};
      read_word[RING_COALESCE]      = {24'h0, coalesce_q};
      read_word[RING_WATCHDOG]      = watchdog_q;
      read_word[RING_MSI_ADDR_LO]   = msi_address_lo_q;
      read_word[RING_MSI_ADDR_HI]   = {16'h0, msi_address_hi_q};
      read_word[RING_MSI_DATA]      = msi_data_q;
      read_word[RING_MSI_CONTROL]   = {31'h0, msi_enable_q};
      read_word[RING_NEXT_ADDR_LO]  = fe_reg_ring_status[ring].next_address[31:0];
      read_word[RING_NEXT_ADDR_HI]  = {16'h0, fe_reg_ring_status[ring].next_address[47:32]};
    end

    assign ring_read_word[ring] = read_word;
  end

  // ==========================================================================
  // READ CHANNEL
  // ==========================================================================
  logic                   read_pending_q;
  logic [ WORD_ADDR_W-1:0] read_word_q;
  logic [AXIL_DATA_W-1:0] read_value;
  logic                   read_mapped;

  assign s_axil_arready = port_open_q && !read_pending_q && !s_axil_rvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= s_axil_arvalid && s_axil_arready;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_word_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  always_comb begin
    read_mapped = 1'b1;
    read_value  = '0;
    if (read_word_q[WORD_ADDR_W-1:RING_SPACE_LSB] == RING_SPACE) begin
      read_mapped = ring_word_mapped(read_word_q[RING_OFFSET_W-1:0]);
      read_value  = ring_read_word[read_word_q[RING_SPACE_LSB-1:RING_INDEX_LSB]]
          [read_word_q[RING_OFFSET_W-1:0]];
    end else begin
      case (read_word_q)
        GLOBAL_ID:           read_value = ID_VALUE;
        GLOBAL_CAPABILITIES: read_value = CAPABILITIES_VALUE;
        GLOBAL_CONTROL: begin
          read_value = {30'h0, reg_fe_global_cfg.quiesce, reg_fe_global_cfg.enable};
        end
        GLOBAL_STATUS: begin
          read_value = {
            23'h0,
            fe_reg_global_status.table_recovery,
            fe_reg_global_status.table_invalid,
            fe_reg_global_status.table_owner,
            fe_reg_global_status.table_held,
            fe_reg_global_status.idle,
            fe_reg_global_status.quiesced,
            fe_reg_global_status.soft_reset_busy
          };
        end
        GLOBAL_IRQ_SUMMARY:  read_value = {23'h0, irq_ras, irq_ring};
        RAS_STATUS: begin
          read_value = {
            20'h0,
            ras_reg_status.log_memory,
            ras_reg_status.log_unit,
            ras_reg_status.log_kind,
            ras_reg_status.log_overrun,
            ras_reg_status.log_valid
          };
        end
        RAS_LOG_ADDRESS:     read_value = {8'h0, ras_reg_status.log_address};
        RAS_CORRECTED:       read_value = ras_reg_status.corrected_count;
        RAS_UNCORRECTED:     read_value = ras_reg_status.uncorrected_count;
        RAS_CLEAR:           read_value = '0;
        RAS_IRQ_STATUS:      read_value = {30'h0, ras_reg_status.irq_status};
        RAS_IRQ_MASK:        read_value = {30'h0, reg_ras_irq_mask};
        RAS_SCRUB_CONTROL: begin
          read_value = {reg_ras_cfg.scrub_interval, 15'h0, reg_ras_cfg.scrub_enable};
        end
        RAS_INJECT: begin
          read_value = {24'h0, reg_ras_cfg.inject_memory, 2'b00, ras_reg_inject_armed};
        end
        default:             read_mapped = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= AXI_RESP_OKAY;
    end else if (read_pending_q) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= read_mapped ? read_value : '0;
      s_axil_rresp  <= read_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
