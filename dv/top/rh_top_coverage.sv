// Functional coverage of the top-level bench from what it posts, reads back and injects.
module rh_top_coverage #(
    parameter int unsigned ID_W = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            arvalid,
    input logic            arready,
    input logic [ID_W-1:0] arid,
    input logic [    47:0] araddr,
    input logic [     7:0] arlen,
    input logic            rvalid,
    input logic            rready,
    input logic [ID_W-1:0] rid,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            awvalid,
    input logic            awready,
    input logic [ID_W-1:0] awid,
    input logic [    47:0] awaddr,
    input logic            bvalid,
    input logic            bready,
    input logic [ID_W-1:0] bid,
    input logic [     1:0] bresp
);

  import rh_model_pkg::*;

  localparam int unsigned NUM_IDS = 1 << ID_W;

  // Operations of a job, opcode and join kind together
  localparam int OPERATION_FILTER = 0;
  localparam int OPERATION_PARTITION = 1;
  localparam int OPERATION_SORT = 2;
  localparam int OPERATION_BUILD = 3;
  localparam int OPERATION_PROBE_INNER = 4;
  localparam int OPERATION_PROBE_SEMI = 5;
  localparam int OPERATION_PROBE_ANTI = 6;
  localparam int OPERATION_SMJ_INNER = 7;
  localparam int OPERATION_SMJ_SEMI = 8;
  localparam int OPERATION_SMJ_ANTI = 9;

  // Reset kinds and the traffic in flight when one is taken
  localparam int RESET_RST_N = 0;
  localparam int RESET_SOFT = 1;
  localparam int RESET_RING = 2;
  localparam int PHASE_FETCH = 0;
  localparam int PHASE_READ = 1;
  localparam int PHASE_WRITE = 2;
  localparam int PHASE_STATUS = 3;

  // Bus channels of an error response
  localparam int CHANNEL_DATA_READ = 0;
  localparam int CHANNEL_DATA_WRITE = 1;
  localparam int CHANNEL_PARAMETER = 2;
  localparam int CHANNEL_DESCRIPTOR = 3;
  localparam int CHANNEL_STATUS = 4;

  localparam int unsigned SORT_RUN = 256;  // records sorted on chip
  localparam int unsigned MERGE_WAYS = 16;  // runs merged per pass

  // ==========================================================================
  // COVERGROUPS
  // ==========================================================================
  covergroup job_kind_cg with function sample (int operation, bit records, bit nulls);
    coverpoint operation {
      bins filter = {OPERATION_FILTER};
      bins partition = {OPERATION_PARTITION};
      bins sort = {OPERATION_SORT};
      bins build = {OPERATION_BUILD};
      bins probe_inner = {OPERATION_PROBE_INNER};
      bins probe_semi = {OPERATION_PROBE_SEMI};
      bins probe_anti = {OPERATION_PROBE_ANTI};
      bins smj_inner = {OPERATION_SMJ_INNER};
      bins smj_semi = {OPERATION_SMJ_SEMI};
      bins smj_anti = {OPERATION_SMJ_ANTI};
    }
    coverpoint records {bins pages = {0}; bins records = {1};}
    coverpoint nulls {bins none = {0}; bins nulls = {1};}
    operation_input_nulls: cross operation, records, nulls;
  endgroup

  covergroup completion_cg with function sample (int code);
    coverpoint code {
      bins success = {8'h01};
      bins bus_error = {8'h02};
      bins page_error = {8'h03};
      bins desc_error = {8'h04};
      bins ecc_error = {8'h05};
      bins table_error = {8'h06};
      bins overflow = {8'h07};
      bins aborted = {8'h08};
      bins scratch = {8'h09};
      bins unsupported = {8'h0A};
    }
  endgroup

  covergroup fanout_cg with function sample (int fanout_log2);
    coverpoint fanout_log2 {
      bins fanout_16 = {4};
      bins fanout_32 = {5};
      bins fanout_64 = {6};
      bins fanout_128 = {7};
      bins fanout_256 = {8};
    }
  endgroup

  covergroup merge_passes_cg with function sample (int passes);
    coverpoint passes {bins one = {1}; bins two = {2}; bins three = {3};}
  endgroup

  covergroup recovery_cg with function sample (int depth, bit fallback);
    coverpoint depth {bins depth_1 = {1}; bins depth_2 = {2}; bins depth_3 = {3};}
    coverpoint fallback {bins smj_fallback = {1};}
  endgroup

  covergroup reset_cg with function sample (int kind, int phase);
    coverpoint kind {bins rst_n = {RESET_RST_N}; bins soft_reset = {RESET_SOFT}; bins ring_reset = {RESET_RING};}
    coverpoint phase {
      bins descriptor_fetch = {PHASE_FETCH};
      bins reading_input = {PHASE_READ};
      bins writing_output = {PHASE_WRITE};
      bins status_pending = {PHASE_STATUS};
    }
    kind_phase: cross kind, phase;
  endgroup

  covergroup bus_error_cg with function sample (int channel, bit decerr);
    coverpoint channel {
      bins data_read = {CHANNEL_DATA_READ};
      bins data_write = {CHANNEL_DATA_WRITE};
      bins parameter_read = {CHANNEL_PARAMETER};
      bins descriptor_read = {CHANNEL_DESCRIPTOR};
      bins status_write = {CHANNEL_STATUS};
    }
    coverpoint decerr {bins slverr = {0}; bins decerr = {1};}
    channel_response: cross channel, decerr;
  endgroup

  job_kind_cg     job_kind = new();
  completion_cg   completion = new();
  fanout_cg       fanout = new();
  merge_passes_cg merge_passes = new();
  recovery_cg     recovery = new();
  reset_cg        reset_phase = new();
  bus_error_cg    bus_error = new();

  // ==========================================================================
  // POSTED JOBS
  // ==========================================================================
  int              descriptor_ring[longint unsigned];  // by descriptor address
  longint unsigned parameter_owner[longint unsigned];  // by block block line

  function automatic void note_job(longint unsigned descriptor, longint unsigned block,
                                   int unsigned ring);
    descriptor_ring[descriptor] = ring;
    if (block == 0) return;
    for (int line = 0; line < 8; line++) parameter_owner[block + 64 * line] = descriptor;
  endfunction

  function automatic int channel_of(longint unsigned line, bit write);
    if (line[47:40] == 8'h7F) return -1;  // MSI writes
    if (descriptor_ring.exists(line)) return write ? CHANNEL_STATUS : CHANNEL_DESCRIPTOR;
    if (!write && parameter_owner.exists(line)) return CHANNEL_PARAMETER;
    return write ? CHANNEL_DATA_WRITE : CHANNEL_DATA_READ;
  endfunction

  // Side A input kind and nulls: the record flags, or the first page header of key column 0
  function automatic void input_kind(longint unsigned block, output bit records,
                                     output bit nulls);
    longint unsigned config_word = rh_param_word(block, 0);
    records = config_word[4];
    if (records) begin
      nulls = config_word[8];
    end else begin
      nulls = rh_param_word(block, 5) != 0 && rh_mem_read_u8(rh_param_word(block, 4) + 5) % 2 == 1;
    end
  endfunction

  // Merge passes of a SORT from its row count, with runs of 256 merged 16 at a time
  function automatic int passes_of(longint unsigned rows);
    longint unsigned runs = (rows + SORT_RUN - 1) / SORT_RUN;
    int passes = 0;
    while (runs > 1) begin
      runs = (runs + MERGE_WAYS - 1) / MERGE_WAYS;
      passes++;
    end
    return passes;
  endfunction

  // Called once per completed job after the model has predicted it
  function automatic void sample_completion(longint unsigned descriptor,
                                            int unsigned status_word);
    longint unsigned control = rh_mem_read_u64(descriptor + 32);
    longint unsigned block = rh_mem_read_u64(descriptor + 40);
    int opcode = int'(control[3:0]);
    int join_kind = int'(control[5:4]);
    int code = int'(status_word[7:0]);
    int operation = -1;
    bit records;
    bit nulls;
    completion.sample(code);
    case (opcode)
      1: operation = OPERATION_FILTER;
      2: operation = OPERATION_PARTITION;
      3: operation = OPERATION_SORT;
      4: operation = OPERATION_BUILD;
      5: if (join_kind < 3) operation = OPERATION_PROBE_INNER + join_kind;
      6: if (join_kind < 3) operation = OPERATION_SMJ_INNER + join_kind;
      default: ;
    endcase
    if (operation < 0 || code == 8'h04) return;
    input_kind(block, records, nulls);
    job_kind.sample(operation, records, nulls);
    if (code != 8'h01) return;

    case (opcode)
      2: fanout.sample(int'(rh_param_word(block, 0) >> 12) % 16);
      3: begin
        int passes = passes_of(rh_mem_read_u64(descriptor + 8));
        if (passes > 0) merge_passes.sample(passes);
      end
      5: if (status_word[9]) recovery.sample(rh_model_recovery_depth(), status_word[11]);
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // BUS TRAFFIC IN FLIGHT
  // ==========================================================================
  longint unsigned reads[NUM_IDS][$];
  int unsigned     read_beat[NUM_IDS];
  longint unsigned writes[NUM_IDS][$];
  int unsigned     data_reads = 0;
  int unsigned     data_writes = 0;
  int unsigned     descriptor_reads[longint unsigned];  // by ring
  int unsigned     status_writes[longint unsigned];     // by ring

  function automatic void count_burst(longint unsigned address, bit write, int delta);
    int channel = channel_of(address, write);
    int unsigned ring = descriptor_ring.exists(address) ? descriptor_ring[address] : 0;
    case (channel)
      CHANNEL_DESCRIPTOR: descriptor_reads[ring] += delta;
      CHANNEL_STATUS: status_writes[ring] += delta;
      CHANNEL_DATA_READ, CHANNEL_PARAMETER: if (!write) data_reads += delta;
      CHANNEL_DATA_WRITE: data_writes += delta;
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    longint unsigned line;
    if (!rst_n) begin
      foreach (reads[i]) reads[i].delete();
      foreach (read_beat[i]) read_beat[i] = 0;
      foreach (writes[i]) writes[i].delete();
      data_reads = 0;
      data_writes = 0;
      descriptor_reads.delete();
      status_writes.delete();
    end else begin
      if (arvalid && arready) begin
        reads[arid].push_back(longint'(araddr));
        count_burst(longint'(araddr), 1'b0, 1);
      end
      if (awvalid && awready) begin
        writes[awid].push_back(longint'(awaddr));
        count_burst(longint'(awaddr), 1'b1, 1);
      end
      if (rvalid && rready && reads[rid].size() != 0) begin
        line = reads[rid][0] + 64 * longint'(read_beat[rid]);
        if (rresp[1]) bus_error.sample(channel_of(line, 1'b0), rresp[0]);
        read_beat[rid]++;
        if (rlast) begin
          count_burst(reads[rid][0], 1'b0, -1);
          void'(reads[rid].pop_front());
          read_beat[rid] = 0;
        end
      end
      if (bvalid && bready && writes[bid].size() != 0) begin
        if (bresp[1]) bus_error.sample(channel_of(writes[bid][0], 1'b1), bresp[0]);
        count_burst(writes[bid][0], 1'b1, -1);
        void'(writes[bid].pop_front());
      end
    end
  end

  // ==========================================================================
  // RESETS
  // ==========================================================================
  // The phase is what is on the bus when the reset is given. A ring reset counts the fetch
  // and the status write of its own ring, and the data traffic of whichever job runs.
  function automatic void sample_reset(int kind, int ring = -1);
    bit fetching = 1'b0;
    bit status_pending = 1'b0;
    foreach (descriptor_reads[r]) if ((ring < 0 || r == ring) && descriptor_reads[r] != 0) fetching = 1'b1;
    foreach (status_writes[r]) if ((ring < 0 || r == ring) && status_writes[r] != 0) status_pending = 1'b1;
    if (fetching) reset_phase.sample(kind, PHASE_FETCH);
    if (data_reads != 0) reset_phase.sample(kind, PHASE_READ);
    if (data_writes != 0) reset_phase.sample(kind, PHASE_WRITE);
    if (status_pending) reset_phase.sample(kind, PHASE_STATUS);
  endfunction

  // Register writes that start a soft reset or a ring reset
  function automatic void sample_register_write(logic [15:0] address, logic [31:0] data,
                                                logic [3:0] strobe);
    if (address == 16'h0008 && strobe[1] && data[8]) sample_reset(RESET_SOFT);
    if (address >= 16'h1000 && address < 16'h1400 && address[6:0] == 7'h10 && strobe[0] && data[2])
    begin
      sample_reset(RESET_RING, int'((address - 16'h1000) >> 7));
    end
  endfunction

endmodule
