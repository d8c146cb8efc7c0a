// Top-level testbench of rh_qae against the C reference model.
module tb;
  import rh_model_pkg::*;

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================
  localparam int unsigned NUM_RINGS = 8;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;

  // Global registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CAPABILITIES = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_SUMMARY = 16'h0010;
  localparam logic [15:0] REG_RAS_STATUS = 16'h0100;
  localparam logic [15:0] REG_RAS_LOG_ADDRESS = 16'h0104;
  localparam logic [15:0] REG_RAS_CORRECTED = 16'h0108;
  localparam logic [15:0] REG_RAS_UNCORRECTED = 16'h010C;
  localparam logic [15:0] REG_RAS_CLEAR = 16'h0110;
  localparam logic [15:0] REG_RAS_IRQ_STATUS = 16'h0114;
  localparam logic [15:0] REG_RAS_IRQ_MASK = 16'h0118;
  localparam logic [15:0] REG_SCRUB_CONTROL = 16'h011C;
  localparam logic [15:0] REG_INJECT = 16'h0120;

  // Ring registers, offsets inside a ring block
  localparam logic [15:0] RING_BLOCK = 16'h1000;
  localparam logic [15:0] RING_STRIDE = 16'h0080;
  localparam logic [15:0] RING_BASE_LO = 16'h00;
  localparam logic [15:0] RING_BASE_HI = 16'h04;
  localparam logic [15:0] RING_COUNT = 16'h08;
  localparam logic [15:0] RING_MODE = 16'h0C;
  localparam logic [15:0] RING_CONTROL = 16'h10;
  localparam logic [15:0] RING_DOORBELL = 16'h14;
  localparam logic [15:0] RING_STATUS = 16'h18;
  localparam logic [15:0] RING_HEAD = 16'h1C;
  localparam logic [15:0] RING_ERROR_ADDR_LO = 16'h20;
  localparam logic [15:0] RING_ERROR_ADDR_HI = 16'h24;
  localparam logic [15:0] RING_JOBS_DONE = 16'h28;
  localparam logic [15:0] RING_IRQ_STATUS = 16'h2C;
  localparam logic [15:0] RING_IRQ_MASK = 16'h30;
  localparam logic [15:0] RING_COALESCE = 16'h34;
  localparam logic [15:0] RING_WATCHDOG = 16'h38;
  localparam logic [15:0] RING_MSI_ADDR_LO = 16'h3C;
  localparam logic [15:0] RING_MSI_ADDR_HI = 16'h40;
  localparam logic [15:0] RING_MSI_DATA = 16'h44;
  localparam logic [15:0] RING_MSI_CONTROL = 16'h48;
  localparam logic [15:0] RING_NEXT_ADDR_LO = 16'h4C;
  localparam logic [15:0] RING_NEXT_ADDR_HI = 16'h50;

  // Field values
  localparam logic [31:0] ID_VALUE = 32'h5248_0100;
  localparam int unsigned GLOBAL_ENABLE = 0;
  localparam int unsigned GLOBAL_QUIESCE = 1;
  localparam int unsigned GLOBAL_SOFT_RESET = 8;
  localparam int unsigned STATUS_SOFT_RESET_BUSY = 0;
  localparam int unsigned STATUS_QUIESCED = 1;
  localparam int unsigned STATUS_IDLE = 2;
  localparam int unsigned STATUS_TABLE_HELD = 3;
  localparam int unsigned STATUS_TABLE_INVALID = 7;
  localparam int unsigned RING_ENABLE = 0;
  localparam int unsigned RING_ABORT = 1;
  localparam int unsigned RING_RESET = 2;
  localparam int unsigned RING_RESET_BUSY = 0;
  localparam int unsigned RING_FETCH_STALLED = 1;
  localparam int unsigned RING_STOPPED = 2;
  localparam int unsigned RING_RUNNING = 3;
  localparam int unsigned RING_HOLDS_TABLE = 4;
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;

  localparam int OP_FILTER = 1;
  localparam int OP_PARTITION = 2;
  localparam int OP_SORT = 3;
  localparam int OP_BUILD = 4;
  localparam int OP_PROBE = 5;
  localparam int OP_SMJ = 6;
  localparam int JOIN_INNER = 0;
  localparam int JOIN_SEMI = 1;
  localparam int JOIN_ANTI = 2;

  localparam int CODE_SUCCESS = 8'h01;
  localparam int CODE_BUS_ERROR = 8'h02;
  localparam int CODE_PAGE_ERROR = 8'h03;
  localparam int CODE_DESC_ERROR = 8'h04;
  localparam int CODE_ECC_ERROR = 8'h05;
  localparam int CODE_TABLE_ERROR = 8'h06;
  localparam int CODE_OVERFLOW = 8'h07;
  localparam int CODE_SCRATCH = 8'h09;
  localparam int CODE_ABORTED = 8'h08;
  localparam int CODE_UNSUPPORTED = 8'h0A;
  localparam int CODE_SORT_ORDER = 8'h0B;

  localparam longint unsigned CFG_KEY1_ENABLE = 64'h1;
  localparam longint unsigned CFG_KEY0_SIGNED = 64'h2;
  localparam longint unsigned CFG_KEY1_SIGNED = 64'h4;
  localparam longint unsigned CFG_SIDE_A_RECORDS = 64'h10;
  localparam longint unsigned CFG_SIDE_A_ROWID_COL = 64'h40;
  localparam longint unsigned CFG_SIDE_A_NULLS = 64'h100;

  localparam int MEM_BUCKETS = 1;  // INJECT.MEMORY of the hash table buckets

  // ==========================================================================
  // DUT AND MODELS
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  2:0] m_axi_awid;
  logic [ 47:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  2:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  2:0] m_axi_arid;
  logic [ 47:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  2:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;

  logic         s_axil_awvalid = 1'b0;
  logic         s_axil_awready;
  logic [ 15:0] s_axil_awaddr = '0;
  logic [  2:0] s_axil_awprot = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_wready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_bvalid;
  logic         s_axil_bready = 1'b1;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_arready;
  logic [ 15:0] s_axil_araddr = '0;
  logic [  2:0] s_axil_arprot = '0;
  logic         s_axil_rvalid;
  logic         s_axil_rready = 1'b1;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;

  logic [NUM_RINGS-1:0] irq_ring;
  logic                 irq_ras;

  rh_qae u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq_ring      (irq_ring),
      .irq_ras       (irq_ras)
  );

  rh_axi_mem_model u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // SOFT RESET ANSWER
  // Writes are numbered as their addresses are taken and answered in that order, so that a
  // write taken before the CONTROL write is answered is not taken for its answer.
  logic        soft_reset_pending = 1'b0;  // a CONTROL write with SOFT_RESET awaits its answer
  logic [31:0] soft_reset_number = '0;     // that write's number
  logic [31:0] axil_writes_taken = '0;
  logic [31:0] axil_writes_answered = '0;
  logic        soft_reset_taken;
  logic        soft_reset_answer;

  assign soft_reset_taken = s_axil_awvalid && s_axil_awready && s_axil_awaddr == REG_CONTROL &&
      s_axil_wstrb[GLOBAL_SOFT_RESET/8] && s_axil_wdata[GLOBAL_SOFT_RESET];

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_reset_pending <= 1'b0;
      axil_writes_taken <= '0;
      axil_writes_answered <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) axil_writes_taken <= axil_writes_taken + 1;
      if (s_axil_bvalid && s_axil_bready) axil_writes_answered <= axil_writes_answered + 1;
      if (soft_reset_taken) begin
        soft_reset_pending <= 1'b1;
        soft_reset_number <= axil_writes_taken;
      end else if (soft_reset_answer) begin
        soft_reset_pending <= 1'b0;
      end
    end
  end

  assign soft_reset_answer = soft_reset_pending && s_axil_bvalid && s_axil_bready &&
      axil_writes_answered == soft_reset_number;

  rh_top_monitor u_monitor (
      .clk     (clk),
      .rst_n   (rst_n),
      .awvalid (m_axi_awvalid),
      .awready (m_axi_awready),
      .awid    (m_axi_awid),
      .awaddr  (m_axi_awaddr),
      .awlen   (m_axi_awlen),
      .wvalid  (m_axi_wvalid),
      .wready  (m_axi_wready),
      .wdata   (m_axi_wdata),
      .wstrb   (m_axi_wstrb),
      .bvalid  (m_axi_bvalid),
      .bready  (m_axi_bready),
      .bid     (m_axi_bid),
      .bresp   (m_axi_bresp),
      .arvalid (m_axi_arvalid),
      .arready (m_axi_arready),
      .arid    (m_axi_arid),
      .araddr  (m_axi_araddr),
      .arlen   (m_axi_arlen),
      .rvalid  (m_axi_rvalid),
      .rready  (m_axi_rready),
      .rid     (m_axi_rid),
      .rdata   (m_axi_rdata),
      .rresp   (m_axi_rresp),
      .irq_ring(irq_ring),
      .soft_reset_answer(soft_reset_answer)
  );

  // MONITOR CHECK
  // A second monitor on bench-driven write channels, so that the soft reset rules can be shown
  // to fail on the beats they forbid
  logic         check_awvalid = 1'b0;
  logic         check_awready = 1'b0;
  logic [  2:0] check_awid = '0;
  logic [ 47:0] check_awaddr = '0;
  logic [  7:0] check_awlen = '0;
  logic         check_wvalid = 1'b0;
  logic         check_wready = 1'b0;
  logic [ 63:0] check_wstrb = '0;
  logic         check_bvalid = 1'b0;
  logic [  2:0] check_bid = '0;
  logic         check_answer = 1'b0;

  rh_top_monitor u_monitor_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .awvalid (check_awvalid),
      .awready (check_awready),
      .awid    (check_awid),
      .awaddr  (check_awaddr),
      .awlen   (check_awlen),
      .wvalid  (check_wvalid),
      .wready  (check_wready),
      .wdata   ('0),
      .wstrb   (check_wstrb),
      .bvalid  (check_bvalid),
      .bready  (1'b1),
      .bid     (check_bid),
      .bresp   (2'd0),
      .arvalid (1'b0),
      .arready (1'b0),
      .arid    ('0),
      .araddr  ('0),
      .arlen   ('0),
      .rvalid  (1'b0),
      .rready  (1'b0),
      .rid     ('0),
      .rdata   ('0),
      .rresp   (2'd0),
      .irq_ring('0),
      .soft_reset_answer(check_answer)
  );

  rh_top_coverage u_coverage (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  // ==========================================================================
  // CLOCK, WATCHDOG AND FAILURES
  // ==========================================================================
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 600_000;
  int unsigned     errors = 0;
  string           test_name;
  int unsigned     seed = 1;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles in %s", cycle, test_name);
      report_progress();
      $finish;
    end
    if (cycle % 50_000 == 0) report_progress();
  end

  function automatic void error(string text);
    errors++;
    $display("TEST FAILED: %s at cycle %0d: %s", test_name, cycle, text);
  endfunction

  function automatic void report_progress();
    $display("[%0d] completions %0d checked %0d, reads %0d outstanding %0d, writes %0d outstanding %0d",
             cycle, u_monitor.completions.size(), jobs_checked, u_mem.read_bursts,
             u_mem.reads_outstanding, u_mem.write_bursts, u_mem.outstanding_writes());
  endfunction

  function automatic void note(string text);
    /*verilator no_inline_task*/
    $display("[%0d] %s", cycle, text);
  endfunction

  task automatic wait_cycles(int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  // ==========================================================================
  // AXI4-LITE DRIVER
  // ==========================================================================
  semaphore        axil_lock = new(1);
  int unsigned     axil_timeout = 20_000;
  longint unsigned axil_last_accept_time = 0;
  int unsigned     axil_writes_issued = 0;
  int unsigned     axil_reads_issued = 0;
  int unsigned     axil_b_seen = 0;
  int unsigned     axil_r_seen = 0;

  function automatic logic [15:0] ring_reg(int unsigned ring, logic [15:0] offset);
    /*verilator no_inline_task*/
    return RING_BLOCK + RING_STRIDE * 16'(ring) + offset;
  endfunction

  // Ring index of a register address, or -1 for a global register
  function automatic int ring_of(logic [15:0] address);
    /*verilator no_inline_task*/
    if (address < RING_BLOCK || address >= RING_BLOCK + RING_STRIDE * NUM_RINGS) return -1;
    return int'((address - RING_BLOCK) / RING_STRIDE);
  endfunction

  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF, input logic [1:0] expect_resp = OKAY);
    /*verilator no_inline_task*/
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int unsigned waited = 0;
    axil_lock.get(1);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobe;
    axil_writes_issued++;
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
      if (++waited == axil_timeout) begin
        error($sformatf("AXI4-Lite write to %h not accepted", address));
        break;
      end
    end
    axil_last_accept_time = $time;
    u_coverage.sample_register_write(address, data, strobe);
    if (ring_of(address) >= 0) u_monitor.note_register_write(ring_of(address));
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited == axil_timeout) begin
        error($sformatf("AXI4-Lite write to %h got no response", address));
        break;
      end
    end while (!(s_axil_bvalid && s_axil_bready));
    if (s_axil_bresp != expect_resp) begin
      error($sformatf("write %h to %h answered %0d, expected %0d", data, address, s_axil_bresp,
                      expect_resp));
    end
    axil_lock.put(1);
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           input logic [1:0] expect_resp = OKAY);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    axil_lock.get(1);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address;
    axil_reads_issued++;
    do begin
      @(posedge clk);
      if (++waited == axil_timeout) begin
        error($sformatf("AXI4-Lite read of %h not accepted", address));
        break;
      end
    end while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    waited = 0;
    while (1) begin
      @(posedge clk);
      if (s_axil_rvalid) break;
      if (++waited == axil_timeout) begin
        error($sformatf("AXI4-Lite read of %h got no data", address));
        break;
      end
    end
    data = s_axil_rdata;
    if (s_axil_rresp != expect_resp) begin
      error($sformatf("read of %h answered %0d, expected %0d", address, s_axil_rresp,
                      expect_resp));
    end
    axil_lock.put(1);
  endtask

  task automatic axil_expect(input logic [15:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = '1, input logic [1:0] expect_resp = OKAY);
    /*verilator no_inline_task*/
    logic [31:0] data;
    axil_read(address, data, expect_resp);
    if ((data & mask) != (expected & mask)) begin
      error($sformatf("register %h reads %h, expected %h under mask %h", address, data, expected,
                      mask));
    end
  endtask

  // Responses the driver did not ask for
  always @(posedge clk) begin
    if (rst_n && s_axil_bvalid && s_axil_bready) begin
      if (axil_b_seen == axil_writes_issued) error("AXI4-Lite B with no write outstanding");
      else axil_b_seen++;
    end
    if (rst_n && s_axil_rvalid) begin
      if (axil_r_seen == axil_reads_issued) error("AXI4-Lite R with no read outstanding");
      else axil_r_seen++;
    end
  end

  // ==========================================================================
  // HOST MEMORY LAYOUT
  // ==========================================================================
  longint unsigned heap_next;
  longint unsigned msi_base = 64'h0000_7F00_0000_0000;

  function automatic longint unsigned allocate(longint unsigned bytes,
                                               longint unsigned align = 64);
    /*verilator no_inline_task*/
    longint unsigned address = (heap_next + align - 1) & ~(align - 1);
    heap_next = address + ((bytes + 63) & ~64'h3F) + 64;  // a guard line between buffers
    return address;
  endfunction

  // ==========================================================================
  // RESET AND RING SETUP
  // ==========================================================================
  longint unsigned ring_base[NUM_RINGS];
  int unsigned     ring_count[NUM_RINGS];
  bit              ring_chain[NUM_RINGS];
  int unsigned     ring_index[NUM_RINGS];  // software producer index in ring mode
  longint unsigned chain_tail[NUM_RINGS];  // next unposted descriptor in chain mode
  int unsigned     ring_posted[NUM_RINGS];
  int unsigned     ring_good[NUM_RINGS];   // completions with a good status response
  bit [31:0]       ring_msi_data[NUM_RINGS];

  task automatic apply_reset(int unsigned cycles = 10);
    /*verilator no_inline_task*/
    u_coverage.sample_reset(0);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    repeat (cycles) @(posedge clk);
    u_mem.flush();
    u_monitor.reset_state();
    rst_n <= 1'b1;
    @(posedge clk);
    // Ready must stay low in the first cycle after release
    @(negedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready) begin
      error("AXI4-Lite ready high in the first cycle after rst_n release");
    end
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) error("manager port active after reset");
    foreach (ring_posted[r]) begin
      ring_posted[r] = 0;
      ring_good[r] = 0;
    end
  endtask

  task automatic engine_enable(bit enable = 1'b1);
    /*verilator no_inline_task*/
    axil_write(REG_CONTROL, {31'd0, enable});
  endtask

  task automatic setup_ring(int unsigned ring, int unsigned count, bit chain = 1'b0,
                            int unsigned weight = 1, bit enable = 1'b1);
    /*verilator no_inline_task*/
    longint unsigned base;
    if (chain) begin
      base = allocate(64);
      rh_desc_write(base, 0, 0, 0, 0);
      chain_tail[ring] = base;
    end else begin
      base = allocate(64 * count, 4096);
      for (int i = 0; i < count; i++) rh_desc_write(base + 64 * i, 0, 0, 0, 0);
    end
    if (!chain) for (int i = 0; i < count; i++) u_coverage.note_job(base + 64 * i, 0, ring);
    ring_base[ring]  = base;
    ring_count[ring] = count;
    ring_chain[ring] = chain;
    ring_index[ring] = 0;
    axil_write(ring_reg(ring, RING_BASE_LO), base[31:0]);
    axil_write(ring_reg(ring, RING_BASE_HI), {16'd0, base[47:32]});
    axil_write(ring_reg(ring, RING_COUNT), count);
    axil_write(ring_reg(ring, RING_MODE), {19'd0, 5'(weight), 7'd0, chain});
    axil_write(ring_reg(ring, RING_IRQ_MASK), 32'h3);
    if (enable) axil_write(ring_reg(ring, RING_CONTROL), 32'h1);
  endtask

  task automatic setup_msi(int unsigned ring, bit enable = 1'b1);
    /*verilator no_inline_task*/
    longint unsigned address = msi_base + 64 * ring + 4 * (ring % 4);
    ring_msi_data[ring] = 32'hC0DE_0000 | ring;
    u_monitor.set_msi(ring, enable, address, ring_msi_data[ring]);
    axil_write(ring_reg(ring, RING_MSI_ADDR_LO), address[31:0]);
    axil_write(ring_reg(ring, RING_MSI_ADDR_HI), {16'd0, address[47:32]});
    axil_write(ring_reg(ring, RING_MSI_DATA), ring_msi_data[ring]);
    axil_write(ring_reg(ring, RING_MSI_CONTROL), {31'd0, enable});
  endtask

  task automatic doorbell(int unsigned ring);
    /*verilator no_inline_task*/
    axil_write(ring_reg(ring, RING_DOORBELL), 32'h1);
  endtask

  // ==========================================================================
  // JOBS
  // ==========================================================================
  typedef struct {
    int unsigned     ring;
    longint unsigned descriptor;
    longint unsigned param;
    int              opcode;
    bit              chain_mode;
    int              expect_code;    // checked besides the model, -1 when the model alone decides
    int              forced_code;    // a code the model cannot see, -1 for none
    int              expect_corrected;
    longint          expect_error_address;  // of a forced failure, -1 leaves the model's 0
    longint unsigned output_address;
    longint unsigned output_bytes;
    longint unsigned fault_line;     // a read fault injected by rule, 0 for none
    bit              checked;
    bit              revoked;        // taken back by software before it completed
  } job_t;

  job_t            jobs[longint unsigned];  // by descriptor address, latest posting
  int unsigned     completion_cursor = 0;
  int unsigned     jobs_checked = 0;
  longint unsigned completion_order[$];
  int unsigned     last_job_id_code;
  int unsigned     last_job_flags;

  typedef struct {
    int              key0;           // key sets, -1 when absent
    int              key1;
    int              rowid;
    int unsigned     width0;
    int unsigned     width1;
    int unsigned     rowid_width;
    bit              signed0;
    bit              signed1;
    bit              nulls;          // pages carry null bitmaps
    int unsigned     rows_per_page;
    bit              records;
    bit              record_nulls;
    longint unsigned rowid_base;
  } side_t;

  function automatic side_t side_default(int key0, int unsigned width = 64);
    /*verilator no_inline_task*/
    side_t side;
    side.key0 = key0;
    side.key1 = -1;
    side.rowid = -1;
    side.width0 = width;
    side.width1 = width;
    side.rowid_width = 64;
    side.signed0 = 1'b0;
    side.signed1 = 1'b0;
    side.nulls = 1'b0;
    side.rows_per_page = 512;
    side.records = 1'b0;
    side.record_nulls = 1'b0;
    side.rowid_base = 0;
    return side;
  endfunction

  function automatic longint unsigned place_column(int set, int unsigned width, bit nulls,
                                                   int unsigned rows_per_page,
                                                   output longint unsigned bytes);
    /*verilator no_inline_task*/
    longint unsigned address;
    bytes = rh_column_bytes(rh_keys_count(set), width, nulls, rows_per_page);
    address = allocate(bytes);
    void'(rh_column_write(address, set, width, nulls, rows_per_page));
    return address;
  endfunction

  // Places side A of a job and returns its configuration bits.
  function automatic longint unsigned place_side_a(longint unsigned param, side_t side);
    /*verilator no_inline_task*/
    longint unsigned config_bits = 0;
    longint unsigned address;
    longint unsigned bytes;
    int unsigned rows = rh_keys_count(side.key0);
    rh_param_set_rowid_base(param, 0, side.rowid_base);
    if (side.key1 >= 0) config_bits |= CFG_KEY1_ENABLE;
    if (side.records) begin
      int unsigned record_bytes = (side.key1 >= 0) ? 24 : 16;
      address = allocate(rows * record_bytes);
      bytes = rh_records_write(address, side.key0, side.key1, side.rowid, side.rowid_base,
                               side.width0, side.signed0);
      rh_param_set_column(param, 0, 0, address, bytes);
      config_bits |= CFG_SIDE_A_RECORDS;
      if (side.record_nulls) begin
        address = allocate(rows);
        bytes = rh_null_array_write(address, side.key0, side.key1);
        rh_param_set_column(param, 0, 1, address, bytes);
        config_bits |= CFG_SIDE_A_NULLS;
      end
      return config_bits;
    end
    if (side.signed0) config_bits |= CFG_KEY0_SIGNED;
    if (side.signed1) config_bits |= CFG_KEY1_SIGNED;
    address = place_column(side.key0, side.width0, side.nulls, side.rows_per_page, bytes);
    rh_param_set_column(param, 0, 0, address, bytes);
    if (side.key1 >= 0) begin
      address = place_column(side.key1, side.width1, side.nulls, side.rows_per_page, bytes);
      rh_param_set_column(param, 0, 1, address, bytes);
    end
    if (side.rowid >= 0) begin
      address = place_column(side.rowid, side.rowid_width, 1'b0, side.rows_per_page, bytes);
      rh_param_set_column(param, 0, 2, address, bytes);
      config_bits |= CFG_SIDE_A_ROWID_COL;
    end
    return config_bits;
  endfunction

  // Exact bytes a PROBE writes, counted here from the key sets. The two sides are compared
  // on normalized keys, and a null key on either side never match_count.
  typedef bit [127:0] pair_t;
  int unsigned table_counts[pair_t];

  function automatic pair_t normalized_pair(side_t side, int index, output bit is_null);
    /*verilator no_inline_task*/
    longint unsigned key0;
    longint unsigned key1 = 0;
    is_null = rh_keys_is_null(side.key0, index) != 0;
    key0 = rh_normalize(rh_keys_value(side.key0, index), side.width0, side.signed0);
    if (side.key1 >= 0) begin
      is_null = is_null || rh_keys_is_null(side.key1, index) != 0;
      if (side.records) key1 = rh_normalize(rh_keys_value(side.key1, index), side.width0,
                                            side.signed0);
      else key1 = rh_normalize(rh_keys_value(side.key1, index), side.width1, side.signed1);
    end
    return {key1, key0};
  endfunction

  function automatic void table_add(side_t side, bit new_table);
    /*verilator no_inline_task*/
    if (new_table) table_counts.delete();
    for (int i = 0; i < rh_keys_count(side.key0); i++) begin
      bit is_null;
      pair_t pair = normalized_pair(side, i, is_null);
      if (!is_null) begin
        if (table_counts.exists(pair)) table_counts[pair]++;
        else table_counts[pair] = 1;
      end
    end
  endfunction

  function automatic longint unsigned probe_bytes(side_t side, int join_kind);
    /*verilator no_inline_task*/
    longint unsigned total = 0;
    for (int i = 0; i < rh_keys_count(side.key0); i++) begin
      bit is_null;
      pair_t pair = normalized_pair(side, i, is_null);
      int unsigned match_count = (!is_null && table_counts.exists(pair)) ? table_counts[pair] : 0;
      case (join_kind)
        JOIN_INNER: total += 16 * match_count;
        JOIN_SEMI:  total += (match_count != 0) ? 8 : 0;
        default:    total += (match_count == 0) ? 8 : 0;
      endcase
    end
    return total;
  endfunction

  function automatic longint unsigned new_param(longint unsigned hash_seed);
    /*verilator no_inline_task*/
    longint unsigned param = allocate(512);
    rh_param_clear(param);
    rh_param_set_seed(param, hash_seed);
    return param;
  endfunction

  // Writes a descriptor and posts it. In chain mode next is the link in BUFFER2.
  function automatic longint unsigned post_descriptor(int unsigned ring,
                                                      longint unsigned descriptor,
                                                      longint unsigned next, int opcode,
                                                      int join_kind, longint unsigned param,
                                                      longint unsigned output_address,
                                                      longint unsigned output_bytes,
                                                      bit ioc = 1'b0, bit new_table = 1'b0,
                                                      bit release_table = 1'b0,
                                                      int expect_code = -1);
    /*verilator no_inline_task*/
    job_t job;
    longint unsigned control;
    control = rh_desc_control(opcode, join_kind, ioc, ring_chain[ring], new_table, release_table);
    if (ring_chain[ring]) begin
      rh_param_set_output(param, 0, output_address, output_bytes);
      rh_desc_write(descriptor, control, param, next, 64'hBEEF_0000 + ring_posted[ring]);
    end else begin
      rh_param_set_output(param, 0, 0, output_bytes);
      rh_desc_write(descriptor, control, param, output_address, 64'hBEEF_0000 + ring_posted[ring]);
    end
    // Regions of an earlier posting stay allowed, because an aborted job's writes may
    // still be draining when software reuses the slot.
    if (jobs.exists(descriptor) && jobs[descriptor].checked) u_monitor.remove_regions(descriptor);
    if (opcode == OP_PROBE && output_bytes != 0) begin
      u_monitor.add_region(descriptor, output_address, output_bytes);
    end
    job.ring = ring;
    job.descriptor = descriptor;
    job.param = param;
    job.opcode = opcode;
    job.chain_mode = ring_chain[ring];
    job.expect_code = expect_code;
    job.forced_code = -1;
    job.expect_corrected = 0;
    job.expect_error_address = -1;
    job.output_address = output_address;
    job.output_bytes = output_bytes;
    job.fault_line = 0;
    job.checked = 1'b0;
    job.revoked = 1'b0;
    jobs[descriptor] = job;
    rh_desc_post(descriptor);
    u_monitor.post(descriptor, ring);
    u_coverage.note_job(descriptor, param, ring);
    ring_posted[ring]++;
    return descriptor;
  endfunction

  // Posts a job at the ring's next slot, or at the chain's tail with a fresh tail behind it.
  function automatic longint unsigned post_job(int unsigned ring, int opcode, int join_kind,
                                               longint unsigned param,
                                               longint unsigned output_address,
                                               longint unsigned output_bytes, bit ioc = 1'b0,
                                               bit new_table = 1'b0, bit release_table = 1'b0,
                                               int expect_code = -1);
    /*verilator no_inline_task*/
    longint unsigned descriptor;
    longint unsigned next = 0;
    if (ring_chain[ring]) begin
      next = allocate(64);
      rh_desc_write(next, 0, 0, 0, 0);
      descriptor = chain_tail[ring];
      chain_tail[ring] = next;
    end else begin
      descriptor = ring_base[ring] + 64 * ring_index[ring];
      ring_index[ring] = (ring_index[ring] + 1) % ring_count[ring];
    end
    return post_descriptor(ring, descriptor, next, opcode, join_kind, param, output_address,
                           output_bytes, ioc, new_table, release_table, expect_code);
  endfunction

  // BUILD of side A into the table
  function automatic longint unsigned post_build(int unsigned ring, side_t side,
                                                 longint unsigned hash_seed, bit new_table,
                                                 bit ioc = 1'b0, int expect_code = -1);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(hash_seed);
    rh_param_set_config(param, place_side_a(param, side));
    return post_job(ring, OP_BUILD, JOIN_INNER, param, 0, 0, ioc, new_table, 1'b0, expect_code);
  endfunction

  function automatic longint unsigned post_probe(int unsigned ring, side_t side,
                                                 longint unsigned hash_seed, int join_kind,
                                                 bit release_table, bit ioc = 1'b0,
                                                 int expect_code = -1,
                                                 longint unsigned extra_bytes = 0);
    /*verilator no_inline_task*/
    longint unsigned param = new_param(hash_seed);
    longint unsigned bytes = probe_bytes(side, join_kind) + extra_bytes;
    longint unsigned output_address = allocate(bytes == 0 ? 64 : bytes);
    rh_param_set_config(param, place_side_a(param, side));
    rh_mem_fill(output_address, (bytes + 63) & ~64'h3F, 8'hA5);
    return post_job(ring, OP_PROBE, join_kind, param, output_address, bytes, ioc, 1'b0,
                    release_table, expect_code);
  endfunction

  // ==========================================================================
  // COMPLETIONS
  // ==========================================================================
  // Checks one completed job against the model, in completion order.
  function automatic void check_job(longint unsigned descriptor);
    /*verilator no_inline_task*/
    job_t job;
    int id;
    int mismatches;
    int unsigned status_word;
    if (!jobs.exists(descriptor)) begin
      error($sformatf("completion of unknown descriptor %h", descriptor));
      return;
    end
    job = jobs[descriptor];
    if (job.revoked) begin
      note($sformatf("status write to %h issued before software took it back", descriptor));
      return;
    end
    status_word = rh_desc_status_word(descriptor);
    if (job.fault_line != 0) rh_mem_set_response(job.fault_line, 0, SLVERR);
    if (job.forced_code >= 0) id = rh_job_predict_forced(job.ring, descriptor, job.chain_mode,
                                                         job.forced_code);
    else id = rh_job_predict(job.ring, descriptor, job.chain_mode);
    if (job.fault_line != 0) rh_mem_set_response(job.fault_line, 0, OKAY);
    rh_job_expect_corrected(id, job.expect_corrected);
    if (job.expect_error_address >= 0) rh_job_expect_error_address(id, job.expect_error_address);
    closure_prepare(descriptor, id);
    contain_prepare(descriptor, id);
    mismatches = rh_job_check(id);
    u_coverage.sample_completion(descriptor, status_word);
    if (mismatches != 0) begin
      error($sformatf("ring %0d job at %h: %0d mismatches against the model (status %h, model %h)",
                      job.ring, descriptor, mismatches, status_word, rh_job_status_word(id)));
    end
    if (job.expect_code >= 0 && status_word[7:0] != job.expect_code) begin
      error($sformatf("ring %0d job at %h completed with code %h, the test expects %h", job.ring,
                      descriptor, status_word[7:0], job.expect_code));
    end
    if (job.expect_code >= 0 && rh_job_code(id) != job.expect_code) begin
      error($sformatf("model predicts code %h for the job at %h, the test expects %h",
                      rh_job_code(id), descriptor, job.expect_code));
    end
    jobs_checked++;
    jobs[descriptor].checked = 1'b1;
    last_job_id_code = status_word[7:0];
    last_job_flags = status_word[15:8];
    completion_order.push_back(descriptor);
    rh_job_free(id);
  endfunction

  // Waits for count more good status writes and checks each job in completion order.
  task automatic complete_jobs(int unsigned count, longint unsigned limit = 300_000);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned seen = 0;
    while (seen < count) begin
      if (completion_cursor < u_monitor.completions.size()) begin
        longint unsigned address = u_monitor.completions[completion_cursor].address;
        int unsigned ring = u_monitor.completions[completion_cursor].ring;
        logic [1:0] resp = u_monitor.completions[completion_cursor].resp;
        completion_cursor++;
        if (resp == OKAY) begin
          ring_good[ring]++;
          check_job(address);
          seen++;
        end else begin
          note($sformatf("status write to %h answered %0d", address, resp));
        end
      end else begin
        @(posedge clk);
        if (cycle - start > limit) begin
          error($sformatf("%0d of %0d completions after %0d cycles", seen, count, limit));
          dump_rings();
          finish_test();
        end
      end
    end
  endtask

  // Polls JOBS_DONE until the ring has count good completions.
  task automatic poll_jobs_done(int unsigned ring, int unsigned count,
                                longint unsigned limit = 300_000);
    /*verilator no_inline_task*/
    logic [31:0] done;
    longint unsigned start = cycle;
    do begin
      axil_read(ring_reg(ring, RING_JOBS_DONE), done);
      if (cycle - start > limit) begin
        error($sformatf("ring %0d JOBS_DONE %0d, waiting for %0d", ring, done, count));
        return;
      end
      if (done != count) wait_cycles(50);
    end while (done != count);
  endtask

  task automatic dump_rings();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] done;
    report_progress();
    axil_read(REG_STATUS, status);
    $display("global STATUS %h", status);
    for (int r = 0; r < NUM_RINGS; r++) begin
      axil_read(ring_reg(r, RING_STATUS), status);
      axil_read(ring_reg(r, RING_HEAD), head);
      axil_read(ring_reg(r, RING_JOBS_DONE), done);
      $display("ring %0d STATUS %h HEAD %0d JOBS_DONE %0d posted %0d", r, status, head, done,
               ring_posted[r]);
    end
  endtask

  task automatic check_jobs_done();
    /*verilator no_inline_task*/
    for (int r = 0; r < NUM_RINGS; r++) begin
      axil_expect(ring_reg(r, RING_JOBS_DONE), ring_good[r]);
    end
  endtask

  task automatic wait_ring_idle(int unsigned ring, longint unsigned limit = 200_000);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      axil_read(ring_reg(ring, RING_STATUS), status);
      if (cycle - start > limit) begin
        error($sformatf("ring %0d status %h never went idle", ring, status));
        return;
      end
    end while (status[RING_RUNNING] || status[RING_RESET_BUSY]);
  endtask

  task automatic finish_test();
    /*verilator no_inline_task*/
    wait_cycles(200);

    // Every input row of a completed SORT or PARTITION left it exactly once, also in the runs
    // that completed their jobs without these checks
    sort_check_done();
    verify_op_jobs();
    if (u_mem.protocol_errors != 0) error("AXI protocol errors seen by the memory model");
    if (u_monitor.failures != 0) error($sformatf("%0d monitor failures", u_monitor.failures));
    if (rh_model_mismatches() != 0) begin
      error($sformatf("%0d model mismatches in total", rh_model_mismatches()));
    end
    $display("jobs checked %0d, read bursts %0d, write bursts %0d, peak reads outstanding %0d",
             jobs_checked, u_mem.read_bursts, u_mem.write_bursts, u_mem.reads_outstanding_peak);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s with %0d errors", test_name, errors);
    $finish;
  endtask

  // Every task and function of the bench carries no_inline_task, so that it is compiled once
  // as a C++ function of its own. Inlined, each test became one coroutine of several
  // megabytes, which the C++ compiler cannot split and which held up the whole build. The
  // functions that the always blocks call (error, report_progress) stay inline, because the
  // simulator orders an always block by the variables it sees in its own body. A task that
  // ends its forked processes with disable fork must stay inline too, because out of line
  // such tasks hung in the hash table bench.
  `include "rh_top_tests.svh"
  `include "rh_top_part_tests.svh"
  `include "rh_top_sort_tests.svh"
  `include "rh_top_sort_rate_tests.svh"
  `include "rh_top_mix_tests.svh"
  `include "rh_top_recovery_tests.svh"
  `include "rh_top_ras_tests.svh"
  `include "rh_top_closure_tests.svh"
  `include "rh_top_corner_tests.svh"
  `include "rh_top_edge_tests.svh"
  `include "rh_top_contain_tests.svh"
  `include "rh_top_reset_irq_tests.svh"
  `include "rh_top_contain2_tests.svh"
  `include "rh_top_contain3_tests.svh"
  `include "rh_top_recovery2_tests.svh"
  `include "rh_top_splice_reset_tests.svh"
  `include "rh_top_soft_lines_tests.svh"
  `include "rh_top_reset_hold_tests.svh"
  `include "rh_top_merge_stress_tests.svh"
  `include "rh_top_soft_access_tests.svh"
  `include "rh_top_soft_flag_tests.svh"

  // ==========================================================================
  // MAIN
  // ==========================================================================
  initial begin
    int unsigned latency = 200;
    int unsigned write_latency;
    int unsigned backpressure = 85;
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("ready=%d", backpressure));
    u_mem.set_seed(seed);
    u_mem.read_latency = latency;
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = latency / 4;
    u_mem.write_latency = write_latency;
    u_mem.set_backpressure(backpressure);
    rh_mem_reset();
    rh_model_reset();
    heap_next = 64'h0000_0A00_0000_0000 + 64'(seed) * 64'h1_0000_0000;
    apply_reset();
    begin
      bit found;
      run_part_test(test_name, found);
      if (!found) run_sort_test(test_name, found);
      if (!found) run_sort_rate_test(test_name, found);
      if (!found) run_mix_test(test_name, found);
      if (!found) run_recovery_test(test_name, found);
      if (!found) run_ras_test(test_name, found);
      if (!found) run_closure_test(test_name, found);
      if (!found) run_signed_recovery_test(test_name, found);
      if (!found) run_corner_test(test_name, found);
      if (!found) run_edge_test(test_name, found);
      if (!found) run_contain_test(test_name, found);
      if (!found) run_reset_irq_test(test_name, found);
      if (!found) run_contain2_test(test_name, found);
      if (!found) run_contain3_test(test_name, found);
      if (!found) run_recovery2_test(test_name, found);
      if (!found) run_splice_reset_test(test_name, found);
      if (!found) run_soft_lines_test(test_name, found);
      if (!found) run_reset_hold_test(test_name, found);
      if (!found) run_merge_stress_test(test_name, found);
      if (!found) run_soft_access_test(test_name, found);
      if (!found) run_soft_flag_test(test_name, found);
      if (!found) run_test(test_name);
    end
    finish_test();
  end

endmodule
