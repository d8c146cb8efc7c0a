// Manager port monitor for descriptor ownership, write regions and ordering.
module rh_top_monitor #(
    parameter int unsigned ID_W      = 3,
    parameter int unsigned ADDR_W    = 48,
    parameter int unsigned NUM_RINGS = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 awvalid,
    input logic                 awready,
    input logic [     ID_W-1:0] awid,
    input logic [   ADDR_W-1:0] awaddr,
    input logic [          7:0] awlen,
    input logic                 wvalid,
    input logic                 wready,
    input logic [        511:0] wdata,
    input logic [         63:0] wstrb,
    input logic                 bvalid,
    input logic                 bready,
    input logic [     ID_W-1:0] bid,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic [     ID_W-1:0] arid,
    input logic [   ADDR_W-1:0] araddr,
    input logic [          7:0] arlen,
    input logic                 rvalid,
    input logic                 rready,
    input logic [     ID_W-1:0] rid,
    input logic [        511:0] rdata,
    input logic [          1:0] rresp,
    input logic [NUM_RINGS-1:0] irq_ring,
    input logic                 soft_reset_answer  // the CONTROL write that sets SOFT_RESET is answered
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam logic [63:0] STATUS_STROBE = 64'h0000_0000_FFFF_FFFF;
  localparam int unsigned SOFT_READ_ALLOWANCE = 4;  // cycles after the answer with ARREADY high

  typedef enum int {
    WRITE_DATA,
    WRITE_STATUS,
    WRITE_MSI
  } write_kind_e;

  typedef struct {
    int unsigned     ring;
    bit              posted;
    bit              read_owned;
    bit              status_issued;
    bit              status_done;
    int unsigned     postings;
    longint unsigned status_cycle;
  } descriptor_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned owner;  // descriptor address
    bit              closed; // an aborted job's buffer, drained but never written anew
  } region_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
    write_kind_e     kind;
    int unsigned     ring;
    bit              w_done;
    bit              late;    // a status or MSI line issued after a soft reset answer
  } write_t;

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
  } read_t;

  typedef struct {
    longint unsigned address;
    int unsigned     ring;
    logic [1:0]      resp;
    longint unsigned cycle;
    longint unsigned stamp;
  } completion_t;

  typedef struct {
    int unsigned     ring;
    logic [1:0]      resp;
    longint unsigned cycle;
  } msi_event_t;

  // STATE
  longint unsigned cycle = 0;
  int unsigned     failures = 0;
  descriptor_t     descriptors[longint unsigned];
  region_t         regions[$];
  write_t          writes[$];
  read_t           reads[NUM_IDS][$];
  completion_t     completions[$];
  msi_event_t      msi_events[$];
  bit              msi_enabled[NUM_RINGS] = '{default: 0};
  longint unsigned msi_address[NUM_RINGS] = '{default: 0};
  logic [31:0]     msi_data[NUM_RINGS] = '{default: 0};
  int unsigned     msi_causes[NUM_RINGS] = '{default: 0};
  int unsigned     msi_count[NUM_RINGS] = '{default: 0};
  int unsigned     status_count[NUM_RINGS] = '{default: 0};
  int unsigned     data_write_bursts = 0;
  bit              enabled = 1'b1;
  bit              quiet = 1'b0;  // failures counted and printed as notes, not as failure lines

  // Soft reset window, from the cycle after the answer to the next posting
  bit              soft_window = 1'b0;
  longint unsigned strobe_once_address = '1;  // one status line with other strobes
  logic [63:0]     strobe_once = '0;
  bit              soft_aw_held = 1'b0;  // write address presented in the answer cycle
  bit              soft_w_held = 1'b0;   // W beat presented in the answer cycle
  bit              soft_msi_out[NUM_RINGS] = '{default: 0};  // MSI without a response at the answer
  int unsigned     soft_msi_late[NUM_RINGS] = '{default: 0};

  // Reads after a soft reset answer, until nothing is outstanding
  bit              soft_reads = 1'b0;
  bit              soft_ar_waiting = 1'b0;  // an AR presented and not taken in the last cycle
  int unsigned     soft_read_high = 0;      // cycles after the answer with ARREADY high

  // TESTBENCH FUNCTIONS
  function automatic void fail(string text);
    failures++;
    if (!quiet) $display("TEST FAILED: monitor at cycle %0d: %s", cycle, text);
    else $display("[%0d] monitor: %s", cycle, text);
  endfunction

  function automatic void post(longint unsigned address, int unsigned ring);
    descriptor_t entry;
    if (descriptors.exists(address)) entry = descriptors[address];
    else entry.postings = 0;
    entry.ring = ring;
    soft_window = 1'b0;
    entry.posted = 1'b1;
    entry.read_owned = 1'b0;
    entry.status_issued = 1'b0;
    entry.status_done = 1'b0;
    entry.postings++;
    descriptors[address] = entry;
  endfunction

  // Software took the descriptor back, so the engine must not write it.
  function automatic void revoke(longint unsigned address);
    if (descriptors.exists(address)) descriptors[address].posted = 1'b0;
  endfunction

  function automatic void add_region(longint unsigned owner, longint unsigned low,
                                     longint unsigned bytes);
    region_t entry;
    if (bytes == 0) return;
    entry.low = low;
    entry.high = low + bytes;
    entry.owner = owner;
    entry.closed = 1'b0;
    regions.push_back(entry);
  endfunction

  function automatic void close_regions(longint unsigned owner);
    foreach (regions[i]) if (regions[i].owner == owner) regions[i].closed = 1'b1;
  endfunction

  function automatic void remove_regions(longint unsigned owner);
    for (int i = regions.size() - 1; i >= 0; i--) begin
      if (regions[i].owner == owner) regions.delete(i);
    end
  endfunction

  function automatic void set_msi(int unsigned ring, bit enable, longint unsigned address,
                                  logic [31:0] data);
    msi_enabled[ring] = enable;
    msi_address[ring] = address;
    msi_data[ring] = data;
  endfunction

  function automatic void note_register_write(int unsigned ring);
    msi_causes[ring]++;
  endfunction

  function automatic void clear_causes();
    foreach (msi_causes[r]) msi_causes[r] = 0;
  endfunction

  // The next status write to this descriptor must carry these strobes instead
  function automatic void expect_status_strobe_once(longint unsigned address, logic [63:0] strobe);
    strobe_once_address = address;
    strobe_once = strobe;
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < NUM_IDS; i++) reads[i].delete();
    writes.delete();
    clear_causes();
    soft_window = 1'b0;
    soft_aw_held = 1'b0;
    soft_w_held = 1'b0;
    soft_reads = 1'b0;
    soft_ar_waiting = 1'b0;
  endfunction

  function automatic bit reads_outstanding();
    for (int i = 0; i < NUM_IDS; i++) if (reads[i].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned outstanding_status(int unsigned ring);
    int unsigned total = 0;
    foreach (writes[i]) if (writes[i].kind == WRITE_STATUS && writes[i].ring == ring) total++;
    return total;
  endfunction

  function automatic int unsigned outstanding_ring_writes();
    return writes.size();
  endfunction

  // CLASSIFICATION
  function automatic int msi_ring(longint unsigned line);
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (msi_enabled[r] && (msi_address[r] & ~64'h3F) == line) return r;
    end
    return -1;
  endfunction

  function automatic bit overlaps_owner(longint unsigned owner, longint unsigned low,
                                        longint unsigned high);
    foreach (regions[i]) begin
      if (regions[i].owner == owner && low < regions[i].high && regions[i].low < high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit byte_allowed(longint unsigned address);
    foreach (regions[i]) begin
      if (address >= regions[i].low && address < regions[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // True when one region holds every byte from low to high, which settles most beats in one
  // walk of the regions instead of one walk per byte
  function automatic bit span_allowed(longint unsigned low, longint unsigned high);
    foreach (regions[i]) begin
      if (low >= regions[i].low && high < regions[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ADDRESS CHANNELS
  always @(posedge clk) begin
    if (!rst_n || !enabled) begin
      if (!rst_n) reset_state();
    end else begin
      cycle++;

      // Descriptor reads
      if (arvalid && arready) begin
        automatic read_t item;
        item.address = longint'(araddr);
        item.beats = int'(arlen) + 1;
        item.beat = 0;
        reads[arid].push_back(item);
        for (int beat = 0; beat < item.beats; beat++) begin
          automatic longint unsigned line = item.address + 64 * beat;
          if (descriptors.exists(line) && descriptors[line].status_issued &&
              !descriptors[line].status_done) begin
            fail($sformatf("descriptor %h read while its status write lacks a response", line));
          end
        end
      end

      if (rvalid && rready) begin
        if (reads[rid].size() == 0) begin
          fail($sformatf("R beat on ID %0d with no read outstanding", rid));
        end else begin
          automatic longint unsigned line = reads[rid][0].address + 64 * reads[rid][0].beat;
          if (descriptors.exists(line)) begin
            if (rresp != 2'd0) msi_causes[descriptors[line].ring]++;
            else if (rdata[31] && descriptors[line].posted && !descriptors[line].status_issued)
              descriptors[line].read_owned = 1'b1;
          end
          reads[rid][0].beat++;
          if (reads[rid][0].beat == reads[rid][0].beats) void'(reads[rid].pop_front());
        end
      end

      // Write address
      if (awvalid && awready) begin
        automatic write_t item;
        automatic longint unsigned address = longint'(awaddr);
        automatic int ring_of_msi = msi_ring(address);
        automatic bit held = soft_window && soft_aw_held;
        item.id = awid;
        item.address = address;
        item.beats = int'(awlen) + 1;
        item.beat = 0;
        item.w_done = 1'b0;
        item.ring = 0;
        item.late = 1'b0;
        if (held) soft_aw_held = 1'b0;

        // After a soft reset answer only a held address or a status or MSI line is accepted,
        // and the line's beats are checked for strobes below. The descriptor was revoked at the
        // answer, so such a line counts as no completion.
        if (soft_window && awlen == 0 && (descriptors.exists(address) || ring_of_msi >= 0)) begin
          item.kind = descriptors.exists(address) ? WRITE_STATUS : WRITE_MSI;
          item.ring = descriptors.exists(address) ? descriptors[address].ring : ring_of_msi;
          item.late = 1'b1;

          // A ring has one MSI in flight at most, so only one taken before the answer is left
          if (item.kind == WRITE_MSI) begin
            soft_msi_late[item.ring]++;
            if (soft_msi_out[item.ring]) begin
              fail($sformatf("MSI of ring %0d after the soft reset answer, with one in flight at the answer",
                             item.ring));
            end else if (soft_msi_late[item.ring] > 1) begin
              fail($sformatf("MSI %0d of ring %0d after the soft reset answer",
                             soft_msi_late[item.ring], item.ring));
            end
          end
        end else if (soft_window) begin
          item.kind = WRITE_DATA;
          data_write_bursts++;
          if (!held) fail($sformatf("data write address %h accepted after the soft reset answer",
                                    address));
        end else if (awlen == 0 && descriptors.exists(address)) begin
          automatic descriptor_t entry = descriptors[address];
          item.kind = WRITE_STATUS;
          item.ring = entry.ring;
          if (!entry.posted) fail($sformatf("status write to descriptor %h not posted", address));
          else if (entry.status_issued)
            fail($sformatf("second status write to descriptor %h for one posting", address));
          else if (!entry.read_owned)
            fail($sformatf("status write to descriptor %h not read as owned", address));
          foreach (writes[i]) begin
            if (writes[i].kind == WRITE_DATA &&
                overlaps_owner(address, writes[i].address, writes[i].address + 64 * writes[i].beats))
            begin
              fail($sformatf("status write to %h issued before the data write at %h has its B",
                             address, writes[i].address));
            end
          end
          descriptors[address].status_issued = 1'b1;
          descriptors[address].status_cycle = cycle;
        end else if (awlen == 0 && ring_of_msi >= 0) begin
          item.kind = WRITE_MSI;
          item.ring = ring_of_msi;
          if (msi_causes[ring_of_msi] == 0) begin
            fail($sformatf("MSI of ring %0d with no status response or register write before it",
                           ring_of_msi));
          end
          msi_causes[ring_of_msi] = 0;
        end else begin
          item.kind = WRITE_DATA;
          data_write_bursts++;
          foreach (regions[i]) begin
            if (regions[i].closed && address < regions[i].high &&
                regions[i].low < address + 64 * item.beats) begin
              fail($sformatf("new write at %h to the buffer of a job aborted by soft reset",
                             address));
            end
          end
        end
        writes.push_back(item);
      end

      // Write data, in write address order
      if (wvalid && wready) begin
        automatic int index = -1;
        foreach (writes[i]) begin
          if (!writes[i].w_done) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          fail("W beat before its write address");
        end else if (soft_window) begin
          // Only a beat presented in the answer cycle may still carry bytes
          if (soft_w_held) soft_w_held = 1'b0;
          else if (wstrb != '0) begin
            fail($sformatf("W beat to %h with strobes %h after the soft reset answer",
                           writes[index].address + 64 * writes[index].beat, wstrb));
          end
          writes[index].beat++;
          if (writes[index].beat == writes[index].beats) writes[index].w_done = 1'b1;
        end else begin
          automatic write_t item = writes[index];
          automatic longint unsigned line = item.address + 64 * item.beat;
          case (item.kind)
            WRITE_STATUS: begin
              if (line == strobe_once_address) begin
                if (wstrb != strobe_once) begin
                  fail($sformatf("status write strobe %h, expected %h", wstrb, strobe_once));
                end
                strobe_once_address = '1;
              end else if (wstrb != STATUS_STROBE) begin
                fail($sformatf("status write strobe %h", wstrb));
              end
              if (wdata[31] || wdata[30:24] != 0 || wdata[63:32] != 0) begin
                fail($sformatf("status word %h or reserved bytes %h not as specified",
                               wdata[31:0], wdata[63:32]));
              end
            end
            WRITE_MSI: begin
              automatic int unsigned offset = msi_address[item.ring] & 64'h3F;
              if (wstrb != (64'hF << offset)) fail($sformatf("MSI strobe %h", wstrb));
              if (wdata[8*offset+:32] != msi_data[item.ring]) begin
                fail($sformatf("MSI data %h, expected %h", wdata[8*offset+:32],
                               msi_data[item.ring]));
              end
            end
            default: begin
              automatic int first = 0;
              automatic int last = 63;
              while (first < 64 && !wstrb[first]) first++;
              while (last >= 0 && !wstrb[last]) last--;
              if (first < 64 && !span_allowed(line + first, line + last)) begin
                for (int b = first; b <= last; b++) begin
                  if (wstrb[b] && !byte_allowed(line + b)) begin
                    fail($sformatf("data write to %h outside every job buffer", line + b));
                    break;
                  end
                end
              end
            end
          endcase
          writes[index].beat++;
          if (writes[index].beat == writes[index].beats) writes[index].w_done = 1'b1;
        end
      end

      // Write response, in order within one ID
      if (bvalid && bready) begin
        automatic int index = -1;
        foreach (writes[i]) begin
          if (writes[i].id == bid) begin
            index = i;
            break;
          end
        end
        if (index < 0 || !writes[index].w_done) begin
          fail($sformatf("B on ID %0d with no completed write", bid));
        end else begin
          automatic write_t item = writes[index];
          writes.delete(index);
          if (!item.late && item.kind == WRITE_STATUS) begin
            automatic completion_t done;
            descriptors[item.address].status_done = 1'b1;
            done.address = item.address;
            done.ring = item.ring;
            done.resp = bresp;
            done.cycle = cycle;
            done.stamp = $time;
            completions.push_back(done);
            // A status response after the answer raises no flag
            if (!soft_window) msi_causes[item.ring]++;
            status_count[item.ring]++;
          end else if (!item.late && item.kind == WRITE_MSI) begin
            automatic msi_event_t msi;
            msi.ring = item.ring;
            msi.resp = bresp;
            msi.cycle = cycle;
            msi_events.push_back(msi);
            msi_count[item.ring]++;
            if (bresp != 2'd0) msi_causes[item.ring]++;
          end
        end
      end

      // A read already requested may still be presented until ARREADY has been high in four
      // cycles after the answer. The rule ends in the first cycle with nothing outstanding,
      // because the soft reset can end from then on and the rings fetch again.
      if (soft_reads) begin
        if (arready) soft_read_high++;
        if (arvalid && !soft_ar_waiting && soft_read_high > SOFT_READ_ALLOWANCE) begin
          fail($sformatf("read address %h first presented after the soft reset answer, with ARREADY high in %0d cycles since",
                         araddr, soft_read_high));
        end
        if (!arvalid && !awvalid && !wvalid && !reads_outstanding() && writes.size() == 0) begin
          soft_reads = 1'b0;
        end
      end
      soft_ar_waiting = arvalid && !arready;

      // Soft reset answer
      if (soft_reset_answer) begin
        soft_window = 1'b1;
        soft_aw_held = awvalid && !awready;
        soft_w_held = wvalid && !wready;
        soft_reads = 1'b1;
        soft_read_high = 0;
        for (int r = 0; r < NUM_RINGS; r++) begin
          soft_msi_out[r] = 1'b0;
          soft_msi_late[r] = 0;
        end
        foreach (writes[i]) if (writes[i].kind == WRITE_MSI) soft_msi_out[writes[i].ring] = 1'b1;
      end
    end
  end

endmodule
