// =============================================================================
// tb_th_atomic.sv : th_atomic against a byte-level atomic model
// =============================================================================

module tb_th_atomic #(
    parameter int unsigned RANDOM_CYCLES = 20000
);

  import th_pkg::*;

  localparam int unsigned NUM_TRACKERS = 128;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned COMPLETION_BOUND = 3000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n = 1'b0;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_atomic: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                            slot_avail;
  logic                            alloc_valid;
  trk_idx_t                        alloc_trk;
  req_opcode_e                     alloc_opcode;
  req_size_e                       alloc_size;
  logic         [             5:0] alloc_offset;
  logic         [NUM_TRACKERS-1:0] trk_atomic;
  logic                            opnd_valid;
  trk_idx_t                        opnd_trk;
  line_data_t                      opnd_data;
  line_be_t                        opnd_be;
  logic                            exec_valid;
  trk_idx_t                        exec_trk;
  logic                            exec_ready;
  logic                            rd_valid;
  trk_idx_t                        rd_trk;
  logic                            rd_gnt;
  line_data_t                      rd_data;
  line_poison_t                    rd_poison;
  logic                            wr_valid;
  dbuf_wr_t                        wr;
  logic                            wr_gnt;
  logic                            done_valid;
  trk_idx_t                        done_trk;

  th_atomic #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_slot_avail    (slot_avail),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_trk     (alloc_trk),
      .i_alloc_opcode  (alloc_opcode),
      .i_alloc_size    (alloc_size),
      .i_alloc_offset  (alloc_offset),
      .o_trk_atomic    (trk_atomic),
      .i_opnd_valid    (opnd_valid),
      .i_opnd_trk      (opnd_trk),
      .i_opnd_data     (opnd_data),
      .i_opnd_be       (opnd_be),
      .i_exec_valid    (exec_valid),
      .i_exec_trk      (exec_trk),
      .o_exec_ready    (exec_ready),
      .o_dbuf_rd_valid (rd_valid),
      .o_dbuf_rd_trk   (rd_trk),
      .i_dbuf_rd_gnt   (rd_gnt),
      .i_dbuf_rd_data  (rd_data),
      .i_dbuf_rd_poison(rd_poison),
      .o_wr_valid      (wr_valid),
      .o_wr            (wr),
      .i_wr_gnt        (wr_gnt),
      .o_done_valid    (done_valid),
      .o_done_trk      (done_trk)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef logic [7:0] byte_t;
  typedef byte_t line_bytes_t[64];

  function automatic line_bytes_t to_bytes(line_data_t data);
    line_bytes_t bytes;
    for (int i = 0; i < 64; i++) bytes[i] = data[8*i+:8];
    return bytes;
  endfunction

  function automatic line_data_t to_line(line_bytes_t bytes);
    line_data_t data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = bytes[i];
    return data;
  endfunction

  function automatic longint signed sign_extend(longint unsigned value, int unsigned bits);
    if (bits == 64) return longint'(value);
    if (value[bits-1]) return longint'(value | (~64'd0 << bits));
    return longint'(value);
  endfunction

  // New line after one atomic. Returns whether any byte is written.
  function automatic bit model_atomic(input line_bytes_t old_line, input line_poison_t poison,
                                      input req_opcode_e opcode, input int unsigned bytes,
                                      input int unsigned offset, input line_bytes_t flit,
                                      output line_bytes_t new_line);
    int unsigned written;
    int unsigned swap;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned result;
    longint unsigned mask;
    int unsigned bits;

    new_line = old_line;
    written  = (opcode == REQ_ATOMIC_COMPARE) ? bytes / 2 : bytes;
    for (int i = 0; i < written; i++) if (poison[(offset+i)/8]) return 1'b0;

    // The swap value is the other half of the window, above or below Addr
    if (opcode == REQ_ATOMIC_COMPARE) begin
      for (int i = 0; i < written; i++) if (old_line[offset+i] != flit[offset+i]) return 1'b0;
      swap = ((offset % bytes) == 0) ? offset + written : offset - written;
      for (int i = 0; i < written; i++) new_line[offset+i] = flit[swap+i];
      return 1'b1;
    end

    bits      = 8 * bytes;
    old_value = 0;
    operand   = 0;
    for (int i = 0; i < bytes; i++) begin
      old_value |= longint'(old_line[offset+i]) << (8 * i);
      operand |= longint'(flit[offset+i]) << (8 * i);
    end
    mask = (bits == 64) ? ~64'd0 : ((64'd1 << bits) - 1);

    if (opcode == REQ_ATOMIC_SWAP) begin
      result = operand;
    end else begin
      case (atomic_op_e'(opcode[2:0]))
        ATOMIC_ADD: result = old_value + operand;
        ATOMIC_CLR: result = old_value & ~operand;
        ATOMIC_EOR: result = old_value ^ operand;
        ATOMIC_SET: result = old_value | operand;
        ATOMIC_SMAX:
        result = (sign_extend(old_value, bits) > sign_extend(operand, bits)) ? old_value : operand;
        ATOMIC_SMIN:
        result = (sign_extend(old_value, bits) < sign_extend(operand, bits)) ? old_value : operand;
        ATOMIC_UMAX: result = (old_value > operand) ? old_value : operand;
        default: result = (old_value < operand) ? old_value : operand;
      endcase
    end
    result &= mask;
    for (int i = 0; i < bytes; i++) new_line[offset+i] = byte_t'(result >> (8 * i));
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker and line buffer models
  // ---------------------------------------------------------------------------

  typedef enum int {
    TRK_IDLE,
    TRK_ALLOCATED,
    TRK_OPERAND,
    TRK_READY,
    TRK_EXECUTING
  } trk_state_e;

  typedef struct {
    req_opcode_e opcode;
    int unsigned bytes;
    int unsigned offset;
    line_bytes_t flit;
    line_be_t    be;
    bit          compare_equal;
    int unsigned ready_delay;
    int          poison_word;    // forced poison on one word, or -1 for random
  } request_t;

  trk_state_e   state                     [NUM_TRACKERS];
  request_t     request                   [NUM_TRACKERS];
  line_bytes_t  buffer                    [NUM_TRACKERS];
  line_poison_t buffer_poison             [NUM_TRACKERS];
  line_bytes_t  expected                  [NUM_TRACKERS];
  bit           expect_write              [NUM_TRACKERS];
  int unsigned  writes_seen               [NUM_TRACKERS];
  int unsigned  exec_cycle                [NUM_TRACKERS];
  int unsigned  operand_cycle             [NUM_TRACKERS];

  int unsigned  held_slots;
  bit           alloc_next;
  request_t     queued                    [           $];

  // Grant and pacing controls, changed by phase
  int unsigned  read_grant_percent = 100;
  int unsigned  write_grant_percent = 100;
  int unsigned  exec_percent = 100;
  bit           hold_exec = 1'b0;

  // Statistics
  int unsigned  completed = 0;
  int unsigned  written_count = 0;
  int unsigned  compare_pass = 0;
  int unsigned  compare_fail = 0;
  int unsigned  poisoned_count = 0;
  int unsigned  avail_low_cycles = 0;
  int unsigned  exec_stall_cycles = 0;
  int unsigned  per_opcode                [req_opcode_e];

  // Read port B: data one cycle after the grant
  bit           read_data_due;
  trk_idx_t     read_data_trk;
  logic         read_data_late;
  trk_idx_t     read_late_trk;

  function automatic int unsigned pick_tracker(trk_state_e wanted);
    int unsigned start;
    start = $urandom_range(NUM_TRACKERS - 1);
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (state[(start+i)%NUM_TRACKERS] == wanted) return (start + i) % NUM_TRACKERS;
    end
    return NUM_TRACKERS;
  endfunction

  function automatic logic [NUM_TRACKERS-1:0] model_atomic_mask();
    logic [NUM_TRACKERS-1:0] mask;
    for (int t = 0; t < NUM_TRACKERS; t++) mask[t] = (state[t] != TRK_IDLE);
    return mask;
  endfunction

  function automatic req_size_e size_code(int unsigned bytes);
    return req_size_e'($clog2(bytes));
  endfunction

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------

  function automatic longint unsigned special_value(int unsigned bytes);
    int unsigned bits;
    bits = 8 * bytes;
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return (bits == 64) ? ~64'd0 : (64'd1 << bits) - 1;  // all ones, -1
      3: return 64'd1 << (bits - 1);  // most negative
      4: return (64'd1 << (bits - 1)) - 1;  // most positive
      5: return (64'd1 << (bits - 1)) + 1;
      6: return (bits == 64) ? ~64'd1 : (64'd1 << bits) - 2;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic request_t make_request(req_opcode_e opcode, int unsigned bytes,
                                            int unsigned offset, int unsigned equal_percent);
    request_t        req;
    longint unsigned value;
    req.opcode = opcode;
    req.bytes  = bytes;
    req.offset = offset;
    for (int i = 0; i < 64; i++) req.flit[i] = byte_t'($urandom());

    // Byte enables cover the operand, plus noise elsewhere
    req.be = line_be_t'({$urandom(), $urandom()});
    for (int i = 0; i < bytes; i++) req.be[offset-(offset%bytes)+i] = 1'b1;

    if (opcode != REQ_ATOMIC_COMPARE && $urandom_range(1) == 1) begin
      value = special_value(bytes);
      for (int i = 0; i < bytes; i++) req.flit[offset+i] = byte_t'(value >> (8 * i));
    end
    req.compare_equal = ($urandom_range(99) < equal_percent);
    req.ready_delay   = ($urandom_range(3) == 0) ? 0 : $urandom_range(6);
    req.poison_word   = -1;
    return req;
  endfunction

  function automatic request_t random_request();
    req_opcode_e opcode;
    int unsigned bytes;
    opcode = req_opcode_e'(7'h40 + 7'($urandom_range(17)));
    if (opcode == REQ_ATOMIC_COMPARE) begin
      bytes = 2 << $urandom_range(4);
      return make_request(opcode, bytes, (bytes / 2) * $urandom_range(128 / bytes - 1), 50);
    end
    bytes = 1 << $urandom_range(3);
    return make_request(opcode, bytes, bytes * $urandom_range(64 / bytes - 1), 50);
  endfunction

  // Old line assembled in the line buffer before execute
  task automatic fill_buffer(trk_idx_t trk);
    request_t              req;
    longint unsigned       value;
    int unsigned           compared;
    logic            [5:0] differ;
    req = request[trk];
    for (int i = 0; i < 64; i++) buffer[trk][i] = byte_t'($urandom());
    buffer_poison[trk] = ($urandom_range(9) == 0) ? line_poison_t'($urandom()) : '0;
    if (req.poison_word >= 0) buffer_poison[trk] = line_poison_t'(1) << req.poison_word;

    if (req.opcode == REQ_ATOMIC_COMPARE) begin
      compared = req.bytes / 2;
      if (req.compare_equal) begin
        for (int i = 0; i < compared; i++) buffer[trk][req.offset+i] = req.flit[req.offset+i];
      end else begin
        // Differ in one random byte
        for (int i = 0; i < compared; i++) buffer[trk][req.offset+i] = req.flit[req.offset+i];
        differ = 6'(req.offset + $urandom_range(compared - 1));
        buffer[trk][differ] = buffer[trk][differ] ^ byte_t'($urandom_range(255, 1));
      end
    end else if ($urandom_range(1) == 1) begin
      value = special_value(req.bytes);
      for (int i = 0; i < req.bytes; i++) buffer[trk][req.offset+i] = byte_t'(value >> (8 * i));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------

  task automatic drive_defaults();
    alloc_valid  = 1'b0;
    alloc_trk    = trk_idx_t'($urandom());
    alloc_opcode = req_opcode_e'(7'h40 + 7'($urandom_range(17)));
    alloc_size   = req_size_e'($urandom_range(5));
    alloc_offset = 6'($urandom());
    opnd_valid   = 1'b0;
    opnd_trk     = trk_idx_t'($urandom());
    opnd_data    = line_data_t'({16{$urandom()}});
    opnd_be      = line_be_t'({$urandom(), $urandom()});
    exec_valid   = 1'b0;
    exec_trk     = trk_idx_t'($urandom());
  endtask

  task automatic complete(trk_idx_t trk);
    if (state[trk] != TRK_EXECUTING)
      $fatal(1, "tb_th_atomic: done for tracker %0d that is not executing", trk);
    if (buffer[trk] != expected[trk])
      $fatal(
          1,
          "tb_th_atomic: tracker %0d %s size %0d offset %0d: line %h, model %h",
          trk,
          request[trk].opcode.name(),
          request[trk].bytes,
          request[trk].offset,
          to_line(
              buffer[trk]
          ),
          to_line(
              expected[trk]
          )
      );
    if (writes_seen[trk] != 32'(expect_write[trk]))
      $fatal(
          1,
          "tb_th_atomic: tracker %0d saw %0d writes, expected %0d",
          trk,
          writes_seen[trk],
          expect_write[trk]
      );
    state[trk] = TRK_IDLE;
    held_slots--;
    completed++;
    if (expect_write[trk]) written_count++;
  endtask

  task automatic step();
    int unsigned trk;
    bit          expect_avail;
    bit          alloc_now;
    line_data_t  flit;

    drive_defaults();

    // Completions reported by the previous edge
    if (done_valid) complete(trk_idx_t'(done_trk));

    // Registered map of trackers holding a slot
    if (trk_atomic !== model_atomic_mask())
      $fatal(1, "tb_th_atomic: tracker map %h, model %h", trk_atomic, model_atomic_mask());

    // Read data on the shared bus two cycles after the grant, or another
    // unit's traffic
    if (read_data_late) begin
      rd_data   = to_line(buffer[read_late_trk]);
      rd_poison = buffer_poison[read_late_trk];
    end else begin
      rd_data   = line_data_t'({16{$urandom()}});
      rd_poison = line_poison_t'($urandom());
    end
    read_data_late = read_data_due;
    read_late_trk  = read_data_trk;
    read_data_due  = 1'b0;
    rd_gnt = ($urandom_range(99) < read_grant_percent);
    wr_gnt = ($urandom_range(99) < write_grant_percent);

    // P3 allocation decided at P2 in the previous cycle
    alloc_now = 1'b0;
    if (alloc_next) begin
      trk = pick_tracker(TRK_IDLE);
      if (trk == NUM_TRACKERS) $fatal(1, "tb_th_atomic: no idle tracker");
      request[trk] = queued.pop_front();
      alloc_valid  = 1'b1;
      alloc_trk    = trk_idx_t'(trk);
      alloc_opcode = request[trk].opcode;
      alloc_size   = size_code(request[trk].bytes);
      alloc_offset = 6'(request[trk].offset);
      alloc_now    = 1'b1;
    end
    alloc_next = 1'b0;

    // Write data for one allocated tracker
    trk = pick_tracker(TRK_ALLOCATED);
    if (trk != NUM_TRACKERS && $urandom_range(3) != 0) begin
      flit = to_line(request[trk].flit);
      opnd_valid = 1'b1;
      opnd_trk = trk_idx_t'(trk);
      opnd_data = flit;
      opnd_be = request[trk].be;
      state[trk] = TRK_OPERAND;
      operand_cycle[trk] = cycle;
    end

    // Execute one tracker whose old line is assembled
    trk = pick_tracker(TRK_READY);
    if (trk != NUM_TRACKERS && !hold_exec && $urandom_range(99) < exec_percent) begin
      exec_valid = 1'b1;
      exec_trk   = trk_idx_t'(trk);
    end

    #1;

    // Offer at P2 against the slot count
    expect_avail = (SLOTS - held_slots - 32'(alloc_now)) >= 1;
    if (slot_avail !== expect_avail)
      $fatal(
          1,
          "tb_th_atomic: slot_avail %b with %0d held, alloc %b",
          slot_avail,
          held_slots,
          alloc_now
      );
    if (!slot_avail) avail_low_cycles++;
    if (alloc_now) begin
      held_slots++;
      state[alloc_trk] = TRK_ALLOCATED;
    end
    if (slot_avail && queued.size() != 0) alloc_next = 1'b1;

    if (exec_valid && exec_ready) begin
      trk = 32'(exec_trk);
      fill_buffer(trk_idx_t'(trk));
      expect_write[trk] = model_atomic(
          buffer[trk],
          buffer_poison[trk],
          request[trk].opcode,
          request[trk].bytes,
          request[trk].offset,
          request[trk].flit,
          expected[trk]
      );
      if (request[trk].opcode == REQ_ATOMIC_COMPARE) begin
        if (expect_write[trk]) compare_pass++;
        else compare_fail++;
      end
      if (!expect_write[trk] && request[trk].opcode != REQ_ATOMIC_COMPARE) poisoned_count++;
      writes_seen[trk] = 0;
      exec_cycle[trk] = cycle;
      state[trk] = TRK_EXECUTING;
      per_opcode[request[trk].opcode]++;
    end else if (exec_valid) begin
      exec_stall_cycles++;
    end

    if (rd_valid) begin
      if (state[rd_trk] != TRK_EXECUTING)
        $fatal(1, "tb_th_atomic: read of tracker %0d that is not executing", rd_trk);
      if (rd_gnt) begin
        read_data_due = 1'b1;
        read_data_trk = rd_trk;
      end
    end

    if (wr_valid) begin
      if (state[wr.trk] != TRK_EXECUTING)
        $fatal(1, "tb_th_atomic: write to tracker %0d that is not executing", wr.trk);
      if (wr.rank != RANK_REQ || wr.poison != '0)
        $fatal(1, "tb_th_atomic: write with rank %0d poison %h", wr.rank, wr.poison);
      if (wr.be == '0) $fatal(1, "tb_th_atomic: write with no byte enables");
      if (wr_gnt) begin
        for (int i = 0; i < 64; i++) if (wr.be[i]) buffer[wr.trk][i] = wr.data[8*i+:8];
        writes_seen[wr.trk]++;
      end
    end

    // Bounded completion of every execute
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (state[t] == TRK_EXECUTING && cycle - exec_cycle[t] > COMPLETION_BOUND)
        $fatal(1, "tb_th_atomic: tracker %0d not done after %0d cycles", t, COMPLETION_BOUND);
    end

    @(negedge clk);

    // The old line counts as assembled some cycles after the write data
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (state[t] == TRK_OPERAND && cycle - operand_cycle[t] > request[t].ready_delay)
        state[t] = TRK_READY;
    end
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (queued.size() != 0 || alloc_next || model_atomic_mask() != '0) begin
      step();
      if (++waited > 20000) $fatal(1, "tb_th_atomic: drain did not finish");
    end
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    drive_defaults();
    repeat (length) @(negedge clk);
    for (int t = 0; t < NUM_TRACKERS; t++) state[t] = TRK_IDLE;
    held_slots    = 0;
    alloc_next    = 1'b0;
    read_data_due  = 1'b0;
    read_data_late = 1'b0;
    queued.delete();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------

  // Every operation, size and aligned offset, compares equal and not equal
  task automatic sweep();
    req_opcode_e opcode;
    for (int code = 'h40; code <= 'h51; code++) begin
      opcode = req_opcode_e'(code);
      if (opcode == REQ_ATOMIC_COMPARE) begin
        for (int bytes = 2; bytes <= 32; bytes *= 2) begin
          for (int offset = 0; offset < 64; offset += bytes / 2) begin
            queued.push_back(make_request(opcode, bytes, offset, 100));
            queued.push_back(make_request(opcode, bytes, offset, 0));
          end
        end
      end else begin
        for (int bytes = 1; bytes <= 8; bytes *= 2) begin
          for (int offset = 0; offset < 64; offset += bytes) begin
            queued.push_back(make_request(opcode, bytes, offset, 50));
          end
        end
      end
      drain();
    end
  endtask

  // One poisoned word at a time, inside and outside the operated bytes
  task automatic poison_sweep();
    request_t    req;
    req_opcode_e opcodes[3] = '{REQ_ATOMIC_LOAD_UMAX, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    foreach (opcodes[k]) begin
      for (int bytes = 1; bytes <= 32; bytes *= 2) begin
        if ((opcodes[k] == REQ_ATOMIC_COMPARE) ? (bytes < 2) : (bytes > 8)) continue;
        for (int offset = 0; offset < 64; offset += bytes) begin
          for (int word = 0; word < 8; word++) begin
            req = make_request(opcodes[k], bytes, offset, 100);
            req.poison_word = word;
            queued.push_back(req);
          end
        end
        drain();
      end
    end
  endtask

  // Allocate all slots with execution held back, then release
  task automatic exhaust_slots();
    int unsigned low_before;
    low_before = avail_low_cycles;
    hold_exec  = 1'b1;
    for (int n = 0; n < 40; n++) queued.push_back(random_request());
    repeat (200) step();
    if (held_slots != SLOTS) $fatal(1, "tb_th_atomic: only %0d slots taken", held_slots);
    if (avail_low_cycles - low_before < 150) $fatal(1, "tb_th_atomic: slots never ran out");
    hold_exec = 1'b0;
    drain();
  endtask

  // With both ports granted, sixteen ready executes complete back to back
  task automatic throughput();
    int unsigned first_done;
    int unsigned last_done;
    int unsigned done_seen;
    hold_exec = 1'b1;
    read_grant_percent = 100;
    write_grant_percent = 100;
    for (int n = 0; n < SLOTS; n++)
      queued.push_back(make_request(REQ_ATOMIC_LOAD_ADD, 8, 8 * (n % 8), 50));
    while (queued.size() != 0 || alloc_next || pick_tracker(
        TRK_ALLOCATED
    ) != NUM_TRACKERS || pick_tracker(
        TRK_OPERAND
    ) != NUM_TRACKERS)
      step();
    hold_exec    = 1'b0;
    exec_percent = 100;
    done_seen    = 0;
    first_done   = 0;
    last_done    = 0;
    for (int n = 0; n < 40; n++) begin
      if (done_valid) begin
        if (done_seen == 0) first_done = cycle;
        last_done = cycle;
        done_seen++;
      end
      if (pick_tracker(TRK_READY) != NUM_TRACKERS && !exec_ready)
        $fatal(1, "tb_th_atomic: execute refused with both ports granted");
      step();
    end
    if (done_seen != SLOTS || last_done - first_done != SLOTS - 1)
      $fatal(
          1,
          "tb_th_atomic: %0d results over %0d cycles, expected one per cycle",
          done_seen,
          last_done - first_done + 1
      );
    drain();
  endtask

  task automatic random_traffic(int unsigned count);
    for (int n = 0; n < count; n++) begin
      if (n % 500 == 0) begin
        read_grant_percent  = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 5);
        write_grant_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 5);
        exec_percent        = $urandom_range(100, 20);
      end
      if (queued.size() < 4) queued.push_back(random_request());
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    @(negedge clk);
    apply_reset(3);

    // Allocation on the first cycle after reset
    queued.push_back(random_request());
    alloc_next = 1'b1;
    drain();

    sweep();
    poison_sweep();
    exhaust_slots();
    throughput();
    random_traffic(RANDOM_CYCLES / 2);

    // Reset in mid-traffic, then traffic from the first cycle after it
    apply_reset(2);
    queued.push_back(random_request());
    alloc_next = 1'b1;
    random_traffic(RANDOM_CYCLES / 2);
    read_grant_percent  = 100;
    write_grant_percent = 100;
    drain();

    if (compare_pass < 100 || compare_fail < 100 || poisoned_count < 20 || exec_stall_cycles < 10)
      $fatal(
          1,
          "tb_th_atomic: weak coverage: compare %0d/%0d poisoned %0d stalls %0d",
          compare_pass,
          compare_fail,
          poisoned_count,
          exec_stall_cycles
      );
    foreach (per_opcode[op])
    if (per_opcode[op] < 50) $fatal(1, "tb_th_atomic: only %0d of %s", per_opcode[op], op.name());
    if (per_opcode.num() != 18) $fatal(1, "tb_th_atomic: %0d opcodes exercised", per_opcode.num());

    $display("tb_th_atomic: %0d atomics, %0d written, compare %0d/%0d, poisoned %0d", completed,
             written_count, compare_pass, compare_fail, poisoned_count);
    $display("PASS tb_th_atomic");
    $finish;
  end

endmodule
