// AXI4 subordinate memory model backed by the C model memory.
module rh_axi_mem_model #(
    parameter int unsigned ID_W   = 3,
    parameter int unsigned ADDR_W = 48
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              awvalid,
    output logic              awready,
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              wvalid,
    output logic              wready,
    input  logic [     511:0] wdata,
    input  logic [      63:0] wstrb,
    input  logic              wlast,
    output logic              bvalid,
    input  logic              bready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    input  logic              arvalid,
    output logic              arready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [     511:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  import rh_model_pkg::*;

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned MAX_BEATS = 32;
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned STALL_LIMIT = 100_000;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // ERROR RULES
  typedef enum int {
    MATCH_RANGE,    // any beat in [low, high)
    MATCH_NTH       // the n-th burst on the channel, counted from 1
  } match_e;

  typedef enum int {
    BEAT_ALL,
    BEAT_LAST,
    BEAT_FIRST
  } beat_e;

  typedef struct {
    bit              write;
    match_e          match;
    longint unsigned low;
    longint unsigned high;
    longint unsigned nth;
    beat_e           beat;
    int unsigned     min_outstanding;
    logic [1:0]      resp;
    int              remaining;  // uses left, negative for no limit
  } error_rule_t;

  typedef struct {
    bit              write;
    longint unsigned address;
    logic [1:0]      resp;
    int unsigned     id;
    longint unsigned cycle;
    int unsigned     outstanding;  // reads in flight when the beat was sent
  } error_event_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned ready_cycle;
    longint unsigned number;       // burst count on its channel, from 1
    logic [1:0]      resp[MAX_BEATS];
  } burst_t;

  // CONFIGURATION
  int unsigned     read_latency = 200;
  int unsigned     write_latency = 200;
  int unsigned     read_latency_spread = 0;   // a burst waits up to this many cycles more
  int unsigned     write_latency_spread = 0;
  int unsigned     arready_percent = 100;
  int unsigned     awready_percent = 100;
  int unsigned     wready_percent = 100;
  int unsigned     rvalid_percent = 100;
  int unsigned     bvalid_percent = 100;
  bit              read_interleave = 1'b0;
  bit              reorder = 1'b1;
  bit              stop_on_protocol_error = 1'b1;

  // A write response held back while response_held is set, so that a test can release it in
  // the cycle it aims at. Responses behind it on its ID wait with it.
  bit              response_held = 1'b0;
  longint unsigned response_held_address = 0;

  // STATE
  longint unsigned cycle = 0;
  int unsigned     random_state = 32'h1234_5678;
  error_rule_t     rules[$];
  error_event_t    error_events[$];
  burst_t          read_queue[NUM_IDS][$];
  burst_t          write_address_queue[$];
  burst_t          write_response_queue[NUM_IDS][$];
  int unsigned     reads_outstanding = 0;
  int unsigned     reads_outstanding_peak = 0;
  int unsigned     writes_outstanding_peak = 0;  // bursts from AW to B
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  int unsigned     protocol_errors = 0;
  bit              r_active = 0;
  int unsigned     r_active_id = 0;
  bit              b_active = 0;
  int unsigned     r_stall_cycles = 0;
  int unsigned     b_stall_cycles = 0;
  logic [ID_W-1:0] last_arid;
  logic [ADDR_W-1:0] last_araddr;
  logic [7:0]      last_arlen;
  logic [ID_W-1:0] last_awid;
  logic [ADDR_W-1:0] last_awaddr;
  logic [7:0]      last_awlen;
  bit              ar_pending = 0;
  bit              aw_pending = 0;

  // Watched address ranges, for latency measurements
  longint unsigned watch_low[$];
  longint unsigned watch_high[$];
  longint unsigned watch_last_read[$];
  longint unsigned watch_first_read[$];
  longint unsigned watch_last_write[$];  // last B of a burst that starts in the range
  longint unsigned last_write_cycle[longint unsigned];

  // Bursts accepted inside the logged ranges, in acceptance order
  typedef struct {
    bit              write;
    longint unsigned address;
    int unsigned     beats;
    longint unsigned cycle;
  } log_entry_t;

  longint unsigned log_low[$];
  longint unsigned log_high[$];
  longint unsigned log_last_beat[$];  // cycle of the last W beat into each logged range
  log_entry_t      burst_log[$];

  // Damage to lines that the engine wrote and will read back, as another agent would do
  // between two passes. A line is chosen once its write beat lands: the first line that holds
  // four records of the chosen row identifiers in strictly ascending key order, after
  // damage_skip such lines. It is changed when the next read burst covering it is accepted,
  // so before its data are returned.
  typedef enum int {
    DAMAGE_SWAP,  // swap the first and last record of the line
    DAMAGE_KEY,   // overwrite the key of the second record with 0
    DAMAGE_HIGH   // overwrite the key of the second record with all ones
  } damage_e;

  bit              damage_armed = 1'b0;
  damage_e         damage_kind = DAMAGE_SWAP;
  longint unsigned damage_low[$];
  longint unsigned damage_high[$];
  longint unsigned damage_rowid_low = 0;
  longint unsigned damage_rowid_high = 0;
  longint unsigned damage_skip = 0;
  longint unsigned damage_lines_seen = 0;
  longint unsigned damage_line = 0;            // the chosen line, 0 until one is chosen
  longint unsigned damage_written_cycle = 0;
  longint unsigned damage_cycle = 0;           // when the damage was done, 0 before

  // CONFIGURATION FUNCTIONS
  function automatic void set_seed(int unsigned seed);
    random_state = seed ^ 32'h9E37_79B9;
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic void set_backpressure(int unsigned percent);
    arready_percent = percent;
    awready_percent = percent;
    wready_percent  = percent;
    rvalid_percent  = percent;
    bvalid_percent  = percent;
  endfunction

  function automatic void add_error(bit write, int match, longint unsigned low,
                                    longint unsigned high, longint unsigned nth, int beat,
                                    logic [1:0] resp, int remaining,
                                    int unsigned min_outstanding = 0);
    error_rule_t rule;
    rule.write = write;
    rule.match = match_e'(match);
    rule.low = low;
    rule.high = high;
    rule.nth = nth;
    rule.beat = beat_e'(beat);
    rule.resp = resp;
    rule.remaining = remaining;
    rule.min_outstanding = min_outstanding;
    rules.push_back(rule);
  endfunction

  function automatic void clear_errors();
    rules.delete();
    error_events.delete();
  endfunction

  function automatic int add_watch(longint unsigned low, longint unsigned high);
    watch_low.push_back(low);
    watch_high.push_back(high);
    watch_last_read.push_back(0);
    watch_first_read.push_back(0);
    watch_last_write.push_back(0);
    return watch_low.size() - 1;
  endfunction

  // Cycle of the last R beat or B response in a watched range
  function automatic longint unsigned watch_last_response(int index);
    return watch_last_write[index] > watch_last_read[index] ? watch_last_write[index] :
        watch_last_read[index];
  endfunction

  function automatic void add_log(longint unsigned low, longint unsigned high);
    log_low.push_back(low);
    log_high.push_back(high);
    log_last_beat.push_back(0);
  endfunction

  function automatic void clear_log();
    log_low.delete();
    log_high.delete();
    log_last_beat.delete();
    burst_log.delete();
  endfunction

  function automatic void note_write_beat(longint unsigned address);
    foreach (log_low[i]) begin
      if (address >= log_low[i] && address < log_high[i]) log_last_beat[i] = cycle;
    end
  endfunction

  // DAMAGE HOOK
  function automatic void arm_damage(int kind, longint unsigned rowid_low,
                                     longint unsigned rowid_high, longint unsigned skip);
    damage_armed = 1'b1;
    damage_kind = damage_e'(kind);
    damage_rowid_low = rowid_low;
    damage_rowid_high = rowid_high;
    damage_skip = skip;
    damage_lines_seen = 0;
    damage_line = 0;
    damage_written_cycle = 0;
    damage_cycle = 0;
  endfunction

  function automatic void add_damage_range(longint unsigned low, longint unsigned high);
    damage_low.push_back(low);
    damage_high.push_back(high);
  endfunction

  function automatic void clear_damage();
    damage_armed = 1'b0;
    damage_low.delete();
    damage_high.delete();
  endfunction

  function automatic bit damage_record_line(longint unsigned line);
    longint unsigned previous = 0;
    for (int record = 0; record < 4; record++) begin
      longint unsigned key = rh_mem_read_u64(line + 16 * record);
      longint unsigned rowid = rh_mem_read_u64(line + 16 * record + 8);
      if (rowid < damage_rowid_low || rowid >= damage_rowid_high) return 1'b0;
      if (key <= previous) return 1'b0;  // also keeps a null key, stored as 0, out of record 0
      previous = key;
    end
    return 1'b1;
  endfunction

  function automatic void damage_note_write(longint unsigned line);
    bit in_range = 1'b0;
    if (!damage_armed || damage_line != 0) return;
    foreach (damage_low[i]) if (line >= damage_low[i] && line < damage_high[i]) in_range = 1'b1;
    if (!in_range || !damage_record_line(line)) return;
    if (damage_lines_seen++ < damage_skip) return;
    damage_line = line;
    damage_written_cycle = cycle;
  endfunction

  function automatic void damage_note_read(longint unsigned address, int unsigned beats);
    bit [511:0] data;
    if (!damage_armed || damage_line == 0 || damage_cycle != 0) return;
    if (damage_line < address || damage_line >= address + 64 * beats) return;
    rh_mem_read_line(damage_line, data);
    if (damage_kind == DAMAGE_SWAP) begin
      bit [127:0] first = data[127:0];
      data[127:0] = data[511:384];
      data[511:384] = first;
    end else begin
      data[191:128] = damage_kind == DAMAGE_HIGH ? '1 : '0;
    end
    rh_mem_write_line(damage_line, data, '1);
    damage_cycle = cycle;
  endfunction

  function automatic void note_burst(bit write, burst_t item);
    foreach (log_low[i]) begin
      if (item.address >= log_low[i] && item.address < log_high[i]) begin
        burst_log.push_back('{write, item.address, item.beats, cycle});
        return;
      end
    end
  endfunction

  // Drops every queued transaction. Used only while the engine is held in rst_n.
  function automatic void flush();
    for (int i = 0; i < NUM_IDS; i++) begin
      read_queue[i].delete();
      write_response_queue[i].delete();
    end
    write_address_queue.delete();
    reads_outstanding = 0;
    r_active = 1'b0;
    b_active = 1'b0;
  endfunction

  // True while a read burst covering the line has been accepted and its beat not yet sent
  function automatic bit read_in_flight(longint unsigned line);
    for (int i = 0; i < NUM_IDS; i++) begin
      foreach (read_queue[i][k]) begin
        if (line >= read_queue[i][k].address + 64 * read_queue[i][k].beat &&
            line < read_queue[i][k].address + 64 * read_queue[i][k].beats) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // True once the write burst to this address has its response ready to be presented
  function automatic bit response_waiting(longint unsigned address);
    for (int i = 0; i < NUM_IDS; i++) begin
      foreach (write_response_queue[i][k]) begin
        if (write_response_queue[i][k].address == address &&
            write_response_queue[i][k].ready_cycle <= cycle) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned outstanding_writes();
    int unsigned total = write_address_queue.size();
    for (int i = 0; i < NUM_IDS; i++) total += write_response_queue[i].size();
    return total;
  endfunction

  // HELPERS
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    if (percent >= 100) return 1'b1;
    return (next_random() % 100) < percent;
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $display("TEST FAILED: AXI protocol at cycle %0d: %s", cycle, text);
    if (stop_on_protocol_error) $fatal(1, "AXI protocol error");
  endfunction

  function automatic void check_burst(string channel, logic [ADDR_W-1:0] address,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    longint unsigned last_byte;
    if (burst != 2'd1) protocol_error($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (size != 3'd6) protocol_error($sformatf("%s size %0d is not 6", channel, size));
    if (len > 8'd31) protocol_error($sformatf("%s length %0d beats over 32", channel, len + 1));
    if (address[5:0] != 6'd0) protocol_error($sformatf("%s address %h not line aligned", channel,
                                                       address));
    last_byte = longint'(address) + (longint'(len) + 1) * 64 - 1;
    if ((last_byte >> 12) != (longint'(address) >> 12)) begin
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, address,
                               len + 1));
    end
  endfunction

  function automatic bit rule_hits(error_rule_t rule, burst_t item, int unsigned beat);
    longint unsigned address = item.address + 64 * beat;
    bit beat_hit;
    case (rule.beat)
      BEAT_LAST:  beat_hit = (beat == item.beats - 1);
      BEAT_FIRST: beat_hit = (beat == 0);
      default:    beat_hit = 1'b1;
    endcase
    if (rule.match == MATCH_RANGE) return beat_hit && address >= rule.low && address < rule.high;
    return beat_hit && item.number == rule.nth;
  endfunction

  // A rule with an outstanding threshold is applied to reads only, when the beat is sent
  // (late_read_error). The engine keeps its last read slot for descriptor reads, so the
  // burst that fills the last slot is never a data burst.
  function automatic void apply_rules(bit write, ref burst_t item);
    for (int i = 0; i < rules.size(); i++) begin
      bit hit;
      if (rules[i].write != write || rules[i].remaining == 0) continue;
      if (rules[i].min_outstanding != 0) continue;
      hit = 1'b0;
      for (int beat = 0; beat < item.beats; beat++) begin
        if (rule_hits(rules[i], item, beat)) begin
          item.resp[write ? 0 : beat] = rules[i].resp;
          hit = 1'b1;
        end
      end
      if (hit && rules[i].remaining > 0) rules[i].remaining--;
    end
  endfunction

  // Faults a read beat of a burst already in flight once enough reads are outstanding
  function automatic logic [1:0] late_read_error(burst_t item);
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].write || rules[i].remaining == 0 || rules[i].min_outstanding == 0) continue;
      if (reads_outstanding < rules[i].min_outstanding) continue;
      if (!rule_hits(rules[i], item, item.beat)) continue;
      if (rules[i].remaining > 0) rules[i].remaining--;
      return rules[i].resp;
    end
    return item.resp[item.beat];
  endfunction

  function automatic void log_error(bit write, longint unsigned address, logic [1:0] resp,
                                    int unsigned id);
    error_event_t event_entry;
    event_entry.write = write;
    event_entry.address = address;
    event_entry.resp = resp;
    event_entry.id = id;
    event_entry.cycle = cycle;
    event_entry.outstanding = write ? 0 : reads_outstanding;
    error_events.push_back(event_entry);
  endfunction

  function automatic void note_read_beat(longint unsigned address);
    for (int i = 0; i < watch_low.size(); i++) begin
      if (address >= watch_low[i] && address < watch_high[i]) begin
        if (watch_first_read[i] == 0) watch_first_read[i] = cycle;
        watch_last_read[i] = cycle;
      end
    end
  endfunction

  function automatic void note_write_response(longint unsigned address);
    foreach (watch_low[i]) begin
      if (address >= watch_low[i] && address < watch_high[i]) watch_last_write[i] = cycle;
    end
  endfunction

  // Picks a ready head among the ID queues, at random when reordering is on.
  function automatic int pick_ready(bit write);
    int candidates[$];
    longint unsigned ready[NUM_IDS];
    for (int i = 0; i < NUM_IDS; i++) begin
      if (write ? write_response_queue[i].size() == 0 : read_queue[i].size() == 0) continue;
      if (write && response_held &&
          write_response_queue[i][0].address == response_held_address) begin
        continue;
      end
      ready[i] = write ? write_response_queue[i][0].ready_cycle : read_queue[i][0].ready_cycle;
      if (ready[i] <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) begin
      int best = candidates[0];
      foreach (candidates[k]) if (ready[candidates[k]] < ready[best]) best = candidates[k];
      return best;
    end
    return candidates[next_random() % candidates.size()];
  endfunction

  // CHANNEL MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rresp   <= '0;
      rdata   <= '0;
      flush();
      ar_pending = 1'b0;
      aw_pending = 1'b0;
    end else begin
      cycle++;

      // AR
      if (ar_pending && arvalid && (arid != last_arid || araddr != last_araddr ||
                                    arlen != last_arlen)) begin
        protocol_error("AR changed while valid and not ready");
      end
      if (ar_pending && !arvalid) protocol_error("arvalid dropped before arready");
      ar_pending = arvalid && !arready;
      last_arid = arid;
      last_araddr = araddr;
      last_arlen = arlen;
      if (arvalid && arready) begin
        automatic burst_t item;
        check_burst("AR", araddr, arlen, arsize, arburst);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;
        if (reads_outstanding > MAX_READS) begin
          protocol_error($sformatf("%0d read bursts outstanding", reads_outstanding));
        end
        item.id = arid;
        item.address = longint'(araddr);
        item.beats = int'(arlen) + 1;
        item.beat = 0;
        item.ready_cycle = cycle + read_latency;
        if (read_latency_spread != 0) item.ready_cycle += next_random() % (read_latency_spread + 1);
        item.number = read_bursts;
        foreach (item.resp[k]) item.resp[k] = RESP_OKAY;
        for (int beat = 0; beat < item.beats; beat++) begin
          item.resp[beat] = 2'(rh_mem_response(item.address + 64 * beat, 0));
        end
        apply_rules(1'b0, item);
        note_burst(1'b0, item);
        damage_note_read(item.address, item.beats);
        read_queue[arid].push_back(item);
      end
      arready <= chance(arready_percent);

      // R
      if (rvalid && !rready) begin
        r_stall_cycles++;
        if (r_stall_cycles > STALL_LIMIT) protocol_error("rready held low too long");
      end else begin
        r_stall_cycles = 0;
      end
      if (rvalid && rready) begin
        automatic burst_t head = read_queue[r_active_id][0];
        read_beats++;
        note_read_beat(head.address + 64 * head.beat);
        if (rresp != RESP_OKAY) log_error(1'b0, head.address + 64 * head.beat, rresp, r_active_id);
        head.beat++;
        if (head.beat == head.beats) begin
          void'(read_queue[r_active_id].pop_front());
          reads_outstanding--;
          r_active = 1'b0;
        end else begin
          read_queue[r_active_id][0] = head;
          if (read_interleave) r_active = 1'b0;
        end
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        automatic int pick = r_active ? int'(r_active_id) : pick_ready(1'b0);
        if (pick >= 0 && chance(rvalid_percent)) begin
          automatic burst_t head = read_queue[pick][0];
          automatic bit [511:0] line;
          rh_mem_read_line(head.address + 64 * head.beat, line);
          head.resp[head.beat] = late_read_error(head);
          read_queue[pick][0].resp[head.beat] = head.resp[head.beat];
          r_active = 1'b1;
          r_active_id = pick;
          rvalid <= 1'b1;
          rid <= pick[ID_W-1:0];
          rresp <= head.resp[head.beat];
          rdata <= (head.resp[head.beat] == RESP_OKAY) ? line : '0;
          rlast <= (head.beat == head.beats - 1);
        end
      end

      // AW
      if (aw_pending && awvalid && (awid != last_awid || awaddr != last_awaddr ||
                                    awlen != last_awlen)) begin
        protocol_error("AW changed while valid and not ready");
      end
      if (aw_pending && !awvalid) protocol_error("awvalid dropped before awready");
      aw_pending = awvalid && !awready;
      last_awid = awid;
      last_awaddr = awaddr;
      last_awlen = awlen;
      if (awvalid && awready) begin
        automatic burst_t item;
        check_burst("AW", awaddr, awlen, awsize, awburst);
        write_bursts++;
        item.id = awid;
        item.address = longint'(awaddr);
        item.beats = int'(awlen) + 1;
        item.beat = 0;
        item.ready_cycle = 0;
        item.number = write_bursts;
        foreach (item.resp[k]) item.resp[k] = RESP_OKAY;
        for (int beat = 0; beat < item.beats; beat++) begin
          automatic int response = rh_mem_response(item.address + 64 * beat, 1);
          if (response != 0) item.resp[0] = 2'(response);
        end
        apply_rules(1'b1, item);
        last_write_cycle[item.address] = cycle;
        note_burst(1'b1, item);
        write_address_queue.push_back(item);
        if (outstanding_writes() > writes_outstanding_peak) begin
          writes_outstanding_peak = outstanding_writes();
        end
      end
      awready <= chance(awready_percent);

      // W, which follows AW order
      if (wvalid && wready) begin
        automatic burst_t head;
        if (write_address_queue.size() == 0) begin
          protocol_error("W beat with no write address");
        end else begin
          head = write_address_queue[0];
          if (wlast != (head.beat == head.beats - 1)) begin
            protocol_error($sformatf("wlast %0d on beat %0d of %0d at %h", wlast, head.beat,
                                     head.beats, head.address));
          end
          if (head.resp[0] == RESP_OKAY) rh_mem_write_line(head.address + 64 * head.beat, wdata,
                                                            wstrb);
          note_write_beat(head.address + 64 * head.beat);
          if (head.resp[0] == RESP_OKAY) damage_note_write(head.address + 64 * head.beat);
          write_beats++;
          head.beat++;
          if (head.beat == head.beats) begin
            void'(write_address_queue.pop_front());
            head.ready_cycle = cycle + write_latency;
            if (write_latency_spread != 0) begin
              head.ready_cycle += next_random() % (write_latency_spread + 1);
            end
            if (head.resp[0] != RESP_OKAY) log_error(1'b1, head.address, head.resp[0], head.id);
            write_response_queue[head.id].push_back(head);
          end else begin
            write_address_queue[0] = head;
          end
        end
      end
      wready <= write_address_queue.size() != 0 && chance(wready_percent);

      // B
      if (bvalid && !bready) begin
        b_stall_cycles++;
        if (b_stall_cycles > STALL_LIMIT) protocol_error("bready held low too long");
      end else begin
        b_stall_cycles = 0;
      end
      if (bvalid && bready) begin
        note_write_response(write_response_queue[bid][0].address);
        void'(write_response_queue[bid].pop_front());
        b_active = 1'b0;
        bvalid <= 1'b0;
      end
      if (!b_active) begin
        automatic int pick = pick_ready(1'b1);
        if (pick >= 0 && chance(bvalid_percent)) begin
          b_active = 1'b1;
          bvalid <= 1'b1;
          bid <= pick[ID_W-1:0];
          bresp <= write_response_queue[pick][0].resp[0];
        end
      end
    end
  end

endmodule
