module tb;
  import rh_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic                                          s_axil_awvalid;
  logic                                          s_axil_awready;
  logic           [AXIL_ADDR_W-1:0]              s_axil_awaddr;
  logic           [2:0]                          s_axil_awprot;
  logic                                          s_axil_wvalid;
  logic                                          s_axil_wready;
  logic           [31:0]                         s_axil_wdata;
  logic           [3:0]                          s_axil_wstrb;
  logic                                          s_axil_bvalid;
  logic                                          s_axil_bready;
  logic           [1:0]                          s_axil_bresp;
  logic                                          s_axil_arvalid;
  logic                                          s_axil_arready;
  logic           [AXIL_ADDR_W-1:0]              s_axil_araddr;
  logic           [2:0]                          s_axil_arprot;
  logic                                          s_axil_rvalid;
  logic                                          s_axil_rready;
  logic           [31:0]                         s_axil_rdata;
  logic           [1:0]                          s_axil_rresp;
  ring_cfg_t      [NUM_RINGS-1:0]                reg_fe_ring_cfg;
  global_cfg_t                                   reg_fe_global_cfg;
  ras_cfg_t                                      reg_ras_cfg;
  logic           [NUM_RINGS-1:0]                reg_fe_doorbell;
  logic           [NUM_RINGS-1:0]                reg_fe_abort;
  logic           [NUM_RINGS-1:0]                reg_fe_ring_reset;
  logic                                          reg_fe_soft_reset;
  logic                                          reg_wr_hold;
  logic                                          reg_soft_answered;
  logic           [NUM_RINGS-1:0][IRQ_FLAGS-1:0] reg_irq_clear;
  logic           [NUM_RINGS-1:0]                reg_irq_write;
  logic                                          reg_ras_clear;
  logic           [1:0]                          reg_ras_irq_clear;
  logic                                          reg_ras_inject_single;
  logic                                          reg_ras_inject_double;
  logic           [1:0]                          reg_ras_irq_mask;
  ring_status_t   [NUM_RINGS-1:0]                fe_reg_ring_status;
  global_status_t                                fe_reg_global_status;
  logic           [NUM_RINGS-1:0][IRQ_FLAGS-1:0] irq_reg_flags;
  logic           [NUM_RINGS-1:0]                irq_ring;
  logic                                          irq_ras;
  ras_status_t                                   ras_reg_status;
  logic           [1:0]                          ras_reg_inject_armed;

  rh_registers u_dut (.*);

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================
  typedef enum {
    RW,
    RO,
    WO,
    W1C,
    W1S
  } access_e;

  typedef struct {
    int unsigned offset;
    access_e     access;
    logic [31:0] mask;  // bits that hold a written value
    string       name;
  } register_t;

  register_t global_map [$];
  register_t ring_map [$];

  initial begin
    global_map = '{
        '{'h0000, RO, 32'h0, "ID"},
        '{'h0004, RO, 32'h0, "CAPABILITIES"},
        '{'h0008, RW, 32'h0000_0003, "CONTROL"},
        '{'h000C, RO, 32'h0, "STATUS"},
        '{'h0010, RO, 32'h0, "IRQ_SUMMARY"},
        '{'h0100, RO, 32'h0, "RAS_STATUS"},
        '{'h0104, RO, 32'h0, "RAS_LOG_ADDRESS"},
        '{'h0108, RO, 32'h0, "RAS_CORRECTED"},
        '{'h010C, RO, 32'h0, "RAS_UNCORRECTED"},
        '{'h0110, W1S, 32'h0, "RAS_CLEAR"},
        '{'h0114, W1C, 32'h0, "RAS_IRQ_STATUS"},
        '{'h0118, RW, 32'h0000_0003, "RAS_IRQ_MASK"},
        '{'h011C, RW, 32'hFFFF_0001, "SCRUB_CONTROL"},
        '{'h0120, RW, 32'h0000_00F0, "INJECT"}
    };
    ring_map = '{
        '{'h00, RW, 32'hFFFF_FFC0, "BASE_LO"},
        '{'h04, RW, 32'h0000_FFFF, "BASE_HI"},
        '{'h08, RW, 32'h0000_FFFF, "COUNT"},
        '{'h0C, RW, 32'h0000_1F01, "MODE"},
        '{'h10, RW, 32'h0000_0001, "CONTROL"},
        '{'h14, WO, 32'h0, "DOORBELL"},
        '{'h18, RO, 32'h0, "STATUS"},
        '{'h1C, RO, 32'h0, "HEAD"},
        '{'h20, RO, 32'h0, "ERROR_ADDR_LO"},
        '{'h24, RO, 32'h0, "ERROR_ADDR_HI"},
        '{'h28, RO, 32'h0, "JOBS_DONE"},
        '{'h2C, W1C, 32'h0, "IRQ_STATUS"},
        '{'h30, RW, 32'h0000_0003, "IRQ_MASK"},
        '{'h34, RW, 32'h0000_00FF, "COALESCE"},
        '{'h38, RW, 32'hFFFF_FFFF, "WATCHDOG"},
        '{'h3C, RW, 32'hFFFF_FFFC, "MSI_ADDR_LO"},
        '{'h40, RW, 32'h0000_FFFF, "MSI_ADDR_HI"},
        '{'h44, RW, 32'hFFFF_FFFF, "MSI_DATA"},
        '{'h48, RW, 32'h0000_0001, "MSI_CONTROL"},
        '{'h4C, RO, 32'h0, "NEXT_ADDR_LO"},
        '{'h50, RO, 32'h0, "NEXT_ADDR_HI"}
    };
  end

  // Value an RO register must show for the status inputs driven by the bench
  function automatic logic [31:0] status_value(input int unsigned address);
    int ring;
    if (address >= 'h1000 && address < 'h1400) begin
      ring = (address - 'h1000) / 'h80;
      case (address % 'h80)
        'h18: return {27'h0, fe_reg_ring_status[ring].holds_table, fe_reg_ring_status[ring].running,
                      fe_reg_ring_status[ring].stopped, fe_reg_ring_status[ring].fetch_stalled,
                      fe_reg_ring_status[ring].reset_busy};
        'h1C: return {16'h0, fe_reg_ring_status[ring].head};
        'h20: return fe_reg_ring_status[ring].error_address[31:0];
        'h24: return {16'h0, fe_reg_ring_status[ring].error_address[47:32]};
        'h28: return fe_reg_ring_status[ring].jobs_done;
        'h2C: return {30'h0, irq_reg_flags[ring]};
        'h4C: return fe_reg_ring_status[ring].next_address[31:0];
        'h50: return {16'h0, fe_reg_ring_status[ring].next_address[47:32]};
        default: return 32'h0;
      endcase
    end
    case (address)
      'h0000: return 32'h5248_0100;
      'h0004: return 32'h0510_7E07;
      'h000C: return {23'h0, fe_reg_global_status.table_recovery, fe_reg_global_status.table_invalid,
                      fe_reg_global_status.table_owner, fe_reg_global_status.table_held,
                      fe_reg_global_status.idle, fe_reg_global_status.quiesced,
                      fe_reg_global_status.soft_reset_busy};
      'h0010: return {23'h0, irq_ras, irq_ring};
      'h0100: return {20'h0, ras_reg_status.log_memory, ras_reg_status.log_unit,
                      ras_reg_status.log_kind, ras_reg_status.log_overrun,
                      ras_reg_status.log_valid};
      'h0104: return {8'h0, ras_reg_status.log_address};
      'h0108: return ras_reg_status.corrected_count;
      'h010C: return ras_reg_status.uncorrected_count;
      'h0114: return {30'h0, ras_reg_status.irq_status};
      default: return 32'h0;
    endcase
  endfunction

  // ==========================================================================
  // AXI4-LITE MANAGER
  // ==========================================================================
  // order 0: AW and W together, 1: AW first, 2: W first
  task automatic axil_write(input int unsigned address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] resp, input int order);
    /*verilator no_inline_task*/
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    @(posedge clk);
    s_axil_awaddr <= AXIL_ADDR_W'(address);
    s_axil_awprot <= 3'($urandom);
    s_axil_wdata  <= data;
    s_axil_wstrb  <= strobe;
    s_axil_awvalid <= (order != 2);
    s_axil_wvalid  <= (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
        if (order == 1) s_axil_wvalid <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
        if (order == 2) s_axil_awvalid <= 1'b1;
      end
    end
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input int unsigned address, output logic [31:0] data,
                           output logic [1:0] resp);
    /*verilator no_inline_task*/
    @(posedge clk);
    s_axil_araddr  <= AXIL_ADDR_W'(address);
    s_axil_arprot  <= 3'($urandom);
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic write_ok(input int unsigned address, input logic [31:0] data,
                          input logic [3:0] strobe = 4'hF);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    axil_write(address, data, strobe, resp, $urandom_range(2));
    if (resp != AXI_RESP_OKAY) fail($sformatf("write to %h answered %0d", address, resp));
  endtask

  task automatic read_expect(input int unsigned address, input logic [31:0] want,
                             input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(address, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: read of %h answered %0d", what, address, resp));
    if (data != want) fail($sformatf("%s: read %h from %h, expected %h", what, data, address, want));
  endtask

  // Pulse capture
  logic [NUM_RINGS-1:0] seen_doorbell, seen_abort, seen_ring_reset;
  logic [NUM_RINGS-1:0][IRQ_FLAGS-1:0] seen_irq_clear;
  logic seen_soft_reset, seen_ras_clear, seen_single, seen_double;
  logic [1:0] seen_ras_irq_clear;
  int pulse_cycles = 0;

  always @(posedge clk) begin
    seen_doorbell      |= reg_fe_doorbell;
    seen_abort         |= reg_fe_abort;
    seen_ring_reset    |= reg_fe_ring_reset;
    seen_irq_clear     |= reg_irq_clear;
    seen_soft_reset    |= reg_fe_soft_reset;
    seen_ras_clear     |= reg_ras_clear;
    seen_single        |= reg_ras_inject_single;
    seen_double        |= reg_ras_inject_double;
    seen_ras_irq_clear |= reg_ras_irq_clear;
    if (reg_fe_doorbell != 0 || reg_fe_abort != 0 || reg_fe_ring_reset != 0 ||
        reg_irq_clear != 0 || reg_fe_soft_reset || reg_ras_clear || reg_ras_inject_single ||
        reg_ras_inject_double || reg_ras_irq_clear != 0) begin
      pulse_cycles++;
    end
  end

  // The write engine hold must be up in the cycle the soft reset write is
  // answered, which is the cycle of the front end's pulse.
  int hold_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && reg_fe_soft_reset && !reg_wr_hold) begin
      fail("soft reset answered without the write engine hold");
    end
    if (reg_wr_hold) hold_cycles++;
  end

  task automatic clear_seen();
    /*verilator no_inline_task*/
    seen_doorbell      = '0;
    seen_abort         = '0;
    seen_ring_reset    = '0;
    seen_irq_clear     = '0;
    seen_soft_reset    = 1'b0;
    seen_ras_clear     = 1'b0;
    seen_single        = 1'b0;
    seen_double        = 1'b0;
    seen_ras_irq_clear = '0;
    pulse_cycles       = 0;
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================
  function automatic int unsigned ring_address(input int ring, input int unsigned offset);
    return 'h1000 + 'h80 * ring + offset;
  endfunction

  // Reset values and RO contents, with random status inputs
  task automatic test_reset_values();
    /*verilator no_inline_task*/
    foreach (global_map[index]) begin
      if (global_map[index].access == RO) begin
        read_expect(global_map[index].offset, status_value(global_map[index].offset),
                    global_map[index].name);
      end else if (global_map[index].offset == 'h0120) begin
        read_expect(global_map[index].offset, {30'h0, ras_reg_inject_armed}, "INJECT");
      end else if (global_map[index].offset == 'h0114) begin
        read_expect(global_map[index].offset, status_value('h0114), "RAS_IRQ_STATUS");
      end else begin
        read_expect(global_map[index].offset, 32'h0, global_map[index].name);
      end
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      foreach (ring_map[index]) begin
        int unsigned address;
        address = ring_address(ring, ring_map[index].offset);
        read_expect(address, (ring_map[index].access == RO || ring_map[index].access == W1C) ?
                    status_value(address) : 32'h0, ring_map[index].name);
      end
    end
    if (reg_fe_ring_cfg[3].count != 16'd1 || reg_fe_ring_cfg[3].weight != 5'd1) begin
      fail("COUNT and WEIGHT of 0 must behave as 1");
    end
  endtask

  // Every RW field holds what was written, RO ignores writes, WO reads 0
  task automatic test_access();
    /*verilator no_inline_task*/
    for (int pass = 0; pass < 2; pass++) begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        foreach (ring_map[index]) begin
          int unsigned address;
          logic [31:0] value;
          address = ring_address(ring, ring_map[index].offset);
          value = $urandom;
          // ABORT and RESET stay out of this loop
          if (ring_map[index].offset == 'h10) value[2:1] = 2'b00;
          if (ring_map[index].access == W1C) continue;
          write_ok(address, value);
          case (ring_map[index].access)
            RW: read_expect(address, value & ring_map[index].mask, ring_map[index].name);
            RO: read_expect(address, status_value(address), ring_map[index].name);
            default: read_expect(address, 32'h0, ring_map[index].name);
          endcase
        end
      end
      foreach (global_map[index]) begin
        logic [31:0] value;
        value = $urandom;
        if (global_map[index].offset == 'h0008) value[8] = 1'b0;
        if (global_map[index].access == W1C || global_map[index].access == W1S) continue;
        if (global_map[index].offset == 'h0120) value[1:0] = 2'b00;
        write_ok(global_map[index].offset, value);
        case (global_map[index].access)
          RW: begin
            logic [31:0] want;
            want = value & global_map[index].mask;
            if (global_map[index].offset == 'h0120) want |= {30'h0, ras_reg_inject_armed};
            read_expect(global_map[index].offset, want, global_map[index].name);
          end
          default: read_expect(global_map[index].offset, status_value(global_map[index].offset),
                               global_map[index].name);
        endcase
      end
    end

    // Outputs follow the registers
    write_ok(ring_address(6, 'h00), 32'h1234_5678);
    write_ok(ring_address(6, 'h04), 32'h0000_9ABC);
    write_ok(ring_address(6, 'h0C), 32'h0000_1401);
    write_ok(ring_address(6, 'h3C), 32'hFEE0_0044);
    write_ok(ring_address(6, 'h40), 32'h0000_0001);
    if (reg_fe_ring_cfg[6].base != 48'h9ABC_1234_5640) fail("ring base output");
    if (reg_fe_ring_cfg[6].weight != 5'd16 || !reg_fe_ring_cfg[6].chain) fail("weight above 16");
    if (reg_fe_ring_cfg[6].msi_address != 48'h0001_FEE0_0044) fail("MSI address output");
    write_ok('h0008, 32'h3);
    if (!reg_fe_global_cfg.enable || !reg_fe_global_cfg.quiesce) fail("global control output");
    write_ok('h011C, 32'hBEEF_0001);
    if (!reg_ras_cfg.scrub_enable || reg_ras_cfg.scrub_interval != 16'hBEEF) fail("scrub output");
    write_ok('h0118, 32'h2);
    if (reg_ras_irq_mask != 2'b10) fail("RAS irq mask output");
  endtask

  // W1S and W1C pulses, one cycle long and only for the written bits
  task automatic test_pulses();
    /*verilator no_inline_task*/
    clear_seen();
    write_ok(ring_address(2, 'h14), 32'h0);
    write_ok(ring_address(5, 'h10), 32'h2);
    write_ok(ring_address(7, 'h10), 32'h4);
    write_ok(ring_address(1, 'h2C), 32'h2);
    write_ok('h0110, 32'h1);
    write_ok('h0114, 32'h3);
    write_ok('h0120, 32'h1);
    write_ok('h0120, 32'h2);
    write_ok('h0008, 32'h100);
    repeat (3) @(posedge clk);
    if (seen_doorbell != 8'h04) fail($sformatf("doorbell pulses %b", seen_doorbell));
    if (seen_abort != 8'h20) fail($sformatf("abort pulses %b", seen_abort));
    if (seen_ring_reset != 8'h80) fail($sformatf("ring reset pulses %b", seen_ring_reset));
    if (seen_irq_clear != 16'h0008) fail($sformatf("irq clear pulses %h", seen_irq_clear));
    if (!seen_ras_clear || seen_ras_irq_clear != 2'b11 || !seen_single || !seen_double ||
        !seen_soft_reset) begin
      fail("global pulse missing");
    end
    if (pulse_cycles != 9) fail($sformatf("pulses lasted %0d cycles, expected 9", pulse_cycles));
    read_expect(ring_address(5, 'h10), 32'h0, "ABORT reads 0");
    read_expect('h0110, 32'h0, "RAS_CLEAR reads 0");
  endtask

  // Partial strobes change only their bytes; pulses need their byte's strobe
  task automatic test_strobes();
    /*verilator no_inline_task*/
    write_ok(ring_address(0, 'h44), 32'h1111_1111);
    write_ok(ring_address(0, 'h44), 32'hAABB_CCDD, 4'b0101);
    read_expect(ring_address(0, 'h44), 32'h11BB_11DD, "strobed MSI_DATA");
    write_ok(ring_address(0, 'h38), 32'hFFFF_FFFF, 4'b1000);
    read_expect(ring_address(0, 'h38), 32'hFF00_0000, "strobed WATCHDOG");
    clear_seen();
    write_ok(ring_address(3, 'h10), 32'h0000_0006, 4'b1110);
    write_ok(ring_address(3, 'h2C), 32'h0000_0003, 4'b0000);
    write_ok('h0008, 32'h0000_0100, 4'b0001);
    repeat (3) @(posedge clk);
    if (seen_abort != 0 || seen_ring_reset != 0 || seen_irq_clear != 0 || seen_soft_reset) begin
      fail("a pulse fired without its byte strobe");
    end
    if (hold_cycles != 0) fail("the write engine hold rose without its byte strobe");
  endtask

  // The hold lasts while the front end reports the soft reset busy, and ends
  // a cycle after it, or a cycle after the pulse when the front end never
  // reports it.
  task automatic test_soft_hold();
    /*verilator no_inline_task*/
    int busy_cycles;
    fe_reg_global_status.soft_reset_busy = 1'b0;
    for (int round = 0; round < 4; round++) begin
      clear_seen();
      hold_cycles = 0;
      busy_cycles = (round == 0) ? 0 : int'($urandom_range(40, 1));
      fork
        write_ok('h0008, 32'h100);
        begin
          while (!reg_fe_soft_reset) @(posedge clk);
          #1 fe_reg_global_status.soft_reset_busy = busy_cycles != 0;
          repeat (busy_cycles) begin
            @(posedge clk);
            if (!reg_wr_hold) fail("the write engine hold fell while the soft reset was busy");
          end
          #1 fe_reg_global_status.soft_reset_busy = 1'b0;
        end
      join
      repeat (3) @(posedge clk);
      if (reg_wr_hold) fail("the write engine hold outlived the soft reset");
      if (hold_cycles != busy_cycles + 2) begin
        fail($sformatf("the hold lasted %0d cycles for %0d busy cycles", hold_cycles, busy_cycles));
      end
      if (!seen_soft_reset) fail("no soft reset pulse");
    end
  endtask

  task automatic test_unmapped();
    /*verilator no_inline_task*/
    int unsigned addresses[$] = '{'h0014, 'h00FC, 'h0124, 'h0200, 'h0FFC, 'h1054, 'h107C,
                                  'h13D4, 'h1400, 'h2000, 'h8000, 'hFFFC};
    foreach (addresses[index]) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      axil_read(addresses[index], data, resp);
      if (resp != AXI_RESP_SLVERR || data != 0) begin
        fail($sformatf("read of unmapped %h: resp %0d data %h", addresses[index], resp, data));
      end
      axil_write(addresses[index], 32'hFFFF_FFFF, 4'hF, resp, index % 3);
      if (resp != AXI_RESP_SLVERR) fail($sformatf("write to unmapped %h answered %0d",
                                                   addresses[index], resp));
    end
    // Mapped registers are unchanged
    read_expect(ring_address(0, 'h00), 32'h0, "after unmapped writes");
  endtask

  // Ring writes are ignored while RESET_BUSY, but answered OKAY
  task automatic test_reset_busy();
    /*verilator no_inline_task*/
    write_ok(ring_address(4, 'h44), 32'h5555_5555);
    fe_reg_ring_status[4].reset_busy <= 1'b1;
    clear_seen();
    write_ok(ring_address(4, 'h44), 32'h6666_6666);
    write_ok(ring_address(4, 'h14), 32'h1);
    write_ok(ring_address(4, 'h10), 32'h7);
    write_ok(ring_address(5, 'h44), 32'h7777_7777);
    read_expect(ring_address(4, 'h44), 32'h5555_5555, "write during RESET_BUSY");
    read_expect(ring_address(5, 'h44), 32'h7777_7777, "other ring during RESET_BUSY");
    if (seen_doorbell != 0 || seen_abort != 0 || seen_ring_reset != 0) fail("pulse during RESET_BUSY");
    if (reg_fe_ring_cfg[4].enable) fail("ENABLE written during RESET_BUSY");
    fe_reg_ring_status[4].reset_busy <= 1'b0;
    write_ok(ring_address(4, 'h44), 32'h6666_6666);
    read_expect(ring_address(4, 'h44), 32'h6666_6666, "write after RESET_BUSY");
  endtask

  // Ring writes go on during a soft reset, and are ignored while the ring's
  // own reset keeps RESET_BUSY set
  task automatic test_soft_ring_writes();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [ 1:0] resp;
    write_ok(ring_address(4, 'h44), 32'h5555_5555);
    fe_reg_global_status.soft_reset_busy <= 1'b1;
    clear_seen();
    irq_write_count = '{default: 0};
    write_ok(ring_address(4, 'h44), 32'h6666_6666);
    write_ok(ring_address(4, 'h14), 32'h1);
    write_ok(ring_address(4, 'h10), 32'h3);
    write_ok(ring_address(4, 'h2C), 32'h1);
    read_expect(ring_address(4, 'h44), 32'h6666_6666, "write during a soft reset");
    axil_read(ring_address(4, 'h18), status, resp);
    if (resp != AXI_RESP_OKAY || status[0] != 1'b0) begin
      fail($sformatf("STATUS %h with RESET_BUSY clear during a soft reset", status));
    end
    if (seen_doorbell != 8'h10 || seen_abort != 8'h10 || irq_write_count[4] != 1) begin
      fail($sformatf("pulses during a soft reset: doorbell %b abort %b IRQ_STATUS %0d",
                     seen_doorbell, seen_abort, irq_write_count[4]));
    end
    if (!reg_fe_ring_cfg[4].enable) fail("ENABLE not written during a soft reset");

    fe_reg_ring_status[4].reset_busy <= 1'b1;
    clear_seen();
    irq_write_count = '{default: 0};
    write_ok(ring_address(4, 'h44), 32'h7777_7777);
    write_ok(ring_address(4, 'h14), 32'h1);
    write_ok(ring_address(4, 'h10), 32'h2);
    write_ok(ring_address(4, 'h2C), 32'h3);
    read_expect(ring_address(4, 'h44), 32'h6666_6666, "write during the ring's own reset");
    if (seen_doorbell != 0 || seen_abort != 0 || irq_write_count[4] != 0) begin
      fail("pulse during the ring's own reset");
    end
    if (!reg_fe_ring_cfg[4].enable) fail("CONTROL written during the ring's own reset");

    fe_reg_ring_status[4].reset_busy <= 1'b0;
    write_ok(ring_address(4, 'h44), 32'h8888_8888);
    read_expect(ring_address(4, 'h44), 32'h8888_8888, "write after the ring's own reset");
    fe_reg_global_status.soft_reset_busy <= 1'b0;
  endtask

  // IRQ_STATUS write pulses, one for every committed write of a ring's
  // IRQ_STATUS whatever its data and strobes, with the clear carrying only
  // the written ones of the flag bits
  typedef struct {
    int                   ring;
    logic [IRQ_FLAGS-1:0] clear;
  } irq_write_t;

  irq_write_t  irq_writes [$];
  int unsigned irq_write_count [NUM_RINGS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (reg_irq_write[ring]) begin
          irq_writes.push_back('{ring, reg_irq_clear[ring]});
          irq_write_count[ring]++;
        end else if (reg_irq_clear[ring] != '0) begin
          fail($sformatf("ring %0d IRQ_STATUS clear %b without its write pulse", ring,
                         reg_irq_clear[ring]));
        end
      end
    end
  end

  task automatic expect_irq_write(input int ring, input logic [IRQ_FLAGS-1:0] clear,
                                  input string what);
    /*verilator no_inline_task*/
    repeat (2) @(posedge clk);
    if (irq_writes.size() != 1) begin
      fail($sformatf("%s: %0d IRQ_STATUS write pulses, expected 1", what, irq_writes.size()));
    end else if (irq_writes[0].ring != ring || irq_writes[0].clear != clear) begin
      fail($sformatf("%s: pulse of ring %0d clearing %b, expected ring %0d clearing %b", what,
                     irq_writes[0].ring, irq_writes[0].clear, ring, clear));
    end
    irq_writes.delete();
  endtask

  task automatic expect_no_irq_write(input string what);
    /*verilator no_inline_task*/
    repeat (2) @(posedge clk);
    if (irq_writes.size() != 0) begin
      fail($sformatf("%s: %0d IRQ_STATUS write pulses, first of ring %0d", what,
                     irq_writes.size(), irq_writes[0].ring));
    end
    irq_writes.delete();
  endtask

  task automatic test_irq_write();
    /*verilator no_inline_task*/
    int unsigned addresses[$] = '{'h0114, 'h1054, 'h107C};
    int unsigned offsets[$] = '{'h18, 'h28, 'h30, 'h34, 'h10, 'h14};
    irq_writes.delete();
    write_ok(ring_address(1, 'h2C), 32'h0);
    expect_irq_write(1, 2'b00, "write of 0");
    write_ok(ring_address(2, 'h2C), 32'h3);
    expect_irq_write(2, 2'b11, "write of both flags");
    write_ok(ring_address(3, 'h2C), 32'hFFFF_FFFC);
    expect_irq_write(3, 2'b00, "write of the bits above the flags");
    write_ok(ring_address(4, 'h2C), 32'h3, 4'b0000);
    expect_irq_write(4, 2'b00, "write with every strobe off");
    write_ok(ring_address(5, 'h2C), 32'h0000_0302, 4'b1110);
    expect_irq_write(5, 2'b00, "write with the flag byte's strobe off");
    write_ok(ring_address(6, 'h2C), 32'h2, 4'b0001);
    expect_irq_write(6, 2'b10, "write of ERROR on the flag byte");

    // Back to back, one pulse each
    irq_write_count = '{default: 0};
    for (int index = 0; index < 3; index++) write_ok(ring_address(7, 'h2C), 32'(index));
    repeat (2) @(posedge clk);
    if (irq_write_count[7] != 3 || irq_writes.size() != 3) begin
      fail($sformatf("three writes gave %0d pulses", irq_writes.size()));
    end
    irq_writes.delete();

    // Other registers
    foreach (offsets[index]) begin
      write_ok(ring_address(0, offsets[index]), offsets[index] == 'h10 ? 32'h1 : 32'h3);
      expect_no_irq_write($sformatf("write to ring offset %h", offsets[index]));
    end
    foreach (addresses[index]) begin
      logic [1:0] resp;
      axil_write(addresses[index], 32'h3, 4'hF, resp, 0);
      expect_no_irq_write($sformatf("write to %h", addresses[index]));
    end
    write_ok('h0008, 32'h3);
    expect_no_irq_write("write to CONTROL");

    // A ring's own reset ignores the write, a soft reset does not
    fe_reg_global_status.soft_reset_busy <= 1'b1;
    fe_reg_ring_status[2].reset_busy     <= 1'b1;
    write_ok(ring_address(2, 'h2C), 32'h3);
    expect_no_irq_write("write during the ring's own reset");
    fe_reg_ring_status[2].reset_busy <= 1'b0;
    write_ok(ring_address(2, 'h2C), 32'h1);
    expect_irq_write(2, 2'b01, "write during a soft reset");
    fe_reg_global_status.soft_reset_busy <= 1'b0;
  endtask

  // SOFT_ANSWERED rises in the cycle after the B handshake of the SOFT_RESET
  // write, not when the response is first presented, and falls a cycle after
  // the hold
  bit recording = 1'b0;
  bit trace_answered [$];
  bit trace_hold [$];
  bit trace_bvalid [$];
  bit trace_handshake [$];

  always @(posedge clk) begin
    if (recording) begin
      trace_answered.push_back(reg_soft_answered);
      trace_hold.push_back(reg_wr_hold);
      trace_bvalid.push_back(s_axil_bvalid);
      trace_handshake.push_back(s_axil_bvalid && s_axil_bready);
    end
  end

  // A write whose response is left waiting DELAY cycles after it is first
  // presented
  task automatic write_late_ready(input int unsigned address, input logic [31:0] data,
                                  input logic [3:0] strobe, input int delay);
    /*verilator no_inline_task*/
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    @(posedge clk);
    s_axil_awaddr  <= AXIL_ADDR_W'(address);
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobe;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= (delay == 0);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
    end
    do @(posedge clk); while (!s_axil_bvalid);
    if (delay != 0) begin
      repeat (delay - 1) @(posedge clk);
      s_axil_bready <= 1'b1;
      @(posedge clk);
    end
    s_axil_bready <= 1'b0;
  endtask

  // The front end reports the soft reset busy for BUSY cycles from its pulse
  task automatic soft_busy(input int busy);
    /*verilator no_inline_task*/
    while (!reg_fe_soft_reset) @(posedge clk);
    #1 fe_reg_global_status.soft_reset_busy = 1'b1;
    repeat (busy) @(posedge clk);
    #1 fe_reg_global_status.soft_reset_busy = 1'b0;
  endtask

  task automatic check_answered_trace(input int delay, input bit soft_write, input string what);
    /*verilator no_inline_task*/
    int first_bvalid = -1;
    int handshake = -1;
    int last_hold = -1;
    for (int index = 0; index < trace_answered.size(); index++) begin
      if (trace_bvalid[index] && first_bvalid < 0) first_bvalid = index;
      if (trace_handshake[index] && handshake < 0) handshake = index;
      if (trace_hold[index]) last_hold = index;
    end
    if (first_bvalid < 0 || handshake < 0) begin
      fail($sformatf("%s: no response recorded", what));
      return;
    end
    if (handshake - first_bvalid != delay) begin
      fail($sformatf("%s: handshake %0d cycles after BVALID", what, handshake - first_bvalid));
    end
    if (soft_write && (last_hold < 0 || last_hold <= handshake)) begin
      fail($sformatf("%s: the hold ended before the handshake", what));
      return;
    end
    for (int index = 0; index < trace_answered.size(); index++) begin
      bit expected;
      expected = soft_write && index > handshake && index <= last_hold + 1;
      if (trace_answered[index] != expected) begin
        fail($sformatf("%s: reg_soft_answered %0d, expected %0d, %0d cycles after BVALID", what,
                       trace_answered[index], expected, index - first_bvalid));
      end
    end
  endtask

  task automatic test_soft_answered();
    /*verilator no_inline_task*/
    int delays[$] = '{0, 1, 5};
    fe_reg_global_status.soft_reset_busy = 1'b0;
    foreach (delays[index]) begin
      string what;
      what = $sformatf("SOFT_RESET answered %0d cycles after BVALID", delays[index]);
      trace_answered.delete();
      trace_hold.delete();
      trace_bvalid.delete();
      trace_handshake.delete();
      recording = 1'b1;
      fork
        write_late_ready('h0008, 32'h100, 4'hF, delays[index]);
        soft_busy(20);
      join
      // A CONTROL write without SOFT_RESET inside the hold leaves it set
      if (index == 2) write_ok('h0008, 32'h1);
      while (reg_wr_hold) @(posedge clk);
      repeat (4) @(posedge clk);
      recording = 1'b0;
      check_answered_trace(delays[index], 1'b1, what);
    end

    // CONTROL writes that request no soft reset
    for (int round = 0; round < 2; round++) begin
      string what;
      if (round == 0) what = "CONTROL write without SOFT_RESET";
      else what = "SOFT_RESET without its strobe";
      trace_answered.delete();
      trace_hold.delete();
      trace_bvalid.delete();
      trace_handshake.delete();
      recording = 1'b1;
      write_late_ready('h0008, round == 0 ? 32'h3 : 32'h103, round == 0 ? 4'hF : 4'b1101, 1);
      repeat (6) @(posedge clk);
      recording = 1'b0;
      check_answered_trace(1, 1'b0, what);
    end
  endtask

  // No ready in reset and in the first cycle after it, then a write at once
  task automatic test_port_reset();
    /*verilator no_inline_task*/
    int ready_cycles = 0;
    write_ok(ring_address(0, 'h44), 32'h1234_5678);
    @(posedge clk);
    rst_n          <= 1'b0;
    s_axil_awvalid <= 1'b1;
    s_axil_wvalid  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= AXIL_ADDR_W'(ring_address(0, 'h44));
    s_axil_araddr  <= AXIL_ADDR_W'(ring_address(0, 'h44));
    s_axil_wdata   <= 32'hCAFE_F00D;
    s_axil_wstrb   <= 4'hF;
    repeat (5) begin
      @(posedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready) ready_cycles++;
    end
    rst_n <= 1'b1;
    // Values sampled at this edge are those of the first cycle after the release
    @(posedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready) ready_cycles++;
    if (ready_cycles != 0) fail("ready during reset or in the first cycle after it");
    s_axil_arvalid <= 1'b0;
    while (!(s_axil_awvalid == 1'b0 && s_axil_wvalid == 1'b0)) begin
      if (s_axil_awready) s_axil_awvalid <= 1'b0;
      if (s_axil_wready) s_axil_wvalid <= 1'b0;
      @(posedge clk);
    end
    s_axil_bready <= 1'b1;
    while (!s_axil_bvalid) @(posedge clk);
    @(posedge clk);
    s_axil_bready <= 1'b0;
    read_expect(ring_address(0, 'h44), 32'hCAFE_F00D, "write accepted just after reset");
  endtask

  task automatic randomize_status();
    /*verilator no_inline_task*/
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      fe_reg_ring_status[ring] = {$urandom, $urandom, $urandom, $urandom, $urandom};
      fe_reg_ring_status[ring].reset_busy = 1'b0;
    end
    fe_reg_global_status = $urandom;
    irq_reg_flags        = 16'($urandom);
    irq_ring             = 8'($urandom);
    irq_ras              = 1'($urandom);
    ras_reg_status       = {$urandom, $urandom, $urandom, $urandom};
    ras_reg_inject_armed = 2'($urandom);
  endtask

  initial begin
    string mode;
    int unsigned seed;
    if (!$value$plusargs("mode=%s", mode)) mode = "access";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n          = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_araddr  = '0;
    s_axil_awprot  = '0;
    s_axil_arprot  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    randomize_status();
    clear_seen();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (mode)
      "reset_values": test_reset_values();
      "access":       test_access();
      "pulses":       test_pulses();
      "strobes":      test_strobes();
      "unmapped":     test_unmapped();
      "reset_busy":   test_reset_busy();
      "port_reset":   test_port_reset();
      "soft_hold":    test_soft_hold();
      "soft_answered": test_soft_answered();
      "irq_write":    test_irq_write();
      "soft_ring_writes": test_soft_ring_writes();
      default:        fail($sformatf("unknown mode %s", mode));
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
